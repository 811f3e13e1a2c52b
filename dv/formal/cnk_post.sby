[tasks]
lr_wait

[options]
lr_wait: mode prove
lr_wait: depth 4

[engines]
smtbmc bitwuzla

[script]
lr_wait: read_slang -D SYNTHESIS -f rtl/cnk_top.f --top cnk_post_lr_formal cnk_post_lr_formal.sv
lr_wait: prep -top cnk_post_lr_formal

[files]
../../rtl
cnk_post_lr_formal.sv
