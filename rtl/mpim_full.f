rtl/mpim_pkg.sv
rtl/mpim_fifo.sv
rtl/mpim_rr_arb.sv
rtl/mpim_ram_1rw.sv
rtl/mpim_host_pkg.sv
rtl/mpim_host_order.sv
rtl/mpim_host_accept.sv
rtl/mpim_host_hazard.sv
rtl/mpim_host_rbuf_store.sv
rtl/mpim_host_rbuf.sv
rtl/mpim_host_read.sv
rtl/mpim_host_write_buffer.sv
rtl/mpim_host_write_accept.sv
rtl/mpim_host_write_hold.sv
rtl/mpim_host_write_stream.sv
rtl/mpim_host_write_rsp.sv
rtl/mpim_host_write.sv
rtl/mpim_host_port.sv
rtl/mpim_vault_port_tags.sv
rtl/mpim_vault_port_ar.sv
rtl/mpim_vault_port.sv
rtl/mpim_seq_accept.sv
rtl/mpim_seq_record.sv
rtl/mpim_seq_overlap.sv
rtl/mpim_seq_drain.sv
rtl/mpim_seq_release.sv
rtl/mpim_sequencer.sv
rtl/mpim_min_tree.sv
rtl/mpim_entry_reduce.sv
rtl/mpim_fetch_reads.sv
rtl/mpim_fetch_walker.sv
rtl/mpim_fetch.sv
rtl/mpim_opbuf_arb.sv
rtl/mpim_opbuf_fill_skid.sv
rtl/mpim_opbuf_slot_map.sv
rtl/mpim_opbuf_slot_table.sv
rtl/mpim_opbuf_bank.sv
rtl/mpim_opbuf.sv
rtl/mpim_fma_mul.sv
rtl/mpim_fma_path.sv
rtl/mpim_fma_round.sv
rtl/mpim_lanes_fma.sv
rtl/mpim_lanes_alu.sv
rtl/mpim_lanes_lookup.sv
rtl/mpim_lanes_dispatch.sv
rtl/mpim_lanes_slice.sv
rtl/mpim_lanes.sv
rtl/mpim_wb_window.sv
rtl/mpim_wb_sender.sv
rtl/mpim_wb_walker.sv
rtl/mpim_writeback.sv
rtl/mpim_regs.sv
rtl/mpim_top.sv
rtl/mpim_full.sv
