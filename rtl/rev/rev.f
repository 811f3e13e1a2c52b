rtl/rev/cnk_rev_pkg.sv
rtl/rev/cnk_rev_encode.sv
rtl/rev/cnk_rev_decode.sv
rtl/rev/cnk_rev_buf.sv
rtl/rev/cnk_rev.sv
