rtl/kv_pkg.sv
rtl/common/kv_fifo.sv
rtl/common/kv_ram_sp.sv
rtl/common/kv_ram_1r1w.sv
dv/unit/common/tb_common.sv
