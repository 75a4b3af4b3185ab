# Onehunga-IMC constraints

# Times in ps, loads in fF, as the ASAP7 libraries give them

set clk_name core_clk
set clk_port_name i_clk
set clk_period 2353

# Port budgets as shares of the period. Neighbours launch from flops behind a
# clock tree like this block's, so an input changes no earlier than that
# tree's latency after the clock edge at the source, taken as a tenth of the
# period. Without it, a unit laid out alone needs a hold buffer on every input.
set io_max_share 0.20
set io_min_share 0.10

# Create the clock
set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

# Collect every data port, the reset included. Every register takes the reset
# synchronously, so its paths end at data pins only and are timed as any input.
set data_inputs [delete_from_list [all_inputs] $clk_port]
set data_outputs [all_outputs]

# Constrain inputs and outputs
set io_max_delay [expr {$io_max_share * $clk_period}]
set io_min_delay [expr {$io_min_share * $clk_period}]
set_input_delay -clock $clk_name -max $io_max_delay $data_inputs
set_input_delay -clock $clk_name -min $io_min_delay $data_inputs
set_output_delay -clock $clk_name -max $io_max_delay $data_outputs
set_output_delay -clock $clk_name -min 0 $data_outputs

# Model the neighbours at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs
