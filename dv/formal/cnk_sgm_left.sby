[tasks]
min
loop
min_fine
loop_fine

[options]
mode prove
min: depth 2
loop: depth 3
min_fine: depth 2
loop_fine: depth 3

[engines]
smtbmc bitwuzla

[script]
min: read_slang -D SYNTHESIS -G MIN_PART=1 --top cnk_sgm_left_formal rtl/common/cnk_pkg.sv rtl/sgm/cnk_sgm_pkg.sv rtl/sgm/cnk_sgm_path.sv rtl/sgm/cnk_sgm_min.sv cnk_sgm_formal_pkg.sv cnk_sgm_slots_formal.sv cnk_sgm_left_formal.sv
loop: read_slang -D SYNTHESIS -G MIN_PART=0 --top cnk_sgm_left_formal rtl/common/cnk_pkg.sv rtl/sgm/cnk_sgm_pkg.sv rtl/sgm/cnk_sgm_path.sv rtl/sgm/cnk_sgm_min.sv cnk_sgm_formal_pkg.sv cnk_sgm_slots_formal.sv cnk_sgm_left_formal.sv
min_fine: read_slang -D SYNTHESIS -G MIN_PART=1 -G FREE_PRESENT=1 --top cnk_sgm_left_formal rtl/common/cnk_pkg.sv rtl/sgm/cnk_sgm_pkg.sv rtl/sgm/cnk_sgm_path.sv rtl/sgm/cnk_sgm_min.sv cnk_sgm_formal_pkg.sv cnk_sgm_slots_formal.sv cnk_sgm_left_formal.sv
loop_fine: read_slang -D SYNTHESIS -G MIN_PART=0 -G FREE_PRESENT=1 --top cnk_sgm_left_formal rtl/common/cnk_pkg.sv rtl/sgm/cnk_sgm_pkg.sv rtl/sgm/cnk_sgm_path.sv rtl/sgm/cnk_sgm_min.sv cnk_sgm_formal_pkg.sv cnk_sgm_slots_formal.sv cnk_sgm_left_formal.sv
prep -top cnk_sgm_left_formal

[files]
../../rtl
cnk_sgm_formal_pkg.sv
cnk_sgm_slots_formal.sv
cnk_sgm_left_formal.sv
