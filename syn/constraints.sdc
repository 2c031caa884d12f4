# times in ps and loads in fF, the units of the ASAP7 libraries
set clk_period 1739
set pclk_period 1739

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name pclk -period $pclk_period [get_ports pclk]

# port budgets, 30% of the period for the logic outside
set input_max [expr {0.3 * $clk_period}]
set input_min 50
set output_max [expr {0.3 * $clk_period}]
set output_min -20

set clk_inputs [get_ports {s_axis_tvalid s_axis_tdata[*] s_axis_tlast m_axis_tready}]
set clk_outputs [get_ports {s_axis_tready m_axis_tvalid m_axis_tdata[*] m_axis_tlast m_axis_tuser[*]}]
set pclk_inputs [get_ports {psel penable pwrite paddr[*] pwdata[*] pstrb[*] pprot[*]}]
set pclk_outputs [get_ports {prdata[*] pready pslverr}]

set_input_delay -clock clk -max $input_max $clk_inputs
set_input_delay -clock clk -min $input_min $clk_inputs
set_output_delay -clock clk -max $output_max $clk_outputs
set_output_delay -clock clk -min $output_min $clk_outputs
set_input_delay -clock pclk -max $input_max $pclk_inputs
set_input_delay -clock pclk -min $input_min $pclk_inputs
set_output_delay -clock pclk -max $output_max $pclk_outputs
set_output_delay -clock pclk -min $output_min $pclk_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $clk_inputs $pclk_inputs]
set_load 2 [concat $clk_outputs $pclk_outputs]

# Both resets assert asynchronously and leave reset through synchronizers, so
# their paths within their own clock are not timed.
set_input_delay -clock clk -max $input_max [get_ports rst_n]
set_input_delay -clock clk -min $input_min [get_ports rst_n]
set_input_delay -clock pclk -max $input_max [get_ports presetn]
set_input_delay -clock pclk -min $input_min [get_ports presetn]
set_false_path -from [get_ports rst_n] -to [get_clocks clk]
set_false_path -from [get_ports presetn] -to [get_clocks pclk]

# clk and pclk are asynchronous and only the APB bridge crosses between them.
# Each held payload and each reset must reach the first flop of the other side
# within about one period of that side's clock, before the phase bit or
# synchronized reset that follows it is seen there. These paths are bounded
# with a maximum delay instead of an asynchronous clock group, which would
# take precedence and leave them untimed. Hold between the clocks has no
# meaning and is not checked.
set_max_delay $clk_period -from [get_clocks pclk] -to [get_clocks clk]
set_max_delay $pclk_period -from [get_clocks clk] -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]

# Reset nets are unbuffered until the layout builds their trees, so recovery and
# removal are left out here. The layout report times them again after routing.
set_false_path -to [all_registers -async_pins]
