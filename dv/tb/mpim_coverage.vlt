`verilator_config

// the testbench, the bound checkers and the RAM macro's model are not RTL of the block
coverage_off -file "*dv/*"

// the stage-sizing functions are called only in localparam expressions, so they never run in simulation
coverage_off -file "*rtl/mpim_min_tree.sv" -lines 15-31
