# Row 25: the close flags set rather than cleared by a clear
# A clear empties both flag pipes, and the update strobe is the AND of their
# last stages, so a stale one in either pipe meets a zero in the other. The
# two pipes are left unmatched and proved together by k-induction. Every other
# partition is combinational and goes to sat first.

[gold]
read_slang -G P=4 -I {gold}/include -I {gold}/foe -I {gold}/common -F {gold}/foe/foe.f -F {gold}/common/common.f --top zm_foe_trn
prep -top zm_foe_trn
flatten
memory_map
opt -full
opt_clean -purge

[gate]
read_slang -G P=4 -I {gate}/include -I {gate}/foe -I {gate}/common -F {gate}/foe/foe.f -F {gate}/common/common.f --top zm_foe_trn
prep -top zm_foe_trn
flatten
memory_map
opt -full
opt_clean -purge

[match zm_foe_trn]
gold-nomatch tn_close_pipe
gold-nomatch tn_enable_pipe
gate-nomatch tn_close_pipe
gate-nomatch tn_enable_pipe

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 12
engine smtbmc
