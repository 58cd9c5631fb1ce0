ahn_ingress_pkg.sv
ahn_link_rx.sv
ahn_link_tx.sv
ahn_link.sv
ahn_retry_queue.sv
ahn_credit_arb.sv
ahn_admission.sv
ahn_ingress.sv
