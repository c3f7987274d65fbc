[tasks]
hold
hold_last
oldest
cover

[options]
hold: mode prove
hold: depth 5
hold_last: mode prove
hold_last: depth 5
oldest: mode prove
oldest: depth 5
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
hold: read_slang -D SYNTHESIS -D HOLD kv_pkg.sv kv_cache_pkg.sv kv_cache_policy.sv kv_cache_decide.sv kv_cache_pins.sv holders_check.sv --top holders_check
hold_last: read_slang -D SYNTHESIS -D HOLD -G SET=47 kv_pkg.sv kv_cache_pkg.sv kv_cache_policy.sv kv_cache_decide.sv kv_cache_pins.sv holders_check.sv --top holders_check
oldest: read_slang -D SYNTHESIS -D HOLD -D OLDEST kv_pkg.sv kv_cache_pkg.sv kv_cache_policy.sv kv_cache_decide.sv kv_cache_pins.sv holders_check.sv --top holders_check
cover: read_slang -D SYNTHESIS kv_pkg.sv kv_cache_pkg.sv kv_cache_policy.sv kv_cache_decide.sv kv_cache_pins.sv holders_check.sv --top holders_check
prep -top holders_check
memory_map
opt -fast

[files]
../../rtl/kv_pkg.sv
../../rtl/cache/kv_cache_pkg.sv
../../rtl/cache/kv_cache_policy.sv
../../rtl/cache/kv_cache_decide.sv
../../rtl/cache/kv_cache_pins.sv
holders_check.sv
