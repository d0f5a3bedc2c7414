# Row 09: value of the foe training enable pipe after a clear

[gold]
read_slang -G P=4 -I {gold}/include -I {gold}/foe {gold}/foe/zm_foe_sum.v {gold}/foe/zm_foe_quarter.v {gold}/foe/zm_foe_atan.v {gold}/foe/zm_foe_trn.v --top zm_foe_trn
prep -top zm_foe_trn
memory_map
opt_clean

[gate]
read_slang -G P=4 -I {gate}/include -I {gate}/foe {gate}/foe/zm_foe_sum.v {gate}/foe/zm_foe_quarter.v {gate}/foe/zm_foe_atan.v {gate}/foe/zm_foe_trn.v --top zm_foe_trn
prep -top zm_foe_trn
memory_map
opt_clean

[strategy sby]
use sby
depth 24
engine smtbmc yices
