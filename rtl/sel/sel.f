rtl/sel/cnk_sel_pkg.sv
rtl/sel/cnk_sel_argmin.sv
rtl/sel/cnk_sel.sv
