-GP=16
-GNTAPS=7
-GNPHASES=64
-F zm.f
