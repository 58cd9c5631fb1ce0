[gold]
read_slang -D SYNTHESIS -F gold/common.f -F gold/atomic.f -F gold/core.f --top ahn_trk_issue
prep -top ahn_trk_issue
memory_map

[gate]
read_slang -D SYNTHESIS -F gate/common.f -F gate/atomic.f -F gate/core.f --top ahn_trk_issue
prep -top ahn_trk_issue
memory_map

# One partition per bus instead of one per group of bits, to keep their
# number down
[partition *]
merge dat_accept
merge dat_action
merge dat_grant
merge dat_index
merge dat_req
merge dat_request
merge mem_accept
merge mem_action
merge mem_grant
merge mem_index
merge mem_req
merge mem_request
merge o_dat_send
merge o_dat_send_valid
merge o_dat_taken
merge o_mem_req
merge o_mem_req_valid
merge o_mem_taken
merge o_rsp
merge o_rsp_taken
merge o_rsp_valid
merge o_snp_job
merge o_snp_job_valid
merge o_snp_taken
merge o_upd_taken
merge o_update
merge o_update_valid
merge rsp_accept
merge rsp_action
merge rsp_grant
merge rsp_index
merge rsp_req
merge rsp_request
merge snp_accept
merge snp_action
merge snp_grant
merge snp_index
merge snp_req
merge snp_request
merge snp_view
merge upd_accept
merge upd_grant
merge upd_index
merge upd_req
merge upd_request
merge upd_view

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
