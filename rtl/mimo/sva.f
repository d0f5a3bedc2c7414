+incdir+../include
zm_mimo_sva.sv
