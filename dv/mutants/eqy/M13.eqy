[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/front.f --top ahn_credit_arb
prep -top ahn_credit_arb
memory_map
opt -full

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/front.f --top ahn_credit_arb
prep -top ahn_credit_arb
memory_map
opt -full

[strategy sat]
use sat
depth 2
