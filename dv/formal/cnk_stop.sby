[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_stop_formal cnk_stop_formal.sv
hierarchy -top cnk_stop_formal
blackbox cnk_safe_ecc cnk_safe_sig cnk_safe_guide cnk_wdma_row cnk_wdma_hist
cutpoint -blackbox
prep -top cnk_stop_formal

[files]
../../rtl
cnk_stop_formal.sv
