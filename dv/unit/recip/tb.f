rtl/kv_pkg.sv
rtl/common/kv_mul.sv
rtl/common/kv_recip.sv
dv/unit/recip/tb_recip.sv
