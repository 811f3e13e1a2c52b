rtl/safe/cnk_safe_ecc.sv
rtl/safe/cnk_safe_sig.sv
rtl/safe/cnk_safe.sv
rtl/safe/cnk_safe_guide.sv
