rtl/pkg/sd_pkg.sv
dv/common/sd_tb_math_pkg.sv
rtl/common/sd_reg_copy.sv
-f rtl/det/sd_det.f
+incdir+dv/unit/det
dv/model/sd_model_pkg.sv
dv/unit/det/det_tb_pkg.sv
dv/unit/det/det_if.sv
dv/unit/det/tb.sv
