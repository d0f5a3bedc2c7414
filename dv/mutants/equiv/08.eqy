# Row 08: arithmetic to logical shift of the tr lock threshold

[gold]
read_slang -G P=8 -I {gold}/include -I {gold}/tr -I {gold}/common -F {gold}/tr/tr.f -F {gold}/common/common.f --top zm_tr_loop
prep -top zm_tr_loop

[gate]
read_slang -G P=8 -I {gate}/include -I {gate}/tr -I {gate}/common -F {gate}/tr/tr.f -F {gate}/common/common.f --top zm_tr_loop
prep -top zm_tr_loop

[strategy sat]
use sat
depth 1
