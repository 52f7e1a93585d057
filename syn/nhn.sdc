# Naturalist-HN timing constraints
#
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries.

# Tell whether the cells are placed, which the layout's clock tree needs
proc nhn_cells_placed {} {
  if {[info commands ord::get_db_block] eq ""} {
    return 0
  }
  set block [ord::get_db_block]
  if {$block eq "NULL"} {
    return 0
  }
  foreach inst [$block getInsts] {
    if {![$inst isPlaced]} {
      return 0
    }
  }
  return 1
}

# One clock at 450 MHz
set period 2220
create_clock -name clk_i -period $period [get_ports clk_i]

# Leave 60 ps of setup for jitter and for the skew the clock tree will add.
# Hold takes 20 ps, because launch and capture share one edge, so jitter does
# not count there, and layout times the real skew of the tree.
set_clock_uncertainty -setup 60 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]

# Agents, memory, registers and the crypto engine launch from flops just
# outside the block and capture in flops just outside it. Each side of a port
# gets 30% of the cycle (666 ps) for its logic and wire.
set io_max [expr {0.3 * $period}]

# The fastest input is a flop's clock-to-output (about 40 ps at the slow
# corner) with no logic in front. The receiving flops outside need no hold
# margin beyond their own, so outputs may change right after the edge.
set input_min 40
set output_min 0

# Once the cells are placed and the clock tree is built, the block's own
# flops see the clock after the tree's insertion delay, and so do the flops
# outside, which sit on the same tree. The ports are then timed against a
# virtual clock with a source latency of 100 ps, below the insertion delay of
# every unit laid out, so that a port is not taken to launch a whole tree
# ahead of the flops it feeds. Before placement every clock is ideal.
set io_clock clk_i
if {[nhn_cells_placed]} {
  set io_clock clk_io
  create_clock -name clk_io -period $period
  set_clock_latency -source 100 [get_clocks clk_io]
  set_clock_uncertainty -setup 60 [get_clocks clk_io]
  set_clock_uncertainty -hold 20 [get_clocks clk_io]
  unset_input_delay -clock clk_i [all_inputs -no_clocks]
  unset_output_delay -clock clk_i [all_outputs]
}

set_input_delay -max $io_max -clock $io_clock [all_inputs -no_clocks]
set_input_delay -min $input_min -clock $io_clock [all_inputs -no_clocks]
set_output_delay -max $io_max -clock $io_clock [all_outputs]
set_output_delay -min $output_min -clock $io_clock [all_outputs]

# Inputs are driven by a two-finger buffer and outputs see about four gate
# inputs and a short wire
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# The block's reset input is asynchronous and reaches only the reset pins of
# the two synchronizer flops, so no path from it is timed. The synchronizer's
# output is a flop on clk_i, and its paths to the reset pins of every other
# register are timed as recovery and removal checks once the cells are placed.
# A unit laid out alone takes that output on its own reset input, which is
# then timed like every other input, and its registers' reset pins get the
# same recovery and removal checks.
proc nhn_design_name {} {
  if {[info commands ord::get_db_block] eq "" || [ord::get_db_block] eq "NULL"} {
    return ""
  }
  return [[ord::get_db_block] getName]
}

# Leave the recovery and removal checks out until the cells are placed,
# because before that the reset is one unbuffered net. Layout reads this file
# again at clock tree synthesis, which times them from there on.
if {[nhn_cells_placed]} {
  unset_path_exceptions -to [all_registers -async_pins]
  if {[nhn_design_name] eq "nhn_top"} {
    set_false_path -from [get_ports rst_ni]
  }
} else {
  set_false_path -to [all_registers -async_pins]
}
