# Mangaia-ISL timing constraints

# Times in ps, loads in fF
set clock_period 2083.0
set clock_port clk_i
set reset_port rst_ni

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Port budgets
#
# Each budget is the share of the period taken outside the block, counted from
# the clock edge at clk_i. The maximum input delay is the latest arrival from
# the driving register and the minimum the earliest change after the edge. The
# maximum output delay covers the wire and setup of the capturing register, and
# the negative minimum is its hold time.
#
# The AXI interconnect meets the modem with a register slice on its own side,
# so 30 % of the period (625 ps) is left for its clock-to-output or setup and
# the wire. irq_o is sampled on clk_i by the interrupt controller and gets the
# same budget.
#
# The converter sample registers sit in the pad ring on clk_i. The wire from
# the die edge is the longest, so these ports get 40 % (833 ps).
#
# A unit synthesized or laid out alone faces a neighbouring unit on its other
# ports, which drives and samples them from its own registers, and 20 %
# (417 ps) is kept for that unit and the wire between.
set axi_share       0.30
set converter_share 0.40
set unit_share      0.20
set input_min       20.0
set output_min      -10.0

set axi_ports       {s_axil_* m_axi_* irq_o}
set converter_ports {adc_* dac_* tx_on_o}

# Bound every port by the unit budget first, rst_ni included
set inputs [all_inputs -no_clocks]
set_input_delay  -clock clk -max [expr {$unit_share * $clock_period}] $inputs
set_input_delay  -clock clk -min $input_min $inputs
set_output_delay -clock clk -max [expr {$unit_share * $clock_period}] [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Replace it on the chip interfaces
foreach {patterns share} [list $axi_ports $axi_share $converter_ports $converter_share] {
  set chip_inputs  [get_ports -quiet -filter "direction == input" $patterns]
  set chip_outputs [get_ports -quiet -filter "direction == output" $patterns]
  if {[llength $chip_inputs] > 0} {
    set_input_delay -clock clk -max [expr {$share * $clock_period}] $chip_inputs
    set_input_delay -clock clk -min $input_min $chip_inputs
  }
  if {[llength $chip_outputs] > 0} {
    set_output_delay -clock clk -max [expr {$share * $clock_period}] $chip_outputs
    set_output_delay -clock clk -min $output_min $chip_outputs
  }
}

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4.0 [all_outputs]

# Reset release
#
# In a unit run rst_ni stands for the output of the reset synchronizer, a
# register of the top, so it keeps the unit budget above and every
# asynchronous clear of the unit is checked for recovery and removal against
# it. At the top the port reaches only the synchronizer's own flip-flops,
# which take the reset asynchronously and release it two clocks later, so
# those paths alone are cut. Every clear behind the synchronizer is timed.
set reset_synchronizer [get_cells -quiet {u_rst_sync.* u_rst_sync/*}]
if {[llength $reset_synchronizer] > 0} {
  set_false_path -from [get_ports $reset_port] -to $reset_synchronizer
}
