# CLOCKS
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# The neighbouring stages and the host are clocked from the same tree as this
# block, so the port delays count from a virtual clock that the layout keeps
# aligned with the arrival of clk at the registers.
create_clock -name clk_io -period $clock_period

# INPUTS
# The neighbouring stages and the host drive from flops, so 40% of the period is
# left to their clock-to-output and wiring.
set data_inputs [get_ports {
  up_acl_*
  s_axi_awvalid s_axi_awaddr* s_axi_awprot*
  s_axi_wvalid s_axi_wdata* s_axi_wstrb*
  s_axi_bready
  s_axi_arvalid s_axi_araddr* s_axi_arprot*
  s_axi_rready
}]
set_input_delay -clock clk_io -max 1200 $data_inputs
set_input_delay -clock clk_io -min 100 $data_inputs

# The hold reaches every slot register and every memory's read enable, about
# 12,000 flops and 80 macros at full size. It arrives early to leave 800 ps
# for its buffer tree.
set_input_delay -clock clk_io -max 2000 [get_ports down_acl_hold]
set_input_delay -clock clk_io -min 100 [get_ports down_acl_hold]

set_input_delay -clock clk_io -max 1200 [get_ports rst_n]
set_input_delay -clock clk_io -min 100 [get_ports rst_n]

# OUTPUTS
# The negative minimum asks for 50 ps of hold at the downstream flops.
set_output_delay -clock clk_io -max 1200 [all_outputs]
set_output_delay -clock clk_io -min -50 [all_outputs]

# LIMITS
# The memory macros give their inputs no transition limit, so the cell
# library's 320 ps is set on the whole design.
set_max_transition 320 [current_design]

# EXCEPTIONS
# The reset is not buffered until placement, so its fan-out is left untimed
# here.
set_false_path -from [get_ports rst_n]
