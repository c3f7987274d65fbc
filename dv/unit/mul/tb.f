rtl/kv_pkg.sv
rtl/common/kv_mul.sv
dv/unit/mul/tb_mul.sv
