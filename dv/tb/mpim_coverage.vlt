`verilator_config

// the testbench, the bound checkers and the RAM macro's model are not RTL of the block
coverage_off -file "*dv/*"
