module mpim_engine_formal
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned SlotsPerBank = 4,
    parameter int unsigned SlotReserve = 1,
    parameter int unsigned EngineReadTags = 2,
    parameter int unsigned ServiceBound = 3,
    parameter int unsigned RetireBound = 40,
    localparam int unsigned NumCmds = 4,
    localparam int unsigned CmdW = $clog2(NumCmds),
    localparam int unsigned CountW = CmdW + 1,
    localparam int unsigned PortW = $clog2(NumPorts),
    localparam int unsigned ReadIdW = (EngineReadTags > 1) ? $clog2(EngineReadTags) : 1,
    localparam int unsigned BaseW = 4,
    localparam int unsigned SpanW = BaseW + 1,
    localparam int unsigned LengthW = 11,
    localparam int unsigned TimerW = 8,
    localparam logic [SectorAddrW-1:0] RingBase = 32'h80
) (
    input logic clk_i,
    input logic rst_ni,

    // descriptor fields, with sector numbers in place of addresses
    input logic               desc_valid_i,
    input logic               desc_fill_i,
    input logic [LengthW-1:0] desc_length_i,
    input logic [  BaseW-1:0] desc_src_a_i,
    input logic [  BaseW-1:0] desc_src_b_i,
    input logic [  BaseW-1:0] desc_dst_i,

    // free choices of every vault
    input logic [NumPorts-1:0]              ar_ready_i,
    input logic [NumPorts-1:0]              r_valid_i,
    input logic [NumPorts-1:0][ReadIdW-1:0] r_id_i,
    input logic [NumPorts-1:0]              r_err_i,
    input logic [NumPorts-1:0]              aw_ready_i,
    input logic [NumPorts-1:0]              w_ready_i,
    input logic [NumPorts-1:0]              b_valid_i,
    input logic [NumPorts-1:0]              b_id_i,
    input logic [NumPorts-1:0]              b_err_i
);

  typedef logic [CountW-1:0] count_t;
  typedef logic [CmdW-1:0] cmd_t;
  typedef logic [PortW-1:0] port_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [TimerW-1:0] timer_t;

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // descriptors: COPY and FILL, which pass the lanes
  descriptor_t desc;

  always_comb begin
    desc = '0;
    desc.opcode = desc_fill_i ? OpFill : OpCopy;
    desc.length = 32'(desc_length_i);
    desc.src_a_addr = 64'({desc_src_a_i, SectorOffW'(0)});
    desc.src_b_addr = 64'({desc_src_b_i, SectorOffW'(0)});
    desc.dst_addr = 64'({desc_dst_i, SectorOffW'(0)});
  end

  // one region over the whole space, every context enabled, software consumes every record at once
  region_t [NumRegions-1:0] regions;

  always_comb begin
    regions = '0;
    regions[0].valid = 1'b1;
    regions[0].read = 1'b1;
    regions[0].write = 1'b1;
    regions[0].ctx_mask = '1;
    regions[0].base = '0;
    regions[0].limit = '1;
  end

  // units
  logic seq_host_desc_ready;
  logic [31:0] seq_regs_ring_producer;
  cmd_info_t [QueueDepth-1:0] seq_cmd_table;
  cmd_ptr_t seq_head_ptr;
  cmd_ptr_t seq_tail_ptr;
  cmd_ptr_t seq_release_ptr;
  logic [QueueDepth-1:0] seq_data_complete;
  logic [QueueDepth-1:0] seq_src_wait;
  src_producer_t [QueueDepth-1:0][1:0] seq_src_producer;
  logic seq_opbuf_flush_valid;
  cmd_idx_t seq_opbuf_flush_cmd;
  cmd_ptr_t lanes_seq_done_ptr;
  logic [QueueDepth-1:0] fetch_seq_src_done;
  read_err_t [QueueDepth-1:0] fetch_seq_read_err;
  logic [QueueDepth-1:0] wb_seq_write_done;
  write_err_t [QueueDepth-1:0] wb_seq_write_err;
  logic [QueueDepth-1:0] wb_seq_read_busy;
  logic lanes_seq_flags_valid;
  cmd_idx_t lanes_seq_flags_cmd;
  fp_flags_t lanes_seq_flags;

  logic [NumPorts-1:0] seq_vp_rec_valid;
  record_req_t seq_vp_rec;
  logic [NumPorts-1:0] vp_seq_rec_ready;
  logic [NumPorts-1:0] vp_seq_rec_done_valid;
  record_rsp_t [NumPorts-1:0] vp_seq_rec_done;

  logic [NumPorts-1:0] fetch_vp_ar_valid;
  engine_rreq_t [NumPorts-1:0] fetch_vp_ar;
  logic [NumPorts-1:0] vp_fetch_ar_ready;
  logic [NumPorts-1:0] vp_fetch_r_valid;
  engine_rdata_t [NumPorts-1:0] vp_fetch_r;
  logic [NumPorts-1:0] fetch_vp_r_ready;
  logic [NumPorts-1:0] fetch_opbuf_alloc_valid;
  slot_alloc_t [NumPorts-1:0] fetch_opbuf_alloc;
  logic [NumPorts-1:0] opbuf_fetch_alloc_ready;
  slot_idx_t [NumPorts-1:0] opbuf_fetch_alloc_slot;
  logic [NumPorts-1:0] fetch_opbuf_fill_valid;
  slot_fill_t [NumPorts-1:0] fetch_opbuf_fill;
  logic [NumPorts-1:0] opbuf_fetch_fill_ready;
  logic [NumPorts-1:0] fetch_opbuf_link_valid;
  slot_link_t [NumPorts-1:0] fetch_opbuf_link;
  logic [NumPorts-1:0] opbuf_fetch_link_done;
  logic [NumPorts-1:0] opbuf_fetch_link_ok;

  logic [1:0] lanes_opbuf_lookup_valid;
  slot_lookup_t [1:0] lanes_opbuf_lookup;
  logic [1:0] opbuf_lanes_lookup_ready;
  logic [1:0] opbuf_lanes_lookup_rsp_valid;
  slot_lookup_rsp_t [1:0] opbuf_lanes_lookup_rsp;
  logic [2*NumLaneSlices-1:0] lanes_opbuf_rd_valid;
  buf_rreq_t [2*NumLaneSlices-1:0] lanes_opbuf_rd;
  lane_read_key_t [2*NumLaneSlices-1:0] lanes_opbuf_rd_key;
  logic [2*NumLaneSlices-1:0] opbuf_lanes_rd_valid;
  beat_data_t [2*NumLaneSlices-1:0] opbuf_lanes_rd_data;
  logic [NumLaneSlices-1:0] lanes_opbuf_wr_valid;
  buf_wreq_t [NumLaneSlices-1:0] lanes_opbuf_wr;
  logic lanes_opbuf_result_ready_valid;
  slot_ref_t lanes_opbuf_result_ready;

  logic [NumPorts-1:0] wb_opbuf_lookup_valid;
  slot_lookup_t [NumPorts-1:0] wb_opbuf_lookup;
  logic [NumPorts-1:0] opbuf_wb_lookup_ready;
  logic [NumPorts-1:0] opbuf_wb_lookup_rsp_valid;
  slot_lookup_rsp_t [NumPorts-1:0] opbuf_wb_lookup_rsp;
  logic [NumPorts-1:0] wb_opbuf_rd_valid;
  buf_rreq_t [NumPorts-1:0] wb_opbuf_rd;
  logic [NumPorts-1:0] opbuf_wb_rd_ready;
  logic [NumPorts-1:0] opbuf_wb_rd_valid;
  beat_data_t [NumPorts-1:0] opbuf_wb_rd_data;
  logic [NumPorts-1:0] wb_vp_aw_valid;
  sector_addr_t [NumPorts-1:0] wb_vp_aw;
  logic [NumPorts-1:0] vp_wb_aw_ready;
  logic [NumPorts-1:0] wb_vp_w_valid;
  vault_w_t [NumPorts-1:0] wb_vp_w;
  logic [NumPorts-1:0] vp_wb_w_ready;
  logic [NumPorts-1:0] vp_wb_b_valid;
  logic [NumPorts-1:0] vp_wb_b_err;

  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_regs_halted;
  logic seq_regs_busy;
  logic seq_regs_unchecked;
  logic [CmdPtrW-1:0] seq_regs_free_entries;
  logic seq_regs_ring_wait;
  logic seq_regs_record_posted;
  logic seq_regs_fault_taken;
  logic seq_regs_cancelled;
  logic seq_regs_write_error;
  logic fetch_regs_tag_stall;
  logic fetch_regs_slot_stall;
  logic lanes_regs_active;
  logic lanes_regs_operand_wait;
  logic wb_regs_stall;
  /* verilator lint_on UNUSEDSIGNAL */

  mpim_sequencer #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth),
      .FpEnable  (1'b0)
  ) u_sequencer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .host_seq_desc_valid_i(desc_valid_i),
      .host_seq_desc_i(desc),
      .seq_host_desc_ready_o(seq_host_desc_ready),
      .host_seq_desc_open_i(desc_valid_i),
      .regs_seq_regions_i(regions),
      .regs_seq_ctx_enable_i('1),
      .regs_seq_ring_base_i(RingBase),
      .regs_seq_ring_size_log2_i(5'd4),
      .regs_seq_ring_consumer_i(seq_regs_ring_producer),
      .regs_seq_halt_clear_i(1'b0),
      .seq_regs_ring_producer_o(seq_regs_ring_producer),
      .seq_regs_halted_o(seq_regs_halted),
      .seq_regs_busy_o(seq_regs_busy),
      .seq_regs_unchecked_o(seq_regs_unchecked),
      .seq_regs_free_entries_o(seq_regs_free_entries),
      .seq_regs_ring_wait_o(seq_regs_ring_wait),
      .seq_regs_record_posted_o(seq_regs_record_posted),
      .seq_regs_fault_taken_o(seq_regs_fault_taken),
      .seq_regs_cancelled_o(seq_regs_cancelled),
      .seq_regs_write_error_o(seq_regs_write_error),
      .seq_cmd_table_o(seq_cmd_table),
      .seq_head_ptr_o(seq_head_ptr),
      .seq_tail_ptr_o(seq_tail_ptr),
      .seq_release_ptr_o(seq_release_ptr),
      .seq_data_complete_o(seq_data_complete),
      .fetch_seq_src_done_i(fetch_seq_src_done),
      .fetch_seq_read_err_i(fetch_seq_read_err),
      .wb_seq_write_done_i(wb_seq_write_done),
      .wb_seq_write_err_i(wb_seq_write_err),
      .wb_seq_read_busy_i(wb_seq_read_busy),
      .lanes_seq_flags_valid_i(lanes_seq_flags_valid),
      .lanes_seq_flags_cmd_i(lanes_seq_flags_cmd),
      .lanes_seq_flags_i(lanes_seq_flags),
      .seq_vp_rec_valid_o(seq_vp_rec_valid),
      .seq_vp_rec_o(seq_vp_rec),
      .vp_seq_rec_ready_i(vp_seq_rec_ready),
      .vp_seq_rec_done_valid_i(vp_seq_rec_done_valid),
      .vp_seq_rec_done_i(vp_seq_rec_done),
      .seq_src_wait_o(seq_src_wait),
      .seq_src_producer_o(seq_src_producer),
      .seq_opbuf_flush_valid_o(seq_opbuf_flush_valid),
      .seq_opbuf_flush_cmd_o(seq_opbuf_flush_cmd),
      .lanes_seq_done_ptr_i(lanes_seq_done_ptr),
      .host_seq_wait_i('0)
  );

  mpim_fetch #(
      .NumPorts(NumPorts),
      .QueueDepth(QueueDepth),
      .EngineReadTags(EngineReadTags)
  ) u_fetch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .seq_cmd_table_i(seq_cmd_table),
      .seq_head_ptr_i(seq_head_ptr),
      .seq_tail_ptr_i(seq_tail_ptr),
      .fetch_seq_src_done_o(fetch_seq_src_done),
      .fetch_seq_read_err_o(fetch_seq_read_err),
      .fetch_vp_ar_valid_o(fetch_vp_ar_valid),
      .fetch_vp_ar_o(fetch_vp_ar),
      .vp_fetch_ar_ready_i(vp_fetch_ar_ready),
      .vp_fetch_r_valid_i(vp_fetch_r_valid),
      .vp_fetch_r_i(vp_fetch_r),
      .fetch_opbuf_alloc_valid_o(fetch_opbuf_alloc_valid),
      .fetch_opbuf_alloc_o(fetch_opbuf_alloc),
      .opbuf_fetch_alloc_ready_i(opbuf_fetch_alloc_ready),
      .opbuf_fetch_alloc_slot_i(opbuf_fetch_alloc_slot),
      .fetch_opbuf_fill_valid_o(fetch_opbuf_fill_valid),
      .fetch_opbuf_fill_o(fetch_opbuf_fill),
      .fetch_regs_tag_stall_o(fetch_regs_tag_stall),
      .fetch_regs_slot_stall_o(fetch_regs_slot_stall),
      .opbuf_fetch_fill_ready_i(opbuf_fetch_fill_ready),
      .fetch_vp_r_ready_o(fetch_vp_r_ready),
      .regs_fetch_tag_limit_i(tag_limit_t'(EngineReadTags)),
      .seq_src_wait_i(seq_src_wait),
      .seq_src_producer_i(seq_src_producer),
      .fetch_opbuf_link_valid_o(fetch_opbuf_link_valid),
      .fetch_opbuf_link_o(fetch_opbuf_link),
      .opbuf_fetch_link_done_i(opbuf_fetch_link_done),
      .opbuf_fetch_link_ok_i(opbuf_fetch_link_ok)
  );

  mpim_opbuf #(
      .NumPorts(NumPorts),
      .QueueDepth(QueueDepth),
      .SlotsPerBank(SlotsPerBank),
      .SlotReserve(SlotReserve)
  ) u_opbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fetch_opbuf_alloc_valid_i(fetch_opbuf_alloc_valid),
      .fetch_opbuf_alloc_i(fetch_opbuf_alloc),
      .opbuf_fetch_alloc_ready_o(opbuf_fetch_alloc_ready),
      .opbuf_fetch_alloc_slot_o(opbuf_fetch_alloc_slot),
      .fetch_opbuf_fill_valid_i(fetch_opbuf_fill_valid),
      .fetch_opbuf_fill_i(fetch_opbuf_fill),
      .fetch_opbuf_link_valid_i(fetch_opbuf_link_valid),
      .fetch_opbuf_link_i(fetch_opbuf_link),
      .opbuf_fetch_link_done_o(opbuf_fetch_link_done),
      .opbuf_fetch_link_ok_o(opbuf_fetch_link_ok),
      .seq_data_complete_i(seq_data_complete),
      .lanes_opbuf_lookup_valid_i(lanes_opbuf_lookup_valid),
      .lanes_opbuf_lookup_i(lanes_opbuf_lookup),
      .opbuf_lanes_lookup_ready_o(opbuf_lanes_lookup_ready),
      .opbuf_lanes_lookup_rsp_valid_o(opbuf_lanes_lookup_rsp_valid),
      .opbuf_lanes_lookup_rsp_o(opbuf_lanes_lookup_rsp),
      .lanes_opbuf_rd_valid_i(lanes_opbuf_rd_valid),
      .lanes_opbuf_rd_i(lanes_opbuf_rd),
      .lanes_opbuf_rd_key_i(lanes_opbuf_rd_key),
      .opbuf_lanes_rd_valid_o(opbuf_lanes_rd_valid),
      .opbuf_lanes_rd_data_o(opbuf_lanes_rd_data),
      .lanes_opbuf_wr_valid_i(lanes_opbuf_wr_valid),
      .lanes_opbuf_wr_i(lanes_opbuf_wr),
      .lanes_opbuf_result_ready_valid_i(lanes_opbuf_result_ready_valid),
      .lanes_opbuf_result_ready_i(lanes_opbuf_result_ready),
      .wb_opbuf_lookup_valid_i(wb_opbuf_lookup_valid),
      .wb_opbuf_lookup_i(wb_opbuf_lookup),
      .opbuf_wb_lookup_ready_o(opbuf_wb_lookup_ready),
      .opbuf_wb_lookup_rsp_valid_o(opbuf_wb_lookup_rsp_valid),
      .opbuf_wb_lookup_rsp_o(opbuf_wb_lookup_rsp),
      .wb_opbuf_rd_valid_i(wb_opbuf_rd_valid),
      .wb_opbuf_rd_i(wb_opbuf_rd),
      .opbuf_wb_rd_ready_o(opbuf_wb_rd_ready),
      .opbuf_wb_rd_valid_o(opbuf_wb_rd_valid),
      .opbuf_wb_rd_data_o(opbuf_wb_rd_data),
      .opbuf_fetch_fill_ready_o(opbuf_fetch_fill_ready),
      .seq_opbuf_flush_valid_i(seq_opbuf_flush_valid),
      .seq_opbuf_flush_cmd_i(seq_opbuf_flush_cmd)
  );

  mpim_lanes_formal #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth)
  ) u_lanes (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .seq_cmd_table_i(seq_cmd_table),
      .seq_head_ptr_i(seq_head_ptr),
      .seq_tail_ptr_i(seq_tail_ptr),
      .lanes_opbuf_lookup_valid_o(lanes_opbuf_lookup_valid),
      .lanes_opbuf_lookup_o(lanes_opbuf_lookup),
      .opbuf_lanes_lookup_ready_i(opbuf_lanes_lookup_ready),
      .opbuf_lanes_lookup_rsp_valid_i(opbuf_lanes_lookup_rsp_valid),
      .opbuf_lanes_lookup_rsp_i(opbuf_lanes_lookup_rsp),
      .lanes_opbuf_rd_valid_o(lanes_opbuf_rd_valid),
      .lanes_opbuf_rd_o(lanes_opbuf_rd),
      .lanes_opbuf_rd_key_o(lanes_opbuf_rd_key),
      .opbuf_lanes_rd_valid_i(opbuf_lanes_rd_valid),
      .opbuf_lanes_rd_data_i(opbuf_lanes_rd_data),
      .lanes_opbuf_wr_valid_o(lanes_opbuf_wr_valid),
      .lanes_opbuf_wr_o(lanes_opbuf_wr),
      .lanes_opbuf_result_ready_valid_o(lanes_opbuf_result_ready_valid),
      .lanes_opbuf_result_ready_o(lanes_opbuf_result_ready),
      .lanes_seq_flags_valid_o(lanes_seq_flags_valid),
      .lanes_seq_flags_cmd_o(lanes_seq_flags_cmd),
      .lanes_seq_flags_o(lanes_seq_flags),
      .lanes_regs_active_o(lanes_regs_active),
      .lanes_regs_operand_wait_o(lanes_regs_operand_wait),
      .lanes_seq_done_ptr_o(lanes_seq_done_ptr)
  );

  mpim_writeback #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth)
  ) u_writeback (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .seq_cmd_table_i(seq_cmd_table),
      .seq_head_ptr_i(seq_head_ptr),
      .seq_tail_ptr_i(seq_tail_ptr),
      .seq_release_ptr_i(seq_release_ptr),
      .wb_seq_write_done_o(wb_seq_write_done),
      .wb_seq_write_err_o(wb_seq_write_err),
      .wb_seq_read_busy_o(wb_seq_read_busy),
      .wb_opbuf_lookup_valid_o(wb_opbuf_lookup_valid),
      .wb_opbuf_lookup_o(wb_opbuf_lookup),
      .opbuf_wb_lookup_ready_i(opbuf_wb_lookup_ready),
      .opbuf_wb_lookup_rsp_valid_i(opbuf_wb_lookup_rsp_valid),
      .opbuf_wb_lookup_rsp_i(opbuf_wb_lookup_rsp),
      .wb_opbuf_rd_valid_o(wb_opbuf_rd_valid),
      .wb_opbuf_rd_o(wb_opbuf_rd),
      .opbuf_wb_rd_ready_i(opbuf_wb_rd_ready),
      .opbuf_wb_rd_valid_i(opbuf_wb_rd_valid),
      .opbuf_wb_rd_data_i(opbuf_wb_rd_data),
      .wb_vp_aw_valid_o(wb_vp_aw_valid),
      .wb_vp_aw_o(wb_vp_aw),
      .vp_wb_aw_ready_i(vp_wb_aw_ready),
      .wb_vp_w_valid_o(wb_vp_w_valid),
      .wb_vp_w_o(wb_vp_w),
      .vp_wb_w_ready_i(vp_wb_w_ready),
      .vp_wb_b_valid_i(vp_wb_b_valid),
      .vp_wb_b_err_i(vp_wb_b_err),
      .wb_regs_stall_o(wb_regs_stall)
  );

  // vault ports, each behind a free slave
  logic fair;
  vault_ax_t [NumPorts-1:0] vault_ar;
  logic [NumPorts-1:0] vault_ar_valid;
  logic [NumPorts-1:0] vault_ar_ready;
  vault_r_t [NumPorts-1:0] vault_r;
  logic [NumPorts-1:0] vault_r_valid;
  logic [NumPorts-1:0] vault_r_ready;
  vault_ax_t [NumPorts-1:0] vault_aw;
  logic [NumPorts-1:0] vault_aw_valid;
  logic [NumPorts-1:0] vault_aw_ready;
  vault_w_t [NumPorts-1:0] vault_w;
  logic [NumPorts-1:0] vault_w_valid;
  logic [NumPorts-1:0] vault_w_ready;
  vault_b_t [NumPorts-1:0] vault_b;
  logic [NumPorts-1:0] vault_b_valid;
  logic [NumPorts-1:0] vault_b_ready;
  sector_addr_t [NumPorts-1:0] r_sector;
  logic [NumPorts-1:0] r_fire;
  logic [NumPorts-1:0] r_last_fire;

