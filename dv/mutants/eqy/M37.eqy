[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/data.f --top ahn_memport_axi
prep -top ahn_memport_axi
memory_map
opt -full

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/data.f --top ahn_memport_axi
prep -top ahn_memport_axi
memory_map
opt -full

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
