-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/safe/safe.f
-f rtl/rdma/rdma.f
-f rtl/wdma/wdma.f
-f rtl/mesh/mesh.f
-f rtl/rect/rect.f
-f rtl/cost/cost.f
-f rtl/dsi/dsi.f
-f rtl/sgm/sgm.f
-f rtl/rev/rev.f
-f rtl/sel/sel.f
-f rtl/post/post.f
rtl/top/cnk_top.sv
