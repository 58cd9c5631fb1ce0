# Link credits at the product sizes: the credits lent to a sender and the
# flits buffered never pass a receive buffer's credits, and every flit sent
# spends a credit already held
[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang -D SYNTHESIS -D FORMAL ahn_pkg.sv ahn_fifo.sv ahn_link_rx.sv ahn_link_tx.sv ahn_link.sv ahn_link_formal.sv --top ahn_link_formal
prep -top ahn_link_formal

[files]
../../rtl/ahn_pkg.sv
../../rtl/ahn_fifo.sv
../../rtl/ahn_link_rx.sv
../../rtl/ahn_link_tx.sv
../../rtl/ahn_link.sv
ahn_link_formal.sv
