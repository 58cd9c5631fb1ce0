# Hierarchy kept through synthesis

# Some modules stay separate inside the unit that is being synthesized, so
# that ABC maps each of them on its own. The choice computation of ABC gets
# slow on signals that are almost never true under random simulation, such
# as a pick among 96 entries, and on everything that such a signal selects or
# enables. A kept module boundary turns the signal into a free input of the
# next mapping. The retry queues and tracker entries are kept because ABC
# stalls on the ingress and the tracker once their replicas are flattened.
# The tracker's central rules, issue stage and decision units, and the parts
# of the data buffer, are kept as well, so that no single mapping holds a
# whole unit. A scheduler stays inside the module that muxes by its grant.
# As a free input the grant would have many bits set under random simulation,
# and the 88-way muxes it steers would then look constant.
# The front end names every module instance by its path, hence the patterns,
# which never match the unit that is the top, and a pattern that matches no
# module only gives a warning.
foreach pattern {
  ahn_retry_queue$* ahn_link_rx$* ahn_link_tx$* ahn_trk_entry$*
  ahn_trk_lookup$* ahn_trk_snooped$* ahn_trk_rx$* ahn_trk_retire$*
  ahn_trk_decide$* ahn_trk_issue$* ahn_trk_atomic$*
  ahn_databuf_merge$* ahn_databuf_masks$* ahn_databuf_send$*
  ahn_mem_sched$* ahn_mem_queue$* ahn_mem_age$* ahn_mem_err$*
  ahn_bwreg$* ahn_bwreg_level$* ahn_bwreg_token$*
  ahn_sf_s3$* ahn_sf_s3_match$* ahn_sf_s3_compare$*
  ahn_sf_park$* ahn_sf_next$* ahn_sf_wq$*
  ahn_snoop_match$* ahn_snoop_fold$* ahn_snoop_done$*
} {
  setattr -mod -set keep_hierarchy 1 $pattern
}

# Reset copies
# Every stage of the reset distribution stays a module of its own. The copies
# share one input, so they would otherwise be merged into a single flop that
# drives the whole design.
setattr -mod -set keep_hierarchy 1 ahn_reset$*

# Parameters of black boxes
# A run that takes units as black boxes drops their parameters, because the
# static timer cannot read parameters on an instance. Each unit's netlist is
# synthesized with the values that the design gives it.
if { [info exists ::env(SYNTH_BLACKBOXES)] } {
  foreach module $::env(SYNTH_BLACKBOXES) {
    set cells [tee -q -s result.string dump t:$module]
    foreach {match name} [regexp -all -inline {parameter \\(\S+)} $cells] {
      setparam -unset $name t:$module
    }
  }
}

# One module per replicated block
# The front end gives each of the 128 retry queues, the 88 tracker entries
# and the eight decision units a module of its own. The instances of each
# take the same parameters, so the modules are alike, and mapping each one
# apart costs about half an hour for the queues and ten minutes for the
# entries. Every instance is pointed at the first module and the others are
# dropped as unused.
foreach base {ahn_retry_queue ahn_trk_entry ahn_trk_decide} {
  set copies [lsort [tee -q -s result.string select -list-mod $base$*]]
  if { [llength $copies] > 1 } {
    setparam -type [lindex $copies 0] t:$base$*
  }
}
