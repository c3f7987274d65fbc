[tasks]
prove_s0 prove s0
prove_s1 prove s1
prove_s2 prove s2
prove_s3 prove s3
cover_s1 cover s1

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
s0: read_slang -D SYNTHESIS -G TARGET=0 kv_pkg.sv kv_sched_pkg.sv kv_sched_arb.sv sched_bound.sv --top sched_bound
s1: read_slang -D SYNTHESIS -G TARGET=1 kv_pkg.sv kv_sched_pkg.sv kv_sched_arb.sv sched_bound.sv --top sched_bound
s2: read_slang -D SYNTHESIS -G TARGET=2 kv_pkg.sv kv_sched_pkg.sv kv_sched_arb.sv sched_bound.sv --top sched_bound
s3: read_slang -D SYNTHESIS -G TARGET=3 kv_pkg.sv kv_sched_pkg.sv kv_sched_arb.sv sched_bound.sv --top sched_bound
prep -top sched_bound

[files]
../../rtl/kv_pkg.sv
../../rtl/sched/kv_sched_pkg.sv
../../rtl/sched/kv_sched_arb.sv
sched_bound.sv
