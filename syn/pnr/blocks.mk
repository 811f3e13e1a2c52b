# Blocks of make pnr: top module, file lists, macros and floorplan density

# Line cache and sampler of one camera
rect_TOP := cnk_rect
rect_LISTS := rtl/common/common.f rtl/rect/rect.f
rect_MACROS := fakeram7_256x32
# With the decimator the core at 40% came to 55,343 um2, and its detailed
# router grew past the 24 GB of the build machine. At 50% the core is 44,273
# um2, below the 47,771 um2 that routed in 20 GB before the decimator.
rect_UTILIZATION := 50
# Its first routed run kept +7.7 ps of hold at the fast corner
rect_HOLD_MARGIN := 20
# At 50% the detailed placement after clock tree synthesis found no site for
# a dummy load inverter (CKINVDCx20) that the tree of the macro clock pins had
# put among the top macro row, so the tree is built without dummy loads
rect_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load

# Decimator of cnk_rect, which averages 2x2 blocks for the coarse pass. At the
# layout width its row RAM (256 words) stays below the macro threshold and is
# built from flops, so it is also laid out on its own.
rect_decim_TOP := cnk_rect_decim
rect_decim_LISTS := rtl/common/common.f rtl/rect/rect.f
rect_decim_UTILIZATION := 55

# Path buffer of one upper aggregation path
sgm_pbuf_TOP := cnk_sgm_pbuf
sgm_pbuf_LISTS := rtl/common/common.f rtl/sgm/sgm.f
sgm_pbuf_MACROS := fakeram7_256x256 fakeram7_256x32
sgm_pbuf_UTILIZATION := 40
# A fakeram7_256x256 has 525 signal pins on its left edge. In rows they did not
# escape through the gap between two macros (global route overflow with gaps
# of 6 and 12 um), so the macros stand in two facing column pairs, pins towards
# the cells, in a core 1.6 times as high as wide
sgm_pbuf_MACRO_STYLE := columns
sgm_pbuf_MACRO_COLUMNS := 4
sgm_pbuf_MACRO_GAP := 4.0
sgm_pbuf_ASPECT_RATIO := 1.6
# With the flow's sink clustering the H-tree of the 20 macro clock pins did not
# leave its k-means step in 22 minutes on this floorplan, and with wider macro
# clusters a register tree buffer landed on the seam of two macro columns and
# could not be legalized. Without sink clustering and around the macros the
# tree takes 25 s
sgm_pbuf_CTS_ARGS := -repair_clock_nets -obstruction_aware

# One group bank of the path buffer, with the parameters of cnk_sgm_pbuf. The
# depth is the layout width, which config.mk sets after this file is read, so
# the entry is expanded late
sgm_bank_TOP := cnk_ecc_ram
sgm_bank_LISTS := rtl/common/common.f
sgm_bank_PARAMS = DEPTH $(PNR_MAX_WIDTH) DATA_W 576 GRANULE_W 32
sgm_bank_MACROS := fakeram7_256x256
sgm_bank_UTILIZATION := 50
sgm_bank_MACRO_STYLE := columns
sgm_bank_MACRO_COLUMNS := 2
sgm_bank_MACRO_GAP := 4.0
sgm_bank_ASPECT_RATIO := 1.9
sgm_bank_CTS_ARGS := -repair_clock_nets -obstruction_aware
# Its first run routed cleanly and lost 4.2 ps of fast-corner hold on an input
# into a macro data pin, as mesh did
sgm_bank_HOLD_MARGIN := 20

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

# Mesh expansion of one camera
mesh_TOP := cnk_mesh
mesh_LISTS := rtl/common/common.f rtl/mesh/mesh.f
mesh_MACROS := fakeram7_64x28
mesh_UTILIZATION := 55
# Its second run lost 5.4 ps of fast-corner hold between global and detailed
# route, on an input into a node RAM data pin
mesh_HOLD_MARGIN := 20

# AXI4 writes of the map and the histogram
wdma_TOP := cnk_wdma
wdma_LISTS := rtl/common/common.f rtl/wdma/wdma.f
wdma_MACROS := fakeregfile_64x64
wdma_UTILIZATION := 55
# Its first routed run failed fast-corner hold by 27.9 ps from a histogram
# write register into a macro data pin, as mesh and sgm_bank had
wdma_HOLD_MARGIN := 20

# Feature generator of one cnk_cost lane
cost_lane_TOP := cnk_cost_lane
cost_lane_LISTS := rtl/common/common.f rtl/cost/cost.f
cost_lane_UTILIZATION := 55

# Line buffer of one cnk_cost image
cost_linebuf_TOP := cnk_cost_linebuf
cost_linebuf_LISTS := rtl/common/common.f rtl/cost/cost.f
cost_linebuf_MACROS := fakeram7_64x28
cost_linebuf_UTILIZATION := 40

