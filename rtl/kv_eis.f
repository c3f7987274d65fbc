rtl/kv_pkg.sv
rtl/common/kv_reset_sync.sv
rtl/common/kv_fifo.sv
rtl/common/kv_ram_sp.sv
rtl/common/kv_ram_1r1w.sv
rtl/common/kv_mul.sv
rtl/common/kv_recip.sv
rtl/regs/kv_regs_pkg.sv
rtl/regs/kv_regs_apb.sv
rtl/regs/kv_regs_lens.sv
rtl/regs/kv_regs_status.sv
rtl/regs/kv_regs.sv
rtl/orient/kv_orient_pkg.sv
rtl/orient/kv_quat_mac.sv
rtl/orient/kv_imu_ingress.sv
rtl/orient/kv_orient_integ.sv
rtl/orient/kv_orient_nlerp.sv
rtl/orient/kv_orient_search.sv
rtl/orient/kv_orient_round_sum.sv
rtl/orient/kv_orient_extrap.sv
rtl/orient/kv_orient.sv
rtl/orient/kv_smoother_norm.sv
rtl/orient/kv_smoother_margin.sv
rtl/orient/kv_smoother_clamp.sv
rtl/orient/kv_smoother_calc.sv
rtl/orient/kv_smoother.sv
rtl/mesh/kv_mesh_pkg.sv
rtl/mesh/kv_mesh_dot.sv
rtl/mesh/kv_mesh_query.sv
rtl/mesh/kv_mesh_camera.sv
rtl/mesh/kv_mesh_limit.sv
rtl/mesh/kv_mesh_engine.sv
rtl/mesh/kv_mesh_sched.sv
rtl/mesh/kv_mesh_ring.sv
rtl/mesh/kv_mesh_lens.sv
rtl/mesh/kv_mesh_lens_table.sv
rtl/mesh/kv_mesh.sv
rtl/plan/kv_plan_pkg.sv
rtl/plan/kv_cell_const.sv
rtl/plan/kv_blk_geom.sv
rtl/plan/kv_coord_lerp.sv
rtl/plan/kv_coord.sv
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
rtl/cache/kv_cache_pkg.sv
rtl/cache/kv_cache_policy.sv
rtl/cache/kv_cache_bank.sv
rtl/cache/kv_cache_pins.sv
rtl/cache/kv_cache_mshr.sv
rtl/cache/kv_cache_ways.sv
rtl/cache/kv_cache_lanes.sv
rtl/cache/kv_cache_decide.sv
rtl/cache/kv_cache.sv
rtl/cache/kv_axi_rd_guard.sv
rtl/cache/kv_axi_rd_issue.sv
rtl/cache/kv_axi_rd.sv
rtl/exec/kv_exec_pkg.sv
rtl/exec/kv_rs_coef.sv
rtl/exec/kv_rs_taps.sv
rtl/exec/kv_rs_lanes.sv
rtl/exec/kv_rs_loader.sv
rtl/exec/kv_rs_filter.sv
rtl/exec/kv_resampler.sv
rtl/exec/kv_wr_addr.sv
rtl/exec/kv_wr_data.sv
rtl/exec/kv_wr_resp.sv
rtl/exec/kv_writer.sv
rtl/sched/kv_sched_pkg.sv
rtl/sched/kv_sched_source.sv
rtl/sched/kv_sched_check.sv
rtl/sched/kv_sched_lens_setup.sv
rtl/sched/kv_sched_lens_points.sv
rtl/sched/kv_sched_lens.sv
rtl/sched/kv_sched_blocks.sv
rtl/sched/kv_sched_bank.sv
rtl/sched/kv_sched_check_passes.sv
rtl/sched/kv_sched_frame.sv
rtl/sched/kv_sched_arb.sv
rtl/sched/kv_sched.sv
rtl/kv_eis.sv
