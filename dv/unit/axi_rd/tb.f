rtl/kv_pkg.sv
rtl/common/kv_fifo.sv
rtl/common/kv_ram_sp.sv
rtl/common/kv_ram_1r1w.sv
rtl/cache/kv_cache_pkg.sv
rtl/cache/kv_axi_rd_guard.sv
rtl/cache/kv_axi_rd_issue.sv
rtl/cache/kv_axi_rd.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/common/kv_tb_checks_pkg.sv
dv/unit/axi_rd/tb_axi_rd.sv
