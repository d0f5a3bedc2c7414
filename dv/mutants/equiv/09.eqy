# Row 09: value of the foe training enable pipe after a clear. The sum,
# arctangent and quarter-turn submodules are the same on both sides and are
# left out as empty boxes.

[gold]
read_slang -G P=4 -I {gold}/include -I {gold}/foe {stubs}/foe_stubs.v {gold}/foe/zm_foe_trn.v --top zm_foe_trn
prep -top zm_foe_trn
memory_map
opt_clean

[gate]
read_slang -G P=4 -I {gate}/include -I {gate}/foe {stubs}/foe_stubs.v {gate}/foe/zm_foe_trn.v --top zm_foe_trn
prep -top zm_foe_trn
memory_map
opt_clean

[strategy sby]
use sby
depth 24
engine smtbmc yices
