[tasks]
prove default
cover
cover_six

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
cover_six: mode cover
cover_six: depth 16

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -G NUM=4 kv_pkg.sv kv_cache_pkg.sv kv_fifo.sv kv_ram_1r1w.sv kv_axi_rd_guard.sv kv_axi_rd_issue.sv kv_axi_rd.sv axi_rd_check.sv --top axi_rd_check
cover: read_slang -D SYNTHESIS -D FORMAL -G NUM=4 -G LEMMAS=0 kv_pkg.sv kv_cache_pkg.sv kv_fifo.sv kv_ram_1r1w.sv kv_axi_rd_guard.sv kv_axi_rd_issue.sv kv_axi_rd.sv axi_rd_check.sv --top axi_rd_check
cover_six: read_slang -D SYNTHESIS -D FORMAL -G NUM=6 -G LEMMAS=0 kv_pkg.sv kv_cache_pkg.sv kv_fifo.sv kv_ram_1r1w.sv kv_axi_rd_guard.sv kv_axi_rd_issue.sv kv_axi_rd.sv axi_rd_check.sv --top axi_rd_check
prep -top axi_rd_check
memory_map
opt -fast

[files]
../../rtl/kv_pkg.sv
../../rtl/cache/kv_cache_pkg.sv
../../rtl/common/kv_fifo.sv
../../rtl/common/kv_ram_1r1w.sv
../../rtl/cache/kv_axi_rd_guard.sv
../../rtl/cache/kv_axi_rd_issue.sv
../../rtl/cache/kv_axi_rd.sv
axi_rd_check.sv
