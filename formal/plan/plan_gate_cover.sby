[options]
mode cover
depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G LEMMAS=0 --blackboxed-module kv_plan_fp --blackboxed-module kv_ram_1r1w --blackboxed-module kv_fifo --blackboxed-module kv_cell_const --blackboxed-module kv_plan_corner kv_pkg.sv kv_plan_pkg.sv kv_fifo.sv kv_ram_1r1w.sv kv_cell_const.sv kv_blk_geom.sv kv_plan_corner.sv kv_plan_fp.sv kv_plan_jobs.sv kv_plan_step.sv kv_plan_lookup.sv kv_plan_choice.sv kv_plan_retry.sv kv_plan_done.sv kv_plan_slots.sv kv_planner.sv plan_gate.sv --top plan_gate
cutpoint -blackbox
cutpoint w:u_planner.sel_found w:u_planner.sel_stream w:u_planner.sel_slot w:u_planner.switch_wanted
cutpoint w:u_planner.u_jobs.job_found w:u_planner.u_jobs.job_stream w:u_planner.u_jobs.job_found_slot
cutpoint w:u_planner.done_found w:u_planner.done_stream w:u_planner.done_slot w:u_planner.credit_ok w:u_planner.wake
opt_clean
prep -top plan_gate
memory_map
opt -fast

[files]
../../rtl/kv_pkg.sv
../../rtl/plan/kv_plan_pkg.sv
../../rtl/common/kv_fifo.sv
../../rtl/common/kv_ram_1r1w.sv
../../rtl/plan/kv_cell_const.sv
../../rtl/plan/kv_blk_geom.sv
../../rtl/plan/kv_plan_corner.sv
../../rtl/plan/kv_plan_fp.sv
../../rtl/plan/kv_plan_jobs.sv
../../rtl/plan/kv_plan_step.sv
../../rtl/plan/kv_plan_lookup.sv
../../rtl/plan/kv_plan_choice.sv
../../rtl/plan/kv_plan_retry.sv
../../rtl/plan/kv_plan_done.sv
../../rtl/plan/kv_plan_slots.sv
../../rtl/plan/kv_planner.sv
plan_gate.sv
