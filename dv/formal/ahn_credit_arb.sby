# Order of the credit arbiter: while a requester shows an offer, no other
# requester of its class is granted twice before it. Proved by k-induction.
[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang -D SYNTHESIS -D FORMAL ahn_pkg.sv ahn_ingress_pkg.sv ahn_credit_arb.sv ahn_credit_arb_formal.sv --top ahn_credit_arb_formal
prep -top ahn_credit_arb_formal

[files]
../../rtl/ahn_pkg.sv
../../rtl/ahn_ingress_pkg.sv
../../rtl/ahn_credit_arb.sv
ahn_credit_arb_formal.sv
