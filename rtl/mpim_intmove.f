rtl/mpim_pkg.sv
rtl/mpim_fifo.sv
rtl/mpim_rr_arb.sv
rtl/mpim_ram_1rw.sv
rtl/mpim_host_port.sv
rtl/mpim_vault_port.sv
rtl/mpim_sequencer.sv
rtl/mpim_fetch.sv
rtl/mpim_opbuf.sv
rtl/mpim_lanes.sv
rtl/mpim_writeback.sv
rtl/mpim_regs.sv
rtl/mpim_top.sv
rtl/mpim_intmove.sv
