rtl/kv_pkg.sv
rtl/common/kv_fifo.sv
rtl/common/kv_ram_1r1w.sv
rtl/exec/kv_exec_pkg.sv
rtl/exec/kv_rs_coef.sv
rtl/exec/kv_rs_taps.sv
rtl/exec/kv_rs_lanes.sv
rtl/exec/kv_rs_loader.sv
rtl/exec/kv_rs_filter.sv
rtl/exec/kv_resampler.sv
dv/unit/resampler/rs_model_pkg.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/resampler/tb_resampler.sv
