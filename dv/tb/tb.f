dv/tb/cnk_tb_pkg.sv
dv/tb/cnk_rec_ram_probe_pkg.sv
dv/tb/cnk_axi_mem.sv
dv/tb/cnk_apb_host.sv
dv/tb/tb_common.sv
dv/tb/tb_csr.sv
dv/tb/tb_rdma.sv
dv/tb/tb_wdma.sv
dv/tb/tb_rect.sv
dv/tb/tb_dsi.sv
dv/tb/tb_sgm.sv
dv/tb/tb_sel.sv
dv/tb/tb_rev.sv
dv/tb/tb_post.sv
dv/tb/tb_safe.sv
dv/tb/tb_ram_tiles.sv
dv/tb/cnk_axi_burst_monitor.sv
dv/tb/cnk_rec_ram_probe.sv
dv/tb/tb_top.sv
dv/tb/sva/cnk_fifo_sva.sv
dv/tb/sva/cnk_skid_sva.sv
dv/tb/sva/cnk_rdma_sva.sv
dv/tb/sva/cnk_wdma_sva.sv
dv/tb/sva/cnk_top_sva.sv
dv/tb/sva/cnk_record_sva.sv
dv/tb/sva/cnk_post_sva.sv
dv/tb/sva/cnk_post_lr_sva.sv
dv/tb/sva/cnk_sgm_sva.sv
rtl/common/cnk_ram_tiles.sv
rtl/common/cnk_ram_2p_tiles.sv
-f dv/tb/macros/macros.f
dv/tb/cnk_tb.sv
