[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/front.f --top ahn_retry_queue
prep -top ahn_retry_queue
memory_map

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/front.f --top ahn_retry_queue
prep -top ahn_retry_queue
memory_map

# Partitions too large for the SAT solver go to abc, whose structural
# hashing merges the logic that the two copies share
[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
depth 2
engine abc pdr
