rtl/rev/cnk_rev.sv
