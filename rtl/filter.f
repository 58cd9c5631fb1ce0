ahn_sf_pkg.sv
ahn_sf_ecc_dec.sv
ahn_sf_victim.sv
ahn_sf_wq.sv
ahn_sf_park.sv
ahn_sf_array.sv
ahn_sf_s3_match.sv
ahn_sf_s3_compare.sv
ahn_sf_s3.sv
ahn_sf_poison.sv
ahn_sf_next.sv
ahn_sf.sv
ahn_binv.sv
