+define+KV_GATE
-f rtl/kv_eis.f
dv/model/kv_pixel_pkg.sv
dv/model/kv_frame_io.sv
dv/model/kv_geom_pkg.sv
dv/top/kv_tb_if.sv
dv/top/kv_bfm_pkg.sv
dv/top/kv_reg_pkg.sv
dv/top/kv_sb_pkg.sv
dv/top/kv_rand_pkg.sv
dv/gate/kv_gate_pkg.sv
+incdir+dv/top
+incdir+dv/gate
dv/top/tb_eis.sv
dv/top/kv_props.sv
