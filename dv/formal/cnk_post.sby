[tasks]
lr_wait
banks

[options]
lr_wait: mode prove
lr_wait: depth 4
banks: mode prove
banks: depth 3

[engines]
smtbmc bitwuzla

[script]
lr_wait: read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_post_lr_formal cnk_post_lr_formal.sv
lr_wait: prep -top cnk_post_lr_formal
banks: read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_post_banks_formal cnk_post_banks_formal.sv
banks: hierarchy -top cnk_post_banks_formal
banks: blackbox cnk_post_lr cnk_post_median cnk_post_guide cnk_ecc_ram cnk_ecc_ram_2p
banks: cutpoint -blackbox
banks: prep -top cnk_post_banks_formal

[files]
../../rtl
cnk_post_lr_formal.sv
cnk_post_banks_formal.sv
