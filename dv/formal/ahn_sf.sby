# Read-modify-write bypass of the snoop filter: S3 sees the last write to each
# way of its set, from S4, the write queue, the scrub register, a recent drain
# or the macro. Bounded at 8 cycles from reset: one cycle of reset, two rows
# of array initialization and five cycles of operations.
[options]
mode bmc
depth 8
timeout 900

[engines]
smtbmc bitwuzla

[script]
plugin -i slang
read_slang -D SYNTHESIS -D FORMAL ahn_pkg.sv ahn_sf_pkg.sv ahn_ram_1p.sv ahn_sf_array.sv ahn_sf_ecc_dec.sv ahn_sf_next.sv ahn_sf_park.sv ahn_sf_s3_match.sv ahn_sf_s3_compare.sv ahn_sf_s3.sv ahn_sf_poison.sv ahn_sf_victim.sv ahn_sf_wq.sv ahn_sf.sv ahn_sf_formal.sv --top ahn_sf_formal
prep -top ahn_sf_formal

[files]
../../rtl/ahn_pkg.sv
../../rtl/ahn_sf_pkg.sv
../../rtl/ahn_ram_1p.sv
../../rtl/ahn_sf_array.sv
../../rtl/ahn_sf_ecc_dec.sv
../../rtl/ahn_sf_next.sv
../../rtl/ahn_sf_park.sv
../../rtl/ahn_sf_s3_match.sv
../../rtl/ahn_sf_s3_compare.sv
../../rtl/ahn_sf_s3.sv
../../rtl/ahn_sf_poison.sv
../../rtl/ahn_sf_victim.sv
../../rtl/ahn_sf_wq.sv
../../rtl/ahn_sf.sv
ahn_sf_formal.sv
