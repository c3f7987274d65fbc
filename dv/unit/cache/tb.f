rtl/kv_pkg.sv
rtl/common/kv_fifo.sv
rtl/common/kv_ram_sp.sv
rtl/common/kv_ram_1r1w.sv
rtl/cache/kv_cache_pkg.sv
rtl/cache/kv_cache_policy.sv
rtl/cache/kv_cache_bank.sv
rtl/cache/kv_cache_pins.sv
rtl/cache/kv_cache_mshr.sv
rtl/cache/kv_cache_ways.sv
rtl/cache/kv_cache_lanes.sv
rtl/cache/kv_cache_decide.sv
rtl/cache/kv_cache.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/common/kv_tb_checks_pkg.sv
dv/unit/cache/tb_cache.sv
