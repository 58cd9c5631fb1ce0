[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/atomic.f --top ahn_atomic
prep -top ahn_atomic
memory_map
opt -full

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/atomic.f --top ahn_atomic
prep -top ahn_atomic
memory_map
opt -full

[strategy sat]
use sat
depth 2
