[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_sgm_banks_formal cnk_sgm_banks_formal.sv
prep -top cnk_sgm_banks_formal

[files]
../../rtl
cnk_sgm_banks_formal.sv
