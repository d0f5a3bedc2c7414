+incdir+../include
zm_adapt_sva.sv
