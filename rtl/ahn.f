-F common.f
-F front.f
-F filter.f
-F core.f
ahn_top.sv
