[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/atomic.f -F gold/core.f --top ahn_trk_issue
prep -top ahn_trk_issue
memory_map

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/atomic.f -F gate/core.f --top ahn_trk_issue
prep -top ahn_trk_issue
memory_map

# One partition per family of buses instead of one per group of bits, to
# keep their number down
[partition *]
merge dat_*
merge mem_*
merge rsp_*
merge snp_*
merge upd_*
merge o_*
merge u_dat_sched.*
merge u_mem_sched.*
merge u_rsp_sched.*
merge u_snp_sched.*
merge u_upd_sched.*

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
