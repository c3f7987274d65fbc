rtl/kv_pkg.sv
rtl/common/kv_fifo.sv
rtl/common/kv_mul.sv
rtl/orient/kv_orient_pkg.sv
rtl/orient/kv_quat_mac.sv
rtl/orient/kv_imu_ingress.sv
dv/unit/orient/orient_tb_pkg.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/imu/tb_imu.sv
