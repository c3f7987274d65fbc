rtl/common/kv_macro_sp.sv
rtl/common/kv_macro_1r1w.sv
