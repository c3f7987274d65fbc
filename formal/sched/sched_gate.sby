[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS kv_pkg.sv kv_cache_pkg.sv kv_sched_pkg.sv kv_sched_source.sv kv_sched_check.sv kv_sched_blocks.sv kv_sched_bank.sv kv_sched_lens_off.sv kv_sched_check_passes.sv kv_sched_frame.sv sched_gate.sv --top sched_gate
prep -top sched_gate

[files]
../../rtl/kv_pkg.sv
../../rtl/cache/kv_cache_pkg.sv
../../rtl/sched/kv_sched_pkg.sv
../../rtl/sched/kv_sched_source.sv
../../rtl/sched/kv_sched_check.sv
../../rtl/sched/kv_sched_blocks.sv
../../rtl/sched/kv_sched_bank.sv
kv_sched_lens_off.sv
../../rtl/sched/kv_sched_check_passes.sv
../../rtl/sched/kv_sched_frame.sv
sched_gate.sv
