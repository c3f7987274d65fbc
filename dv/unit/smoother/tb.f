rtl/kv_pkg.sv
rtl/common/kv_mul.sv
rtl/common/kv_recip.sv
rtl/orient/kv_orient_pkg.sv
rtl/orient/kv_quat_mac.sv
rtl/orient/kv_smoother_norm.sv
rtl/orient/kv_smoother_budget.sv
rtl/orient/kv_smoother_margin.sv
rtl/orient/kv_smoother_clamp.sv
rtl/orient/kv_smoother_calc.sv
rtl/orient/kv_smoother.sv
dv/unit/orient/orient_tb_pkg.sv
dv/unit/smoother/smoother_tb_pkg.sv
dv/unit/smoother/tb_smoother.sv
