rtl/kv_pkg.sv
rtl/common/kv_reset_sync.sv
rtl/common/kv_fifo.sv
rtl/common/kv_ram_sp.sv
rtl/common/kv_ram_1r1w.sv
rtl/common/kv_mul.sv
rtl/common/kv_recip.sv
rtl/regs/kv_regs.sv
rtl/orient/kv_imu_ingress.sv
rtl/orient/kv_orient.sv
rtl/orient/kv_smoother.sv
rtl/mesh/kv_mesh.sv
rtl/plan/kv_coord.sv
rtl/plan/kv_planner.sv
rtl/cache/kv_cache.sv
rtl/cache/kv_axi_rd.sv
rtl/exec/kv_resampler.sv
rtl/exec/kv_writer.sv
rtl/sched/kv_sched.sv
rtl/kv_eis.sv
