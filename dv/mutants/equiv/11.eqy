# Row 11: the Gram-Schmidt busy flag, which only the bound checker reads
# Flattened, so the flag is dead logic in both designs and opt removes it.

[gold]
read_slang -G P=4 -I {gold}/include -I {gold}/ingress -I {gold}/common -F {gold}/ingress/ingress.f -F {gold}/common/common.f --top zm_ingress
prep -top zm_ingress
flatten
memory_map
opt -full
opt_clean -purge

[gate]
read_slang -G P=4 -I {gate}/include -I {gate}/ingress -I {gate}/common -F {gate}/ingress/ingress.f -F {gate}/common/common.f --top zm_ingress
prep -top zm_ingress
flatten
memory_map
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 1
