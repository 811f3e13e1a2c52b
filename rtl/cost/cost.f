rtl/cost/cnk_cost_pkg.sv
rtl/cost/cnk_cost_linebuf.sv
rtl/cost/cnk_cost_fetch.sv
rtl/cost/cnk_cost_lane.sv
rtl/cost/cnk_cost.sv
