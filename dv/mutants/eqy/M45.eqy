[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/filter.f --top ahn_sf_s3
prep -top ahn_sf_s3
memory_map
opt -full

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/filter.f --top ahn_sf_s3
prep -top ahn_sf_s3
memory_map
opt -full

[strategy sat]
use sat
depth 2
