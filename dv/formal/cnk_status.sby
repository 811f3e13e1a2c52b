[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_status_formal cnk_status_formal.sv
hierarchy -top cnk_status_formal
blackbox cnk_csr_desc_check cnk_safe_ecc cnk_safe_sig cnk_safe_guide
cutpoint -blackbox
prep -top cnk_status_formal

[files]
../../rtl
cnk_status_formal.sv
