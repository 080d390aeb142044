# Times are in picoseconds, the unit of the ASAP7 libraries.

# CLOCK
set clock_period 2350
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT BUDGETS
# Every port talks to a register of the same clock in the neighbouring block, which may spend
# 30% of the period on its own clock-to-q, logic and wire, so the block keeps the other 70%.
# The minimum delays assume a bare flop and a short wire on the far side (5% of the period)
# and an output that the receiver samples with no hold requirement.
set port_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_min 0

set data_inputs [get_ports {
  s_axis_tdata s_axis_tuser s_axis_tvalid
  m_axis_tready
  m_axi_arready m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid
  s_apb_paddr s_apb_psel s_apb_penable s_apb_pwrite s_apb_pwdata s_apb_pstrb s_apb_pprot
}]

set data_outputs [get_ports {
  s_axis_tready
  m_axis_tdata m_axis_tlast m_axis_tvalid
  m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst m_axi_arcache m_axi_arprot
  m_axi_arvalid m_axi_rready
  s_apb_prdata s_apb_pready s_apb_pslverr
  irq_o
}]

set_input_delay -clock clk -max $port_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $port_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

# RESET
# rst_ni is asynchronous. It clears only the two reset synchronizer flops, which release the
# internal reset on the clock, so no timing from the pin is meaningful. The delays are given so
# that every port has both figures, and the false path then takes the pin out of timing.
set_input_delay -clock clk -max $port_max [get_ports rst_ni]
set_input_delay -clock clk -min $input_min [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# PORT ELECTRICALS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 4 [all_outputs]
