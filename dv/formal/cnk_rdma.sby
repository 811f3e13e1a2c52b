[tasks]
drain
order

[options]
drain: mode prove
drain: depth 4
order: mode prove
order: depth 4

[engines]
smtbmc bitwuzla

[script]
drain: read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_rdma_formal cnk_rdma_formal.sv
drain: prep -top cnk_rdma_formal
order: read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_rdma_order_formal cnk_rdma_order_formal.sv
order: prep -top cnk_rdma_order_formal

[files]
../../rtl
cnk_rdma_formal.sv
cnk_rdma_order_formal.sv
