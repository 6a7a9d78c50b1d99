module mpim_top
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned EngineReadTags = DefEngineReadTags,
  parameter int unsigned SlotReserve = DefSlotReserve,
  parameter int unsigned HostReturnGranules = DefHostReturnGranules,
  parameter logic [AddrW-1:0] ApertureBase = DefApertureBase,
  parameter bit FpEnable = 1'b1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // host axi4 slave
  input  logic [HostIdW-1:0]   s_axi_awid,
  input  logic [AddrW-1:0]     s_axi_awaddr,
  input  logic [7:0]           s_axi_awlen,
  input  logic [2:0]           s_axi_awsize,
  input  logic [1:0]           s_axi_awburst,
  input  logic                 s_axi_awvalid,
  output logic                 s_axi_awready,
  input  logic [HostDataW-1:0] s_axi_wdata,
  input  logic [HostStrbW-1:0] s_axi_wstrb,
  input  logic                 s_axi_wlast,
  input  logic                 s_axi_wvalid,
  output logic                 s_axi_wready,
  output logic [HostIdW-1:0]   s_axi_bid,
  output logic [1:0]           s_axi_bresp,
  output logic                 s_axi_bvalid,
  input  logic                 s_axi_bready,
  input  logic [HostIdW-1:0]   s_axi_arid,
  input  logic [AddrW-1:0]     s_axi_araddr,
  input  logic [7:0]           s_axi_arlen,
  input  logic [2:0]           s_axi_arsize,
  input  logic [1:0]           s_axi_arburst,
  input  logic                 s_axi_arvalid,
  output logic                 s_axi_arready,
  output logic [HostIdW-1:0]   s_axi_rid,
  output logic [HostDataW-1:0] s_axi_rdata,
  output logic [1:0]           s_axi_rresp,
  output logic                 s_axi_rlast,
  output logic                 s_axi_rvalid,
  input  logic                 s_axi_rready,

  // vault axi4 masters
  output logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_awid,
  output logic [NumPorts-1:0][AddrW-1:0]      m_axi_awaddr,
  output logic [NumPorts-1:0][7:0]            m_axi_awlen,
  output logic [NumPorts-1:0][2:0]            m_axi_awsize,
  output logic [NumPorts-1:0][1:0]            m_axi_awburst,
  output logic [NumPorts-1:0]                 m_axi_awvalid,
  input  logic [NumPorts-1:0]                 m_axi_awready,
  output logic [NumPorts-1:0][VaultDataW-1:0] m_axi_wdata,
  output logic [NumPorts-1:0][VaultStrbW-1:0] m_axi_wstrb,
  output logic [NumPorts-1:0]                 m_axi_wlast,
  output logic [NumPorts-1:0]                 m_axi_wvalid,
  input  logic [NumPorts-1:0]                 m_axi_wready,
  input  logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_bid,
  input  logic [NumPorts-1:0][1:0]            m_axi_bresp,
  input  logic [NumPorts-1:0]                 m_axi_bvalid,
  output logic [NumPorts-1:0]                 m_axi_bready,
  output logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_arid,
  output logic [NumPorts-1:0][AddrW-1:0]      m_axi_araddr,
  output logic [NumPorts-1:0][7:0]            m_axi_arlen,
  output logic [NumPorts-1:0][2:0]            m_axi_arsize,
  output logic [NumPorts-1:0][1:0]            m_axi_arburst,
  output logic [NumPorts-1:0]                 m_axi_arvalid,
  input  logic [NumPorts-1:0]                 m_axi_arready,
  input  logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_rid,
  input  logic [NumPorts-1:0][VaultDataW-1:0] m_axi_rdata,
  input  logic [NumPorts-1:0][1:0]            m_axi_rresp,
  input  logic [NumPorts-1:0]                 m_axi_rlast,
  input  logic [NumPorts-1:0]                 m_axi_rvalid,
  output logic [NumPorts-1:0]                 m_axi_rready,

  // apb4 configuration slave
  input  logic [ApbAddrW-1:0] paddr,
  input  logic                psel,
  input  logic                penable,
  input  logic                pwrite,
  input  logic [ApbDataW-1:0] pwdata,
  input  logic [3:0]          pstrb,
  output logic                pready,
  output logic [ApbDataW-1:0] prdata,
  output logic                pslverr,

  output logic irq_o
);

  // host channels
  host_ax_t host_aw;
  host_w_t host_w;
  host_b_t host_b;
  host_ax_t host_ar;
  host_r_t host_r;

  assign host_aw = '{
    id: s_axi_awid,
    addr: s_axi_awaddr,
    len: s_axi_awlen,
    size: s_axi_awsize,
    burst: s_axi_awburst
  };
  assign host_w = '{data: s_axi_wdata, strb: s_axi_wstrb, last: s_axi_wlast};
  assign host_ar = '{
    id: s_axi_arid,
    addr: s_axi_araddr,
    len: s_axi_arlen,
    size: s_axi_arsize,
    burst: s_axi_arburst
  };
  assign s_axi_bid = host_b.id;
  assign s_axi_bresp = host_b.resp;
  assign s_axi_rid = host_r.id;
  assign s_axi_rdata = host_r.data;
  assign s_axi_rresp = host_r.resp;
  assign s_axi_rlast = host_r.last;

  // host port to sequencer
  logic host_seq_desc_valid;
  descriptor_t host_seq_desc;
  logic seq_host_desc_ready;
  logic host_seq_desc_open;
  logic regs_host_desc_hold;

  // host port to vault ports
  logic [NumPorts-1:0] host_vp_ar_valid;
  piece_req_t [NumPorts-1:0] host_vp_ar;
  logic [NumPorts-1:0] vp_host_ar_ready;
  logic [NumPorts-1:0] vp_host_r_valid;
  piece_rdata_t [NumPorts-1:0] vp_host_r;
  logic [NumPorts-1:0] host_vp_r_ready;
  logic [NumPorts-1:0] host_vp_aw_valid;
  piece_req_t [NumPorts-1:0] host_vp_aw;
  logic [NumPorts-1:0] vp_host_aw_ready;
  logic [NumPorts-1:0] host_vp_w_valid;
  vault_w_t [NumPorts-1:0] host_vp_w;
  logic [NumPorts-1:0] vp_host_w_ready;
  logic [NumPorts-1:0] vp_host_b_valid;
  piece_wrsp_t [NumPorts-1:0] vp_host_b;

  // registers to sequencer
  region_t [NumRegions-1:0] regs_seq_regions;
  logic [NumCtx-1:0] regs_seq_ctx_enable;
  sector_addr_t regs_seq_ring_base;
  logic [4:0] regs_seq_ring_size_log2;
  logic [31:0] regs_seq_ring_consumer;
  logic regs_seq_halt_clear;
  logic [31:0] seq_regs_ring_producer;
  logic seq_regs_halted;
  logic seq_regs_busy;
  logic seq_regs_unchecked;
  logic [CmdPtrW-1:0] seq_regs_free_entries;
  logic seq_regs_ring_wait;
  logic seq_regs_record_posted;
  logic seq_regs_fault_taken;
  logic seq_regs_cancelled;
  logic seq_regs_write_error;

  // command table
  cmd_info_t [QueueDepth-1:0] seq_cmd_table;
  cmd_ptr_t seq_head_ptr;
  cmd_ptr_t seq_tail_ptr;
  cmd_ptr_t seq_release_ptr;
  logic [QueueDepth-1:0] seq_data_complete;
  logic [QueueDepth-1:0] seq_src_wait;
  src_producer_t [QueueDepth-1:0][1:0] seq_src_producer;
  logic [NumPorts-1:0] fetch_opbuf_link_valid;
  slot_link_t [NumPorts-1:0] fetch_opbuf_link;
  logic [NumPorts-1:0] opbuf_fetch_link_done;
  logic [NumPorts-1:0] opbuf_fetch_link_ok;
  logic [QueueDepth-1:0] host_seq_wait;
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

  // records
  logic [NumPorts-1:0] seq_vp_rec_valid;
  record_req_t seq_vp_rec;
  logic [NumPorts-1:0] vp_seq_rec_ready;
  logic [NumPorts-1:0] vp_seq_rec_done_valid;
  record_rsp_t [NumPorts-1:0] vp_seq_rec_done;

  // fetch
  logic [NumPorts-1:0] fetch_vp_ar_valid;
  engine_rreq_t [NumPorts-1:0] fetch_vp_ar;
  logic [NumPorts-1:0] vp_fetch_ar_ready;
  logic [NumPorts-1:0] vp_fetch_r_valid;
  engine_rdata_t [NumPorts-1:0] vp_fetch_r;
  logic [NumPorts-1:0] fetch_opbuf_alloc_valid;
  slot_alloc_t [NumPorts-1:0] fetch_opbuf_alloc;
  logic [NumPorts-1:0] opbuf_fetch_alloc_ready;
  slot_idx_t [NumPorts-1:0] opbuf_fetch_alloc_slot;
  logic [NumPorts-1:0] fetch_opbuf_fill_valid;
  slot_fill_t [NumPorts-1:0] fetch_opbuf_fill;
  logic [NumPorts-1:0] opbuf_fetch_fill_ready;
  logic [NumPorts-1:0] fetch_vp_r_ready;
  tag_limit_t regs_fetch_tag_limit;

  // lanes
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

  // writeback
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

  // activity
  logic host_regs_refused;
  logic host_regs_held;
  logic host_regs_hold_event;
  logic fetch_regs_tag_stall;
  logic fetch_regs_slot_stall;
  logic lanes_regs_active;
  logic lanes_regs_operand_wait;
  logic wb_regs_stall;

  mpim_host_port #(
    .NumPorts(NumPorts),
    .ApertureBase(ApertureBase),
    .ReturnGranules(HostReturnGranules),
    .QueueDepth(QueueDepth)
  ) u_host_port (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .host_aw_i(host_aw),
    .host_aw_valid_i(s_axi_awvalid),
    .host_aw_ready_o(s_axi_awready),
    .host_w_i(host_w),
    .host_w_valid_i(s_axi_wvalid),
    .host_w_ready_o(s_axi_wready),
    .host_b_o(host_b),
    .host_b_valid_o(s_axi_bvalid),
    .host_b_ready_i(s_axi_bready),
    .host_ar_i(host_ar),
    .host_ar_valid_i(s_axi_arvalid),
    .host_ar_ready_o(s_axi_arready),
    .host_r_o(host_r),
    .host_r_valid_o(s_axi_rvalid),
    .host_r_ready_i(s_axi_rready),
    .host_seq_desc_valid_o(host_seq_desc_valid),
    .host_seq_desc_o(host_seq_desc),
    .seq_host_desc_ready_i(seq_host_desc_ready),
    .host_seq_desc_open_o(host_seq_desc_open),
    .regs_host_desc_hold_i(regs_host_desc_hold),
    .host_vp_ar_valid_o(host_vp_ar_valid),
    .host_vp_ar_o(host_vp_ar),
    .vp_host_ar_ready_i(vp_host_ar_ready),
    .vp_host_r_valid_i(vp_host_r_valid),
    .vp_host_r_i(vp_host_r),
    .host_vp_r_ready_o(host_vp_r_ready),
    .host_vp_aw_valid_o(host_vp_aw_valid),
    .host_vp_aw_o(host_vp_aw),
    .vp_host_aw_ready_i(vp_host_aw_ready),
    .host_vp_w_valid_o(host_vp_w_valid),
    .host_vp_w_o(host_vp_w),
    .vp_host_w_ready_i(vp_host_w_ready),
    .vp_host_b_valid_i(vp_host_b_valid),
    .vp_host_b_i(vp_host_b),
    .host_regs_refused_o(host_regs_refused),
    .host_regs_held_o(host_regs_held),
    .seq_cmd_table_i(seq_cmd_table),
    .seq_head_ptr_i(seq_head_ptr),
    .seq_tail_ptr_i(seq_tail_ptr),
    .seq_data_complete_i(seq_data_complete),
    .fetch_seq_src_done_i(fetch_seq_src_done),
    .host_regs_hold_event_o(host_regs_hold_event),
    .host_seq_wait_o(host_seq_wait)
  );

  mpim_sequencer #(
    .NumPorts(NumPorts),
    .QueueDepth(QueueDepth),
    .FpEnable(FpEnable)
  ) u_sequencer (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .host_seq_desc_valid_i(host_seq_desc_valid),
    .host_seq_desc_i(host_seq_desc),
    .seq_host_desc_ready_o(seq_host_desc_ready),
    .host_seq_desc_open_i(host_seq_desc_open),
    .regs_seq_regions_i(regs_seq_regions),
    .regs_seq_ctx_enable_i(regs_seq_ctx_enable),
    .regs_seq_ring_base_i(regs_seq_ring_base),
    .regs_seq_ring_size_log2_i(regs_seq_ring_size_log2),
    .regs_seq_ring_consumer_i(regs_seq_ring_consumer),
    .regs_seq_halt_clear_i(regs_seq_halt_clear),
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
    .host_seq_wait_i(host_seq_wait)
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
    .regs_fetch_tag_limit_i(regs_fetch_tag_limit),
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

  mpim_lanes #(
    .NumPorts(NumPorts),
    .QueueDepth(QueueDepth),
    .FpEnable(FpEnable)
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
    .NumPorts(NumPorts),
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

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    vault_ax_t vault_aw;
    vault_w_t vault_w;
    vault_b_t vault_b;
    vault_ax_t vault_ar;
    vault_r_t vault_r;

    assign m_axi_awid[port] = vault_aw.id;
    assign m_axi_awaddr[port] = vault_aw.addr;
    assign m_axi_awlen[port] = vault_aw.len;
    assign m_axi_awsize[port] = vault_aw.size;
    assign m_axi_awburst[port] = vault_aw.burst;
    assign m_axi_wdata[port] = vault_w.data;
    assign m_axi_wstrb[port] = vault_w.strb;
    assign m_axi_wlast[port] = vault_w.last;
    assign vault_b = '{id: m_axi_bid[port], resp: m_axi_bresp[port]};
    assign m_axi_arid[port] = vault_ar.id;
    assign m_axi_araddr[port] = vault_ar.addr;
    assign m_axi_arlen[port] = vault_ar.len;
    assign m_axi_arsize[port] = vault_ar.size;
    assign m_axi_arburst[port] = vault_ar.burst;
    assign vault_r = '{
      id: m_axi_rid[port],
      data: m_axi_rdata[port],
      resp: m_axi_rresp[port],
      last: m_axi_rlast[port]
    };

    mpim_vault_port #(
      .EngineReadTags(EngineReadTags)
    ) u_vault_port (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .vault_aw_o(vault_aw),
      .vault_aw_valid_o(m_axi_awvalid[port]),
      .vault_aw_ready_i(m_axi_awready[port]),
      .vault_w_o(vault_w),
      .vault_w_valid_o(m_axi_wvalid[port]),
      .vault_w_ready_i(m_axi_wready[port]),
      .vault_b_i(vault_b),
      .vault_b_valid_i(m_axi_bvalid[port]),
      .vault_b_ready_o(m_axi_bready[port]),
      .vault_ar_o(vault_ar),
      .vault_ar_valid_o(m_axi_arvalid[port]),
      .vault_ar_ready_i(m_axi_arready[port]),
      .vault_r_i(vault_r),
      .vault_r_valid_i(m_axi_rvalid[port]),
      .vault_r_ready_o(m_axi_rready[port]),
      .host_vp_ar_valid_i(host_vp_ar_valid[port]),
      .host_vp_ar_i(host_vp_ar[port]),
      .vp_host_ar_ready_o(vp_host_ar_ready[port]),
      .vp_host_r_valid_o(vp_host_r_valid[port]),
      .vp_host_r_o(vp_host_r[port]),
      .host_vp_r_ready_i(host_vp_r_ready[port]),
      .host_vp_aw_valid_i(host_vp_aw_valid[port]),
      .host_vp_aw_i(host_vp_aw[port]),
      .vp_host_aw_ready_o(vp_host_aw_ready[port]),
      .host_vp_w_valid_i(host_vp_w_valid[port]),
      .host_vp_w_i(host_vp_w[port]),
      .vp_host_w_ready_o(vp_host_w_ready[port]),
      .vp_host_b_valid_o(vp_host_b_valid[port]),
      .vp_host_b_o(vp_host_b[port]),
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
  end

  mpim_regs #(
    .NumPorts(NumPorts),
    .QueueDepth(QueueDepth),
    .FpEnable(FpEnable),
    .EngineReadTags(EngineReadTags)
  ) u_regs (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .apb_paddr_i(paddr),
    .apb_psel_i(psel),
    .apb_penable_i(penable),
    .apb_pwrite_i(pwrite),
    .apb_pwdata_i(pwdata),
    .apb_pstrb_i(pstrb),
    .apb_pready_o(pready),
    .apb_prdata_o(prdata),
    .apb_pslverr_o(pslverr),
    .regs_seq_regions_o(regs_seq_regions),
    .regs_seq_ctx_enable_o(regs_seq_ctx_enable),
    .regs_seq_ring_base_o(regs_seq_ring_base),
    .regs_seq_ring_size_log2_o(regs_seq_ring_size_log2),
    .regs_seq_ring_consumer_o(regs_seq_ring_consumer),
    .regs_seq_halt_clear_o(regs_seq_halt_clear),
    .regs_host_desc_hold_o(regs_host_desc_hold),
    .seq_regs_ring_producer_i(seq_regs_ring_producer),
    .seq_regs_halted_i(seq_regs_halted),
    .seq_regs_busy_i(seq_regs_busy),
    .seq_regs_unchecked_i(seq_regs_unchecked),
    .seq_regs_free_entries_i(seq_regs_free_entries),
    .seq_regs_ring_wait_i(seq_regs_ring_wait),
    .seq_regs_record_posted_i(seq_regs_record_posted),
    .seq_regs_fault_taken_i(seq_regs_fault_taken),
    .seq_regs_cancelled_i(seq_regs_cancelled),
    .seq_regs_write_error_i(seq_regs_write_error),
    .host_regs_refused_i(host_regs_refused),
    .host_regs_held_i(host_regs_held),
    .fetch_regs_tag_stall_i(fetch_regs_tag_stall),
    .fetch_regs_slot_stall_i(fetch_regs_slot_stall),
    .lanes_regs_active_i(lanes_regs_active),
    .lanes_regs_operand_wait_i(lanes_regs_operand_wait),
    .wb_regs_stall_i(wb_regs_stall),
    .irq_o(irq_o),
    .regs_fetch_tag_limit_o(regs_fetch_tag_limit),
    .host_regs_hold_event_i(host_regs_hold_event)
  );

endmodule
