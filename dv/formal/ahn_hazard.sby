# Arrival order of the hazard CAM: every request's lookup leaves exactly
# once, after every older request to its line has retired, and within the
# bound of the round-robin pick
[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang -D SYNTHESIS -D FORMAL -D AHN_NUM_REQ_ID=4 ahn_pkg.sv ahn_hazard.sv ahn_hazard_formal.sv --top ahn_hazard_formal
prep -top ahn_hazard_formal

[files]
../../rtl/ahn_pkg.sv
../../rtl/ahn_hazard.sv
ahn_hazard_formal.sv
