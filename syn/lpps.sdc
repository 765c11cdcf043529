# Lifford-PPS core clock, 600 MHz (times in ps)

set clock_period 1667
set io_max 500
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are given against a virtual copy of the clock. Layout gives it
# the arrival of the clock tree at the registers, so that the ports of a unit
# are timed against a neighbour on the same tree.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

# Port budgets
# Every port is registered on the far side, so a third of the cycle is left
# outside the core. Reset is synchronous but not yet buffered, so it is timed
# from a register outside the core with the same budget as the data inputs.
set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk_ports $inputs
set_input_delay -min $io_min -clock clk_ports $inputs
set_output_delay -max $io_max -clock clk_ports [all_outputs]
set_output_delay -min $io_min -clock clk_ports [all_outputs]
