# times in ps, loads in fF (ASAP7 library units)
set clock_period 1739
set clock_port [get_ports clk_i]
set data_inputs [delete_from_list [all_inputs] $clock_port]

create_clock -name clk -period $clock_period $clock_port

# clock jitter and local skew at hold
set_clock_uncertainty -hold 15 [get_clocks clk]

# the partner flop launches, then the signal crosses the base die
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $data_inputs

# the partner flop sits on a clock tree balanced to the same insertion delay
# as this unit's, 86 to 107 ps at BC in the vault port's layout; 25 ps of
# skew between the two trees is allowed for, early on inputs and late on
# outputs, beside the hold uncertainty
set partner_latency_early 60
set partner_latency_late 132

# fastest launch is the early latency plus a clock-to-q at the fast corner,
# no wire credited
set_input_delay -clock clk -min [expr {$partner_latency_early + 0.02 * $clock_period}] $data_inputs

# wire to the partner plus its input decode and setup
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] [all_outputs]

# partner flop hold time behind the late latency, no wire delay credited
set_output_delay -clock clk -min [expr {-($partner_latency_late + 0.01 * $clock_period)}] [all_outputs]

# a two-drive buffer at every input, four buffer loads on every output
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

group_path -name in2reg -from $data_inputs -to [all_registers -data_pins]
group_path -name reg2out -from [all_registers -clock_pins] -to [all_outputs]
group_path -name reg2reg -from [all_registers -clock_pins] -to [all_registers -data_pins]
group_path -name in2out -from $data_inputs -to [all_outputs]
