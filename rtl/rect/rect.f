rtl/rect/cnk_rect_pkg.sv
rtl/rect/cnk_rect_window.sv
rtl/rect/cnk_rect_issue.sv
rtl/rect/cnk_rect_cache.sv
rtl/rect/cnk_rect_blend.sv
rtl/rect/cnk_rect_decim.sv
rtl/rect/cnk_rect.sv
