rtl/kv_pkg.sv
rtl/plan/kv_plan_pkg.sv
dv/unit/common/coord_model_pkg.sv
rtl/plan/kv_cell_const.sv
rtl/plan/kv_blk_geom.sv
rtl/plan/kv_coord_lerp.sv
rtl/plan/kv_coord.sv
dv/unit/coord/tb_coord.sv
