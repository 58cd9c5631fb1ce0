[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/core.f --top ahn_tracker
prep -top ahn_tracker
memory_map

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/core.f --top ahn_tracker
prep -top ahn_tracker
memory_map

[strategy sat]
use sat
depth 2
