rtl/kv_pkg.sv
rtl/common/kv_fifo.sv
rtl/common/kv_ram_1r1w.sv
rtl/common/kv_ram_sp.sv
rtl/common/kv_mul.sv
rtl/common/kv_recip.sv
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
dv/unit/mesh/tb_mesh.sv
