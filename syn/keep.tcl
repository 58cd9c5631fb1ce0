# Hierarchy kept through synthesis of the whole design

# Units stay separate modules, so that each is mapped on its own and cells
# and paths can be reported per unit. The retry queues and tracker entries
# are kept too, because ABC stalls on the ingress and the tracker once their
# replicas are flattened into them. The front end names every module
# instance by its path, hence the patterns.
if { $::env(DESIGN_NAME) == "ahn_top" } {
  foreach pattern {
    ahn_ingress$* ahn_admission$* ahn_credit_arb$* ahn_retry_queue$*
    ahn_link_rx$* ahn_link_tx$* ahn_hazard$* ahn_sf$* ahn_binv$*
    ahn_tracker$* ahn_trk_entry$* ahn_snoop$* ahn_databuf$* ahn_regs$*
    ahn_part_mon$* ahn_memport_mesh$* ahn_memport_axi$*
  } {
    setattr -mod -set keep_hierarchy 1 $pattern
  }
}


# The tracker synthesized on its own keeps its entries for the same reason.
if { $::env(DESIGN_NAME) == "ahn_tracker" } {
  setattr -mod -set keep_hierarchy 1 ahn_trk_entry$*
}
