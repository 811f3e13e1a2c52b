rtl/wdma/cnk_wdma_pkg.sv
rtl/wdma/cnk_wdma_row.sv
rtl/wdma/cnk_wdma_hist.sv
rtl/wdma/cnk_wdma_rec.sv
rtl/wdma/cnk_wdma.sv