`ifdef MPIM_FORMAL_PROGRESS
  assign fair = 1'b1;
`else
  assign fair = 1'b0;
`endif

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    /* verilator lint_off UNUSEDSIGNAL */
    logic vp_host_ar_ready;
    logic vp_host_r_valid;
    piece_rdata_t vp_host_r;
    logic vp_host_aw_ready;
    logic vp_host_w_ready;
    logic vp_host_b_valid;
    piece_wrsp_t vp_host_b;
    /* verilator lint_on UNUSEDSIGNAL */

    mpim_vault_port #(
        .EngineReadTags(EngineReadTags)
    ) u_vault_port (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .vault_aw_o(vault_aw[port]),
        .vault_aw_valid_o(vault_aw_valid[port]),
        .vault_aw_ready_i(vault_aw_ready[port]),
        .vault_w_o(vault_w[port]),
        .vault_w_valid_o(vault_w_valid[port]),
        .vault_w_ready_i(vault_w_ready[port]),
        .vault_b_i(vault_b[port]),
        .vault_b_valid_i(vault_b_valid[port]),
        .vault_b_ready_o(vault_b_ready[port]),
        .vault_ar_o(vault_ar[port]),
        .vault_ar_valid_o(vault_ar_valid[port]),
        .vault_ar_ready_i(vault_ar_ready[port]),
        .vault_r_i(vault_r[port]),
        .vault_r_valid_i(vault_r_valid[port]),
        .vault_r_ready_o(vault_r_ready[port]),
        .host_vp_ar_valid_i(1'b0),
        .host_vp_ar_i('0),
        .vp_host_ar_ready_o(vp_host_ar_ready),
        .vp_host_r_valid_o(vp_host_r_valid),
        .vp_host_r_o(vp_host_r),
        .host_vp_r_ready_i(1'b1),
        .host_vp_aw_valid_i(1'b0),
        .host_vp_aw_i('0),
        .vp_host_aw_ready_o(vp_host_aw_ready),
        .host_vp_w_valid_i(1'b0),
        .host_vp_w_i('0),
        .vp_host_w_ready_o(vp_host_w_ready),
        .vp_host_b_valid_o(vp_host_b_valid),
        .vp_host_b_o(vp_host_b),
        .fetch_vp_ar_valid_i(fetch_vp_ar_valid[port]),
        .fetch_vp_ar_i(fetch_vp_ar[port]),
        .vp_fetch_ar_ready_o(vp_fetch_ar_ready[port]),
        .vp_fetch_r_valid_o(vp_fetch_r_valid[port]),
        .vp_fetch_r_o(vp_fetch_r[port]),
        .wb_vp_aw_valid_i(wb_vp_aw_valid[port]),
        .wb_vp_aw_i(wb_vp_aw[port]),
        .vp_wb_aw_ready_o(vp_wb_aw_ready[port]),
        .wb_vp_w_valid_i(wb_vp_w_valid[port]),
        .wb_vp_w_i(wb_vp_w[port]),
        .vp_wb_w_ready_o(vp_wb_w_ready[port]),
        .vp_wb_b_valid_o(vp_wb_b_valid[port]),
        .vp_wb_b_err_o(vp_wb_b_err[port]),
        .seq_vp_rec_valid_i(seq_vp_rec_valid[port]),
        .seq_vp_rec_i(seq_vp_rec),
        .vp_seq_rec_ready_o(vp_seq_rec_ready[port]),
        .vp_seq_rec_done_valid_o(vp_seq_rec_done_valid[port]),
        .vp_seq_rec_done_o(vp_seq_rec_done[port]),
        .fetch_vp_r_ready_i(fetch_vp_r_ready[port])
    );

    mpim_vault_slave_formal #(
        .ReadIds(EngineReadTags),
        .ServiceBound(ServiceBound)
    ) u_vault (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .fair_i(fair),
        .vault_ar_i(vault_ar[port]),
        .vault_ar_valid_i(vault_ar_valid[port]),
        .vault_ar_ready_o(vault_ar_ready[port]),
        .vault_r_o(vault_r[port]),
        .vault_r_valid_o(vault_r_valid[port]),
        .vault_r_ready_i(vault_r_ready[port]),
        .vault_aw_i(vault_aw[port]),
        .vault_aw_valid_i(vault_aw_valid[port]),
        .vault_aw_ready_o(vault_aw_ready[port]),
        .vault_w_i(vault_w[port]),
        .vault_w_valid_i(vault_w_valid[port]),
        .vault_w_ready_o(vault_w_ready[port]),
        .vault_b_o(vault_b[port]),
        .vault_b_valid_o(vault_b_valid[port]),
        .vault_b_ready_i(vault_b_ready[port]),
        .ar_ready_i(ar_ready_i[port]),
        .r_valid_i(r_valid_i[port]),
        .r_id_i(r_id_i[port]),
        .r_err_i(r_err_i[port]),
        .aw_ready_i(aw_ready_i[port]),
        .w_ready_i(w_ready_i[port]),
        .b_valid_i(b_valid_i[port]),
        .b_id_i(b_id_i[port]),
        .b_err_i(b_err_i[port]),
        .r_sector_o(r_sector[port]),
        .r_fire_o(r_fire[port]),
        .r_last_fire_o(r_last_fire[port])
    );
  end

  mpim_engine_scoreboard_formal #(
      .NumPorts(NumPorts),
      .QueueDepth(QueueDepth),
      .RetireBound(RetireBound),
      .BaseW(BaseW),
      .LengthW(LengthW)
  ) u_scoreboard (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .desc_valid_i(desc_valid_i),
      .desc_ready_i(seq_host_desc_ready),
      .desc_i(desc),
      .seq_vp_rec_valid_i(seq_vp_rec_valid),
      .seq_vp_rec_i(seq_vp_rec),
      .vp_seq_rec_ready_i(vp_seq_rec_ready),
      .fetch_opbuf_link_valid_i(fetch_opbuf_link_valid),
      .fetch_opbuf_link_i(fetch_opbuf_link),
      .opbuf_fetch_link_done_i(opbuf_fetch_link_done),
      .opbuf_fetch_link_ok_i(opbuf_fetch_link_ok),
      .vault_ar_i(vault_ar),
      .vault_ar_valid_i(vault_ar_valid),
      .vault_ar_ready_i(vault_ar_ready),
      .r_sector_i(r_sector),
      .r_fire_i(r_fire),
      .r_last_fire_i(r_last_fire),
      .r_err_i(r_err_i),
      .vault_aw_i(vault_aw),
      .vault_aw_valid_i(vault_aw_valid),
      .vault_aw_ready_i(vault_aw_ready),
      .vault_b_i(vault_b),
      .vault_b_valid_i(vault_b_valid),
      .vault_b_ready_i(vault_b_ready)
  );

endmodule
