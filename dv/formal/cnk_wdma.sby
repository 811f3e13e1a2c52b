[tasks]
drain

[options]
drain: mode prove
drain: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_wdma_formal cnk_wdma_formal.sv
hierarchy -top cnk_wdma_formal
blackbox cnk_wdma_row cnk_wdma_hist cnk_wdma_rec
cutpoint -blackbox
prep -top cnk_wdma_formal

[files]
../../rtl
cnk_wdma_formal.sv
