rtl/rdma/cnk_rdma_pkg.sv
rtl/rdma/cnk_rdma_stream.sv
rtl/rdma/cnk_rdma_rec_stream.sv
rtl/rdma/cnk_rdma.sv