# Right-view winners of one cnk_sel lane
sel_rwin_TOP := cnk_sel_rwin
sel_rwin_LISTS := rtl/common/common.f rtl/sel/sel.f
sel_rwin_UTILIZATION := 55

# Group argmin tree of cnk_sel
sel_argmin_TOP := cnk_sel_argmin
sel_argmin_LISTS := rtl/common/common.f rtl/sel/sel.f
sel_argmin_UTILIZATION := 55

# Second pass of cnk_sel, second cost and the winner's neighbours
sel_second_TOP := cnk_sel_second
sel_second_LISTS := rtl/common/common.f rtl/sel/sel.f
sel_second_UTILIZATION := 55

# Codes and sub-pixel divider of cnk_sel
sel_refine_TOP := cnk_sel_refine
sel_refine_LISTS := rtl/common/common.f rtl/sel/sel.f
sel_refine_UTILIZATION := 55

# Input buffer, left-right check and word assembly of one cnk_post lane, with
# its input queue, pending queue and winner ring on fakeregfile macros (four
# each, 512 words deep), whose data pins take inputs as in rev_buf
post_fill_TOP := cnk_post_fill
post_fill_LISTS := rtl/common/common.f rtl/post/post.f
post_fill_MACROS := fakeregfile_128x64
post_fill_UTILIZATION := 40
post_fill_HOLD_MARGIN := 20

# Row emitter and median of one cnk_post lane
post_emit_TOP := cnk_post_emit
post_emit_LISTS := rtl/common/common.f rtl/post/post.f
post_emit_UTILIZATION := 55

# Shared row array of cnk_post
post_rows_TOP := cnk_post_rows
post_rows_LISTS := rtl/common/common.f rtl/post/post.f
post_rows_MACROS := fakeram7_128x64
post_rows_UTILIZATION := 40

# Windows of one cnk_dsi lane at a reduced size of 64 levels (one group). At
# all 384 levels the windows are several times the size of one layout run, and
# every column has the same logic, so the reduced window keeps the paths of the
# full one but for a shorter edge shift.
dsi_window_TOP := cnk_dsi_window
dsi_window_LISTS := rtl/common/common.f rtl/dsi/dsi.f
dsi_window_DEFINES := -D CNK_LAYOUT_WINDOW_LEVELS=64
# Its 8,329 port bits did not fit the 4,260 pin positions, two tracks apart, of
# the core at 55%. At 40% and one track apart there are about 9,800.
dsi_window_UTILIZATION := 40
dsi_window_PLACE_PINS_ARGS := -min_distance 1 -min_distance_in_tracks

# One of the 64 cost leaves of cnk_dsi
dsi_pe_TOP := cnk_cost_pe
dsi_pe_LISTS := rtl/common/common.f rtl/dsi/dsi.f
dsi_pe_UTILIZATION := 55

# Whole units above one layout run, for their synthesis size at the layout
# width with make pnr-floorplan. They are cut into the blocks above.
sel_TOP := cnk_sel
sel_LISTS := rtl/common/common.f rtl/sel/sel.f
sel_UTILIZATION := 55

post_TOP := cnk_post
post_LISTS := rtl/common/common.f rtl/post/post.f
post_MACROS := fakeram7_128x64 fakeregfile_128x64
post_UTILIZATION := 55

cost_TOP := cnk_cost
cost_LISTS := rtl/common/common.f rtl/cost/cost.f
cost_MACROS := fakeram7_64x28
cost_UTILIZATION := 55

dsi_TOP := cnk_dsi
dsi_LISTS := rtl/common/common.f rtl/dsi/dsi.f
dsi_UTILIZATION := 55

# Record encoder of cnk_rev
rev_encode_TOP := cnk_rev_encode
rev_encode_LISTS := rtl/common/common.f rtl/rev/rev.f
rev_encode_UTILIZATION := 55
rev_encode_HOLD_MARGIN := 20

# Record buffer of one cnk_rev lane, the two-port record RAM on fakeregfile
# macros with its head queue and burst ring
rev_buf_TOP := cnk_rev_buf
rev_buf_LISTS := rtl/common/common.f rtl/rev/rev.f
rev_buf_MACROS := fakeregfile_128x64
rev_buf_UTILIZATION := 40
rev_buf_HOLD_MARGIN := 20

# Record decoder of cnk_rev
rev_decode_TOP := cnk_rev_decode
rev_decode_LISTS := rtl/common/common.f rtl/rev/rev.f
rev_decode_UTILIZATION := 55
rev_decode_HOLD_MARGIN := 20

# Signature of coordinate-tagged beats, one of the two record signatures of cnk_rev
beat_sig_TOP := cnk_beat_sig
beat_sig_LISTS := rtl/common/common.f
beat_sig_UTILIZATION := 55
beat_sig_HOLD_MARGIN := 20
