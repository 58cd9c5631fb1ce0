# Hierarchy kept through synthesis

# Some modules stay separate inside the unit that is being synthesized, so
# that ABC maps each of them on its own. The choice computation of ABC gets
# slow on signals that are almost never true under random simulation, such
# as a pick among 96 entries, and on everything that such a signal selects or
# enables. A kept module boundary turns the signal into a free input of the
# next mapping. The retry queues and tracker entries are kept because ABC
# stalls on the ingress and the tracker once their replicas are flattened.
# The front end names every module instance by its path, hence the patterns,
# which never match the unit that is the top, and a pattern that matches no
# module only gives a warning.
foreach pattern {
  ahn_retry_queue$* ahn_link_rx$* ahn_link_tx$* ahn_trk_entry$*
  ahn_mem_sched$* ahn_mem_queue$* ahn_mem_age$* ahn_mem_err$*
  ahn_bwreg$* ahn_bwreg_level$*
  ahn_sf_s3$* ahn_sf_park$* ahn_sf_next$* ahn_sf_wq$*
} {
  setattr -mod -set keep_hierarchy 1 $pattern
}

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

# One retry queue module
# The front end gives each of the 128 retry queues a module of its own. They
# take no parameters, so the modules are alike, and mapping each one apart
# costs about half an hour. Every instance is pointed at the first module and
# the others are dropped as unused.
set queues [lsort [tee -q -s result.string select -list-mod ahn_retry_queue$*]]
if { [llength $queues] > 1 } {
  setparam -type [lindex $queues 0] t:ahn_retry_queue$*
}
