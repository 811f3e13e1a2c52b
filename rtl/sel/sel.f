rtl/sel/cnk_sel_pkg.sv
rtl/sel/cnk_sel_argmin.sv
rtl/sel/cnk_sel_second.sv
rtl/sel/cnk_sel_divider.sv
rtl/sel/cnk_sel_refine.sv
rtl/sel/cnk_sel_rwin.sv
rtl/sel/cnk_sel.sv
