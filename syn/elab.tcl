# Whole-design elaboration check: no latch, loop, undriven or multiply driven net
# ELAB_DEFINE, if set, is one macro definition such as the layout width
set defines {}
if {[info exists ::env(ELAB_DEFINE)]} {
  lappend defines -D $::env(ELAB_DEFINE)
}

yosys read_slang --top cnk_top -f rtl/cnk_top.f --ignore-assertions {*}$defines
yosys hierarchy -check -top cnk_top
yosys proc
yosys opt_clean
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
yosys check -assert
yosys tee -o $::env(ELAB_OUT)/stat.txt stat
