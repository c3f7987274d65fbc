rtl/kv_pkg.sv
rtl/common/kv_fifo.sv
rtl/common/kv_ram_sp.sv
rtl/common/kv_ram_1r1w.sv
rtl/common/kv_mul.sv
rtl/common/kv_recip.sv
rtl/orient/kv_orient_pkg.sv
rtl/orient/kv_quat_mac.sv
rtl/orient/kv_imu_ingress.sv
rtl/orient/kv_orient_integ.sv
rtl/orient/kv_orient_nlerp.sv
rtl/orient/kv_orient_search.sv
rtl/orient/kv_orient_round_sum.sv
rtl/orient/kv_orient_extrap.sv
rtl/orient/kv_orient.sv
dv/unit/orient/orient_tb_pkg.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/orient/tb_orient.sv
