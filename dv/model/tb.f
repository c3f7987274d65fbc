dv/model/kv_pixel_pkg.sv
dv/model/kv_frame_io.sv
dv/model/kv_geom_pkg.sv
dv/model/tb_model.sv
