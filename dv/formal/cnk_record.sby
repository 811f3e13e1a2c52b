[tasks]
order
guide
reach

[options]
order: mode prove
order: depth 8
guide: mode prove
guide: depth 8
reach: mode cover
reach: depth 60
reach: skip 20
reach: vcd off

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_record_formal cnk_record_formal.sv
guide: read_slang -D SYNTHESIS -G GUIDE=1 -f rtl/cnk_top.f --top cnk_record_formal cnk_record_formal.sv
reach: read_slang -D SYNTHESIS -D RECORD_REACH -f rtl/cnk_top.f --top cnk_record_formal cnk_record_formal.sv
hierarchy -top cnk_record_formal
blackbox cnk_safe_ecc cnk_safe_sig cnk_safe_guide cnk_wdma_row cnk_wdma_hist
cutpoint -blackbox
prep -top cnk_record_formal

[files]
../../rtl
cnk_record_formal.sv
