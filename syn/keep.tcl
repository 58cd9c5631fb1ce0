# Hierarchy kept through synthesis

# Units stay separate modules, so that each is mapped on its own and cells
# and paths can be reported per unit. The retry queues and tracker entries
# are kept too, because ABC stalls on the ingress and the tracker once their
# replicas are flattened into them. That holds for a unit synthesized as its
# own top, so the patterns apply whatever the top is, and a pattern that
# matches no module only gives a warning. The front end names every module
# instance by its path, hence the patterns, which never match the top itself.
foreach pattern {
  ahn_ingress$* ahn_admission$* ahn_credit_arb$* ahn_retry_queue$*
  ahn_link_rx$* ahn_link_tx$* ahn_hazard$* ahn_sf$* ahn_binv$*
  ahn_tracker$* ahn_trk_entry$* ahn_snoop$* ahn_databuf$* ahn_regs$*
  ahn_part_mon$* ahn_memport_mesh$* ahn_memport_axi$*
} {
  setattr -mod -set keep_hierarchy 1 $pattern
}
