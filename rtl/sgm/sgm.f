rtl/sgm/cnk_sgm_pkg.sv
rtl/sgm/cnk_sgm_path.sv
rtl/sgm/cnk_sgm_min.sv
rtl/sgm/cnk_sgm_pbuf.sv
rtl/sgm/cnk_sgm.sv
