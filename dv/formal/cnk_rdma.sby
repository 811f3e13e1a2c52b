[tasks]
drain

[options]
drain: mode prove
drain: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_rdma_formal cnk_rdma_formal.sv
prep -top cnk_rdma_formal

[files]
../../rtl
cnk_rdma_formal.sv
