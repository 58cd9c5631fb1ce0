ahn_trk_pkg.sv
ahn_trk_sched.sv
ahn_trk_monitor.sv
ahn_trk_entry.sv
ahn_trk_decide.sv
ahn_trk_atomic.sv
ahn_trk_lookup.sv
ahn_trk_snooped.sv
ahn_trk_rx.sv
ahn_trk_retire.sv
ahn_trk_issue.sv
ahn_tracker.sv
