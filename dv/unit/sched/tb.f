rtl/kv_pkg.sv
rtl/cache/kv_cache_pkg.sv
rtl/sched/kv_sched_pkg.sv
rtl/sched/kv_sched_source.sv
rtl/sched/kv_sched_check.sv
rtl/common/kv_mul.sv
rtl/sched/kv_sched_lens_setup.sv
rtl/sched/kv_sched_lens_points.sv
rtl/sched/kv_sched_lens.sv
rtl/sched/kv_sched_blocks.sv
rtl/sched/kv_sched_bank.sv
rtl/sched/kv_sched_check_passes.sv
rtl/sched/kv_sched_frame.sv
rtl/sched/kv_sched_arb.sv
rtl/sched/kv_sched.sv
+incdir+dv/unit/sched
dv/unit/sched/tb_sched_pkg.sv
dv/unit/sched/tb_sched.sv
