+incdir+../include
zm_mimo.v
