-GP=8
-GNTAPS=15
-GNPHASES=32
-F zm.f
