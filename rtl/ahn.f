-F common.f
-F atomic.f
-F front.f
-F hazreg.f
-F filter.f
-F core.f
-F data.f
ahn_top.sv
