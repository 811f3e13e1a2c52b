# Layout constraints of every make pnr block, times in ps
# The flow hands ABC the period it finds on a "set clk_period" line, so the
# name must stay.
set clk_period 2353.0
set clock_uncertainty 50.0
# A hold check compares two edges of the same clock cycle, so cycle jitter
# does not enter it; its margin only covers the spread of the propagated
# tree that the timer does not see. The first cnk_rect layout used the setup
# figure for hold too and placed about 7,000 hold buffers, mostly between
# flops on the same clock leaf.
set hold_uncertainty 20.0

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty -setup $clock_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Port budgets
# A port between two parts of the engine splits what is left of the cycle
# after the uncertainty evenly, so the neighbour on the other side of the cut
# keeps exactly the share that this block is given. The AXI4 and APB4 ports
# face the SoC and leave it the same 700 ps as the whole-engine synthesis.
set unit_share [expr {($clk_period - $clock_uncertainty) / 2.0}]
set soc_share 700.0

# Every neighbour sits on the same balanced clock tree as this block, so port
# delays are counted from the clock pin of one of the block's own flops and
# the neighbour's launch and capture follow the block's tree at every corner.
# A fixed figure from the ideal edge cannot do that. The tree of sgm_pbuf
# reaches about 700 ps at the slow corner and about half of that at the fast
# one, so an input hold figure of 250 ps asked for thousands of hold buffers
# there, and the 200 ps output hold figure failed mesh, whose tree is 110 ps at
# the fast corner. Before clock tree synthesis the pin sits on the ideal clock.
set clock_to_output_min 50.0
set tree_reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set tree_reference $pin
    break
  }
}
if {$tree_reference eq {}} {
  error "block.sdc: no flop clock pin to count the port delays from"
}

proc input_delays {ports share} {
  if {[llength $ports] > 0} {
    set_input_delay -max $share -clock clk -reference_pin $::tree_reference $ports
    set_input_delay -min $::clock_to_output_min -clock clk -reference_pin $::tree_reference $ports
  }
}

proc output_delays {ports share} {
  if {[llength $ports] > 0} {
    set_output_delay -max $share -clock clk -reference_pin $::tree_reference $ports
    set_output_delay -min 0.0 -clock clk -reference_pin $::tree_reference $ports
  }
}

set soc_names {
  i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*
  o_prdata* o_pready o_pslverr o_irq
  o_arvalid i_arready o_arid* o_araddr* o_arlen* o_arsize* o_arburst*
  i_rvalid o_rready i_rid* i_rdata* i_rresp* i_rlast
  o_awvalid i_awready o_awid* o_awaddr* o_awlen* o_awsize* o_awburst*
  o_wvalid i_wready o_wdata* o_wstrb* o_wlast
  i_bvalid o_bready i_bid* i_bresp*
}

# Ports of a block cut out of a unit that face that unit's own flops. An input
# is driven by a register of the unit, at most a small mux or compare after
# it, and an output is captured by a register of the unit. The unit's side
# gets 400 ps, which covers the clock-to-output, those few gates and a wire
# across the unit. The same holds where that register sits in a neighbouring
# block or unit, directly or behind a few gates. The neighbour's own layout
# keeps the even split on its end of such a port, so its 400 ps is not
# checked there.
set local_share 400.0
set local_names [dict create \
  cnk_sgm_pbuf {
    i_wr_req i_wr_bank i_wr_addr i_wr_data
    i_min_wr_req i_min_wr_addr i_min_wr_data o_min_data
  } \
  cnk_sgm_path {
    i_valid i_has_prev i_has_next i_p1 i_first i_cost i_p2 i_min i_bound_check
  }]

# cnk_sel keeps the group delay line, the winner taps and the merge registers
# in its own body. The argmin result only passes the merge compare before it
# is captured, and the winner reaches the second pass through a three-way tap
# mux.
dict set local_names cnk_sel_argmin {o_best}
dict set local_names cnk_sel_second {i_group i_winner}
dict set local_names cnk_sel_rwin {i_valid i_group}

