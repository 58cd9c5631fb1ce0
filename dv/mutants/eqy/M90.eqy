[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/filter.f --top ahn_sf_victim
prep -top ahn_sf_victim

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/filter.f --top ahn_sf_victim
prep -top ahn_sf_victim

[strategy sat]
use sat
depth 1
