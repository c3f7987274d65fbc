[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 2

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS kv_pkg.sv kv_cache_pkg.sv kv_cache_policy.sv takeover_check.sv --top takeover_check
prep -top takeover_check

[files]
../../rtl/kv_pkg.sv
../../rtl/cache/kv_cache_pkg.sv
../../rtl/cache/kv_cache_policy.sv
takeover_check.sv
