[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top cnk_skid_formal cnk_skid.sv cnk_skid_formal.sv
prep -top cnk_skid_formal

[files]
../../rtl/common/cnk_skid.sv
cnk_skid_formal.sv