# A unit's descriptor input is the job register of cnk_safe, which cnk_top
# wires to every unit. cnk_sel hands the width, first level, group count and
# pass flag straight on to its right-view winners, and cnk_wdma takes its
# descriptor whole.
dict lappend local_names cnk_sel_rwin i_width i_dmin i_groups i_fine

# The line-buffer phase counter and the ECC event register of cnk_cost, with a
# six-bit add in front of the latter. The pixel ready pops the output FIFO of
# cnk_rect, whose pointer and count registers take it behind a few gates, and
# enables the input signature register of cnk_safe.
dict set local_names cnk_cost_linebuf {i_phase o_corr o_uncorr o_pix_ready}

# Each line buffer hands a lane its write progress straight from its
# written-row and word registers. Its read grant is the buffer's run flag and
# a compare of the phase counter in the body of cnk_cost.
dict set local_names cnk_cost_lane {
  i_left_written_row i_left_written_words i_right_written_row i_right_written_words
  i_left_grant i_right_grant
}

# The four row-bank trackers, the output skid and the ECC register stay in
# the body of cnk_post. A lane's claim and row go to the bank registers, and
# its claim check is the busy flag of one bank picked by that row. The lane's
# RAM events go into the ECC register behind an eight-input add. The emitter
# handshake also reaches the other emitter through the lane arbiter, so it
# keeps the even split. The word write grant of cnk_post_rows is the write
# register of lane A, or that of lane B one gate after both.
dict set local_names cnk_post_fill {o_claim o_row i_claim_ok o_corr o_uncorr i_write_grant}
dict set local_names cnk_post_emit {i_bank_busy i_bank_row i_bank_written o_fetch_row o_opix}
dict set local_names cnk_post_rows {o_corr o_uncorr}

# The pass flags and the job limits that the parts of cnk_rev read are
# registers in the body of cnk_rev, and the record RAM events go into its ECC
# register behind a population count
dict set local_names cnk_rev_buf {i_forward i_reverse o_corr o_uncorr}
dict set local_names cnk_rev_encode {i_enable i_col_last i_row_last i_last_group}
dict set local_names cnk_rev_decode {i_forward i_reverse i_last_group}

# The sequencer faces registers of cnk_csr and of both DMA units. The stop
# flag is a register, the queue head valid, head check and status room are a
# count compare or a slot mux of the queue registers, and each idle flag is a
# compare of the unit's outstanding count and channel registers. A status
# entry goes into the flop queue, the interrupt status and the error log of
# cnk_csr, behind at most a compare of its cause.
dict set local_names cnk_safe {
  i_stop i_head_valid i_head_ok i_stat_room i_rd_idle i_wr_idle o_stat_entry
}

# The ECC clear selects this cycle's events into the counters of cnk_safe
dict set local_names cnk_csr {o_ecc_clear}

# A record burst take moves the offer pointer and the active flag of the
# cnk_rev record buffer behind one gate, and a beat pop moves its head FIFO
# pointers and read reserve behind a few. The pixel ready goes into the output
# skid of cnk_post and enables the output signature registers of cnk_safe.
dict set local_names cnk_wdma {o_burst_take o_beat_pop o_opix_ready i_desc}

# cnk_csr sits at the APB edge of the engine, and the reset reaches it from
# the engine port as directly as the APB inputs that it gates into the write
# strobe and the abort request, so it gets their share. Every other unit keeps
# the even split on its reset, which crosses the engine to reach it.
if {$::env(DESIGN_NAME) eq "cnk_csr"} {
  lappend soc_names i_rst_n
}

