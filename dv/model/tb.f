dv/model/kv_pixel_pkg.sv
dv/model/kv_frame_io.sv
dv/model/kv_geom_pkg.sv
dv/top/kv_tb_if.sv
dv/top/kv_bfm_pkg.sv
dv/model/tb_model.sv
