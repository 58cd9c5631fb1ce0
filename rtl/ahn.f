-F common.f
-F front.f
-F hazreg.f
-F filter.f
-F core.f
-F data.f
-F atomic.f
ahn_top.sv