proc port_classes {names} {
  set inputs {}
  set outputs {}
  foreach name $names {
    foreach port [get_ports -quiet $name] {
      if {[get_property $port direction] eq "input"} {
        lappend inputs $port
      } else {
        lappend outputs $port
      }
    }
  }
  return [list $inputs $outputs]
}

lassign [port_classes $soc_names] soc_inputs soc_outputs
set local_inputs {}
set local_outputs {}
if {[dict exists $local_names $::env(DESIGN_NAME)]} {
  lassign [port_classes [dict get $local_names $::env(DESIGN_NAME)]] local_inputs local_outputs
}
set classed_port_names [dict create]
foreach port [concat $soc_inputs $soc_outputs $local_inputs $local_outputs] {
  dict set classed_port_names [get_property $port full_name] 1
}

# The reset is synchronous. It enters at the engine port, which cnk_top wires
# to every unit without a flop of its own, and it is timed like any other
# input between units. The first timing repair that can touch it runs after
# placement has buffered its tree, and the floorplan repair only sizes cells.
# In cnk_wdma the reset also gates o_opix_ready, so that no pixel is taken
# while the unit is in reset. That path keeps a single cycle, because the
# ready counts in the first cycle of a reset and in the first cycle after it.
set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  if {![dict exists $classed_port_names [get_property $port full_name]]} {
    lappend unit_inputs $port
  }
}
set unit_outputs {}
foreach port [all_outputs] {
  if {![dict exists $classed_port_names [get_property $port full_name]]} {
    lappend unit_outputs $port
  }
}

input_delays $unit_inputs $unit_share
output_delays $unit_outputs $unit_share
input_delays $local_inputs $local_share
output_delays $local_outputs $local_share
input_delays $soc_inputs $soc_share
output_delays $soc_outputs $soc_share

# Descriptor fields that hold still for a job
# cnk_safe loads the descriptor in the same edge that raises i_start and keeps
# it until the next start, which only comes after the clear that ends the job.
# A field below therefore changes only into a start cycle or an idle one, and
# in those cycles the outputs it reaches are held idle by a run flag that the
# clear or the reset left low. Its paths into those outputs get two cycles,
# which keeps them timed in the floorplan without the doubled port budget. The
# checker cnk_held_job_check, instantiated in each module, asserts both rules
# in simulation.
set held_paths [dict create]

# The height clamps the census rows of a read and ends the lane's walk. A read
# only leaves while the lane is active.
dict set held_paths cnk_cost_lane {{i_height} {o_left_read o_right_read}}

# The height stops the pixel ready below the last row. The ready is only
# raised while the buffer runs. The row limit into the same ready is no
# descriptor field. It grows during the job and its path stays single-cycle.
dict set held_paths cnk_cost_linebuf {{i_height} {o_pix_ready}}

# The height, the median switch and the coarse pass flag pick the window row
# and bank of a read, and a read only leaves while the emitter runs. The bank
# is only used with a read.
dict set held_paths cnk_post_emit {{i_height i_median_en i_coarse} {o_read o_read_bank}}

# The height ends the lane's rows. A pixel leaves the buffer with its credit,
# and a bank is claimed, only while the lane runs.
dict set held_paths cnk_post_fill {{i_height} {o_credit o_claim}}

proc named_ports {names} {
  set ports {}
  foreach name $names {
    set matched [get_ports -quiet $name]
    if {[llength $matched] == 0} {
      error "block.sdc: no port $name in $::env(DESIGN_NAME)"
    }
    lappend ports {*}$matched
  }
  return $ports
}

if {[dict exists $held_paths $::env(DESIGN_NAME)]} {
  lassign [dict get $held_paths $::env(DESIGN_NAME)] held_inputs held_outputs
  set held_from [named_ports $held_inputs]
  set held_to [named_ports $held_outputs]
  set_multicycle_path -setup 2 -from $held_from -to $held_to
  set_multicycle_path -hold 1 -from $held_from -to $held_to
}

set_input_transition 40.0 [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
