+incdir+../include
zm_ingress.v
