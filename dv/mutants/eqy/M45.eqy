[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/filter.f --top ahn_sf_s3
prep -top ahn_sf_s3
memory_map

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/filter.f --top ahn_sf_s3
prep -top ahn_sf_s3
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
