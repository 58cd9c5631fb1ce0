-F rtl/common.f
rtl/ahn_snoop_pkg.sv
rtl/ahn_snoop_match.sv
rtl/ahn_snoop_fold.sv
rtl/ahn_snoop_done.sv
rtl/ahn_snoop_issue.sv
rtl/ahn_snoop.sv
dv/unit/snoop/tb_snoop.sv
