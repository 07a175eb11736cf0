set clk_name core_clock
set clk_port_name clk
set clk_period 2778
set io_fraction 0.30

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# rst_n carries the same input delay as the data inputs. The reset net is
# only buffered at placement, so its recovery slack means little before then.
set io_delay [expr {$clk_period * $io_fraction}]
set_input_delay $io_delay -clock $clk_name [all_inputs -no_clocks]
set_output_delay $io_delay -clock $clk_name [all_outputs]
