rtl/kv_pkg.sv
rtl/common/kv_fifo.sv
rtl/common/kv_macro_1r1w.sv
rtl/common/kv_ram_1r1w.sv
rtl/plan/kv_plan_pkg.sv
dv/unit/common/coord_model_pkg.sv
rtl/plan/kv_cell_const.sv
rtl/plan/kv_blk_geom.sv
rtl/plan/kv_plan_corner.sv
rtl/plan/kv_plan_fp.sv
rtl/plan/kv_plan_jobs.sv
rtl/plan/kv_plan_step.sv
rtl/plan/kv_plan_lookup.sv
rtl/plan/kv_plan_choice.sv
rtl/plan/kv_plan_retry.sv
rtl/plan/kv_plan_done.sv
rtl/plan/kv_plan_slots.sv
rtl/plan/kv_planner.sv
rtl/plan/kv_coord_lerp.sv
rtl/plan/kv_coord.sv
dv/unit/planner/tb_planner.sv
