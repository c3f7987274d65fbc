rtl/kv_pkg.sv
rtl/regs/kv_regs_pkg.sv
rtl/regs/kv_regs_apb.sv
rtl/regs/kv_regs_lens.sv
rtl/regs/kv_regs_status.sv
rtl/regs/kv_regs.sv
dv/unit/regs/tb_regs_pkg.sv
dv/unit/regs/tb_regs.sv
