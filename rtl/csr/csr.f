rtl/csr/cnk_csr_pkg.sv
rtl/csr/cnk_csr_desc_check.sv
rtl/csr/cnk_csr_desc_queue.sv
rtl/csr/cnk_csr.sv
