[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -G NUM=4 kv_pkg.sv kv_cache_pkg.sv kv_cache_mshr.sv mshr_check.sv --top mshr_check
prep -top mshr_check

[files]
../../rtl/kv_pkg.sv
../../rtl/cache/kv_cache_pkg.sv
../../rtl/cache/kv_cache_mshr.sv
mshr_check.sv
