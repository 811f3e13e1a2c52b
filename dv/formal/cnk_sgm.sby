[tasks]
left
upper

[options]
mode prove
left: depth 4
upper: depth 3

[engines]
smtbmc bitwuzla

[script]
left: read_slang -D SYNTHESIS -G UPPER=0 --top cnk_sgm_bound_formal rtl/common/cnk_pkg.sv rtl/sgm/cnk_sgm_pkg.sv rtl/sgm/cnk_sgm_path.sv rtl/sgm/cnk_sgm_min.sv cnk_sgm_bound_formal.sv
upper: read_slang -D SYNTHESIS -G UPPER=1 --top cnk_sgm_bound_formal rtl/common/cnk_pkg.sv rtl/sgm/cnk_sgm_pkg.sv rtl/sgm/cnk_sgm_path.sv rtl/sgm/cnk_sgm_min.sv cnk_sgm_bound_formal.sv
prep -top cnk_sgm_bound_formal

[files]
../../rtl
cnk_sgm_bound_formal.sv
