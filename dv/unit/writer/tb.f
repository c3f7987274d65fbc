rtl/kv_pkg.sv
rtl/common/kv_fifo.sv
rtl/common/kv_ram_1r1w.sv
rtl/exec/kv_exec_pkg.sv
rtl/exec/kv_wr_addr.sv
rtl/exec/kv_wr_data.sv
rtl/exec/kv_wr_resp.sv
rtl/exec/kv_writer.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/writer/tb_writer.sv
