[tasks]
upper
absent

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
upper: read_slang -D SYNTHESIS -G FREE_PRESENT=0 --top cnk_sgm_bound_formal rtl/common/cnk_pkg.sv rtl/sgm/cnk_sgm_pkg.sv rtl/sgm/cnk_sgm_path.sv cnk_sgm_formal_pkg.sv cnk_sgm_slots_formal.sv cnk_sgm_bound_formal.sv
absent: read_slang -D SYNTHESIS -G FREE_PRESENT=1 --top cnk_sgm_bound_formal rtl/common/cnk_pkg.sv rtl/sgm/cnk_sgm_pkg.sv rtl/sgm/cnk_sgm_path.sv cnk_sgm_formal_pkg.sv cnk_sgm_slots_formal.sv cnk_sgm_bound_formal.sv
prep -top cnk_sgm_bound_formal

[files]
../../rtl
cnk_sgm_formal_pkg.sv
cnk_sgm_slots_formal.sv
cnk_sgm_bound_formal.sv
