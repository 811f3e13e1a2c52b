# Blocks of make pnr: top module, file lists, macros and floorplan density

# Line cache and sampler of one camera
rect_TOP := cnk_rect
rect_LISTS := rtl/common/common.f rtl/rect/rect.f
rect_MACROS := fakeram7_256x32
rect_UTILIZATION := 40

# One upper aggregation path with its path buffer (syn/pnr/cnk_sgm_upper.sv)
sgm_upper_TOP := cnk_sgm_upper
sgm_upper_LISTS := rtl/common/common.f rtl/sgm/sgm.f
sgm_upper_EXTRA := syn/pnr/cnk_sgm_upper.sv
sgm_upper_MACROS := fakeram7_256x256 fakeram7_256x32
sgm_upper_UTILIZATION := 45

# Registers and descriptor queue
csr_TOP := cnk_csr
csr_LISTS := rtl/common/common.f rtl/csr/csr.f
csr_UTILIZATION := 55

# Job sequencer, watchdog, ECC counters and signatures
safe_TOP := cnk_safe
safe_LISTS := rtl/common/common.f rtl/safe/safe.f
safe_UTILIZATION := 55

# AXI4 read streams
rdma_TOP := cnk_rdma
rdma_LISTS := rtl/common/common.f rtl/rdma/rdma.f
rdma_UTILIZATION := 55
