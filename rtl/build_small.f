-GP=4
-GNTAPS=25
-GNPHASES=16
-F zm.f
