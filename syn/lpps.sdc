# Lifford-PPS core clock, 600 MHz (times in ps)

set clock_period 1667

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are given against a virtual copy of the clock. Layout gives it
# the arrival of the clock tree at the registers, so that the ports of a unit
# are timed against a neighbour on the same tree.
create_clock -name clk_ports -period $clock_period

# Uncertainty
# Hold compares two edges of the same clock cycle at one register, so jitter
# drops out and only the skew estimate of placement is covered.
set setup_uncertainty 50
set hold_uncertainty 10
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_ports}]

# Core ports
# Every core port is registered on the far side, so a third of the cycle is
# left outside the core. Reset is synchronous and timed from a register
# outside the core with the same budget as the data inputs. The same names
# mark the core ports of a unit built alone, so a unit keeps that budget on
# its rst_n although its reset register inside the core leaves it more. The
# lanes of a die top go to the PHY, which registers them, so they are core
# ports of the die.
#
# Inside the core rst_n reaches only the reset register of each unit, the
# APB handshake registers (as s_apb_presetn) and the gates that hold
# s_axis_tready, s_pause, m_axis_tvalid, irq and m_tx_valid low while it is
# low. Those gates make a path from rst_n to an output, which is timed with
# both port budgets and has 1667 - 50 - 500 - 500 = 617 ps for the buffer
# tree of rst_n and one gate. It takes no exception, because the outputs
# must fall in the same cycle as rst_n.
set io_max 500
set io_min 50
set core_inputs {
  rst_n s_axis_tvalid s_axis_tdata s_axis_tkeep s_axis_tlast s_axis_tuser
  m_axis_tready m_xoff s_xoff
  s_apb_presetn s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr s_apb_pwdata s_apb_pstrb s_apb_pprot
  s_rx_phy_up s_rx_valid s_rx_data s_rx_side s_tx_phy_up
}
set core_outputs {
  s_axis_tready s_pause
  m_axis_tvalid m_axis_tdata m_axis_tkeep m_axis_tlast m_axis_tuser
  s_apb_prdata s_apb_pready s_apb_pslverr irq
  m_tx_valid m_tx_data m_tx_side
}

# Unit boundaries
# A unit output that feeds another unit leaves a register through at most a
# few gates and its port buffer, within unit_out_logic. The route to the
# neighbour takes unit_wire, and the receiving unit gets the rest of the
# cycle. The three add up to one period less the setup uncertainty, so a unit
# that meets alone also meets inside the core as long as the route between
# two units fits its share. Layout times a port against the earliest clock
# arrival of the unit's registers, and the larger units spread their arrivals
# over about 130 ps, so the output side is given 400 ps rather than a bare
# clock-to-output.
set unit_out_logic 400
set unit_wire 50
set unit_in_max [expr {$unit_out_logic + $unit_wire}]
set unit_out_max [expr {$clock_period - $setup_uncertainty - $unit_out_logic}]

# Hold across a boundary
# Hold is made up at the receiving end. A driving unit holds its outputs
# until io_min of output delay less the hold uncertainty, 40 ps before its
# port clock, and a receiving unit takes inputs that change from that time
# on, with its own hold uncertainty for the skew between the two trees.
set unit_in_min [expr {$hold_uncertainty - $io_min}]

# Route to the neighbour
# Every output drives port_load, about 50 um of route and a few input pins,
# and every input is driven by a small buffer at the far end of such a route.
set port_load 10
set port_driver BUFx2_ASAP7_75t_R
set port_driver_pin Y

# Late boundaries
# Ports where the receiving unit takes the signal into a register through at
# most unit_out_logic of logic, so the driving unit may spend the rest. Each
# name is given at both of its ends.
# The empty flag of a plane is an OR over all its crosspoints and columns,
# and the register block takes it into its drain status register beside the
# busy flags of the same cycle.
set late_inputs {s_plane_empty}
set late_outputs {m_empty}

# Early boundaries
# Ports where the driving unit sends a register straight out, so that the
# receiving unit may spend the rest of unit_out_logic, less a second route,
# before its own outputs. Each name is given at both of its ends.
# A link receiver's lane state and down strobe leave their registers with no
# logic. The lane group decodes them without a register into the lane up
# flags and the forced down of the plane's lanes, which leave the group as
# unit outputs, so the receiver must have them out by unit_early_out and the
# group gets what is left of unit_out_logic after the route in.
set unit_early_out 200
set early_inputs {s_lane_state s_down}
set early_outputs {m_lane_state m_down}

# Defaults for unit ports
set inputs [all_inputs -no_clocks]
set_input_delay -max $unit_in_max -clock clk_ports $inputs
set_input_delay -min $unit_in_min -clock clk_ports $inputs
set_output_delay -max $unit_out_max -clock clk_ports [all_outputs]
set_output_delay -min $io_min -clock clk_ports [all_outputs]
set_driving_cell -lib_cell $port_driver -pin $port_driver_pin $inputs
set_load $port_load [all_outputs]

# Late boundary ports
foreach name $late_inputs {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    set_input_delay -max $unit_out_max -clock clk_ports $ports
  }
}
foreach name $late_outputs {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    set_output_delay -max $unit_in_max -clock clk_ports $ports
  }
}

# Early boundary ports
foreach name $early_inputs {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    set_input_delay -max [expr {$unit_early_out + $unit_wire}] -clock clk_ports $ports
  }
}
foreach name $early_outputs {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    set_output_delay -max [expr {$clock_period - $setup_uncertainty - $unit_early_out}] -clock clk_ports $ports
  }
}

# Core ports, last so that they take precedence
# The far side of a core port is outside the core, so its inputs change no
# earlier than io_min after the clock.
foreach name $core_inputs {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    set_input_delay -max $io_max -clock clk_ports $ports
    set_input_delay -min $io_min -clock clk_ports $ports
  }
}
foreach name $core_outputs {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    set_output_delay -max $io_max -clock clk_ports $ports
  }
}
