rtl/dsi/cnk_dsi_pkg.sv
rtl/cost/cnk_cost_pe.sv
rtl/dsi/cnk_dsi_sched.sv
rtl/dsi/cnk_dsi_guide.sv
rtl/dsi/cnk_dsi_window.sv
rtl/dsi/cnk_dsi.sv
