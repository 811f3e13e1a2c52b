# Blocks of make pnr: top module, file lists, macros and floorplan density

# Line cache and sampler of one camera
rect_TOP := cnk_rect
rect_LISTS := rtl/common/common.f rtl/rect/rect.f
rect_MACROS := fakeram7_256x32
rect_UTILIZATION := 40

# Path buffer of one upper aggregation path
sgm_pbuf_TOP := cnk_sgm_pbuf
sgm_pbuf_LISTS := rtl/common/common.f rtl/sgm/sgm.f
sgm_pbuf_MACROS := fakeram7_256x256 fakeram7_256x32
sgm_pbuf_UTILIZATION := 45

# Recurrence of one aggregation path
sgm_path_TOP := cnk_sgm_path
sgm_path_LISTS := rtl/common/common.f rtl/sgm/sgm.f
sgm_path_UTILIZATION := 55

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

# Mesh expansion of one camera, at the full width. At 512 a node row has 17
# nodes, or five RAM words, and cnk_mesh_nodes stops the build because its
# word address needs a power of two.
mesh_TOP := cnk_mesh
mesh_MAX_WIDTH := 1920
mesh_LISTS := rtl/common/common.f rtl/mesh/mesh.f
mesh_MACROS := fakeram7_64x28
mesh_UTILIZATION := 55

# AXI4 writes of the map and the histogram
wdma_TOP := cnk_wdma
wdma_LISTS := rtl/common/common.f rtl/wdma/wdma.f
wdma_MACROS := fakeregfile_64x64
wdma_UTILIZATION := 55

