-F rtl/common.f
-F rtl/front.f
+incdir+dv/unit/ingress
dv/unit/ingress/ingress_model_pkg.sv
dv/unit/ingress/tb_ingress.sv
