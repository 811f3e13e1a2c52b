# Electrical repair of one unit netlist with the platform resizer before timing.
# ABC sees a net into the macros as one output with one light load, so a
# single small gate is left driving up to 54 macro pins. We buffer and resize
# such nets as the layout flow does before placement, and change no logic.
set top $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)
set platform $::env(SYNTH_PLATFORM)

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [glob $platform/lef/fakeram7_*.lef $platform/lef/fakeregfile_*.lef] {
  read_lef $lef
}
foreach lib [regexp -all -inline {\S+} "$::env(SYNTH_CELL_LIBS) $::env(SYNTH_MACRO_LIBS)"] {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc $::env(SYNTH_SDC)

# The platform's cells to avoid and slew limit
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_transition 320 [current_design]
repair_design
write_verilog $out_dir/${top}_repaired.v
