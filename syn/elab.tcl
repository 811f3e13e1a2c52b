# Whole-design elaboration check: no latch, loop, undriven or multiply driven net
yosys read_slang --top cnk_top -f rtl/cnk_top.f --ignore-assertions
yosys hierarchy -check -top cnk_top
yosys proc
yosys opt_clean
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
yosys check -assert
yosys tee -o $::env(ELAB_OUT)/stat.txt stat
