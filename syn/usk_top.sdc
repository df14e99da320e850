# =============================================================================
# usk_top.sdc : core clock and port constraints
# =============================================================================
# Times are in picoseconds and loads in fF, the units of the ASAP7 libraries.
# The same file constrains the top and each unit synthesized alone, so ports
# are found by direction and not by name.

# =============================================================================
# Core clock
# =============================================================================
set clk_period 1739.0

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays refer to a virtual twin of clk. The router gives it, at each
# corner, the latency of this block's own tree at that corner, because the
# neighbors are clocked from the same balanced tree. A port path is therefore
# not charged the insertion delay twice, and the fast corner's hold checks at
# the ports are not measured against the slow corner's tree.
create_clock -name clk_io -period $clk_period

# Setup keeps 5% of the period for PLL jitter and for the skew that clock tree
# synthesis leaves. Hold keeps room for that skew alone.
set_clock_uncertainty -setup 87.0 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold  20.0 [get_clocks {clk clk_io}]

# =============================================================================
# Port budgets
# =============================================================================
# Every neighbor (camera receivers, APB host, AXI interconnect, or another
# unit when one is laid out alone) launches and captures on clk. The period
# is split evenly at each port, so two units that meet at their ports are
# signed off against one period between them. The neighbor's half holds its
# register and its own logic and wire. At the slow corner a DFFHQNx1 switches
# 68.9 ps after the clock and needs 20.6 ps of setup (smallest slew and load).
set port_max  [expr {0.50 * $clk_period}]
set reset_max [expr {0.20 * $clk_period}]

# The earliest input change is a fast-corner DFFHQNx1 with no logic behind
# it. Its QN falls 32.2 ps after the clock at the smallest slew and load.
set input_min  32.2

# An output may reach a neighbor register with no logic in front of it, so
# it gets no credit for external delay. The minimum is set below zero by the
# hold of that register, which at the fast corner is up to 15.3 ps for a
# falling D with data and clock transitions of 40 ps or less.
set output_min -15.3

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -clock clk_io -max $port_max   $data_inputs
set_input_delay  -clock clk_io -min $input_min  $data_inputs
set_output_delay -clock clk_io -max $port_max   [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]

# The reset comes straight from the SoC's reset synchronizer register, with
# no logic behind it, so it gets 20%. The block needs the rest for the reset's
# own fan-out tree and for the ready and valid outputs that it holds low.
set_input_delay  -clock clk_io -max $reset_max [get_ports rst_n]

# =============================================================================
# Port drive and load
# =============================================================================
# Inputs are driven by a small buffer, and each output sees a few gate pins
# and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
