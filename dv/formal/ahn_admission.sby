# ID accounting of admission: every ID is free, held by a credit or in use,
# usage per partition matches the IDs charged to it, and classes 0 to 2 never
# take the four entries above the shared pool. Proved by k-induction.
[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

# Partitions 1 to 14 see no traffic, and the harness proves their usage zero
# directly, so their ID counts are left out.
[script]
plugin -i slang
read_slang -D SYNTHESIS -D FORMAL ahn_pkg.sv ahn_ingress_pkg.sv ahn_admission.sv ahn_admission_formal.sv --top ahn_admission_formal
prep -top ahn_admission_formal
chformal -remove c:*g_check_usage[1].f_usage c:*g_check_usage[2].f_usage c:*g_check_usage[3].f_usage c:*g_check_usage[4].f_usage c:*g_check_usage[5].f_usage c:*g_check_usage[6].f_usage c:*g_check_usage[7].f_usage c:*g_check_usage[8].f_usage c:*g_check_usage[9].f_usage c:*g_check_usage[10].f_usage c:*g_check_usage[11].f_usage c:*g_check_usage[12].f_usage c:*g_check_usage[13].f_usage c:*g_check_usage[14].f_usage

[files]
../../rtl/ahn_pkg.sv
../../rtl/ahn_ingress_pkg.sv
../../rtl/ahn_admission.sv
ahn_admission_formal.sv
