module mpim_host_port
  import mpim_pkg::*;
  import mpim_host_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter logic [AddrW-1:0] ApertureBase = DefApertureBase,
  parameter int unsigned ReturnGranules = DefHostReturnGranules,
  parameter int unsigned ReadBursts = 128,
  parameter int unsigned WriteBursts = 16,
  parameter int unsigned WriteBufferBeats = 8,
  parameter int unsigned QueueDepth = DefQueueDepth
) (
  input logic clk_i,
  input logic rst_ni,

  // host axi slave
  input  host_ax_t host_aw_i,
  input  logic     host_aw_valid_i,
  output logic     host_aw_ready_o,
  input  host_w_t  host_w_i,
  input  logic     host_w_valid_i,
  output logic     host_w_ready_o,
  output host_b_t  host_b_o,
  output logic     host_b_valid_o,
  input  logic     host_b_ready_i,
  input  host_ax_t host_ar_i,
  input  logic     host_ar_valid_i,
  output logic     host_ar_ready_o,
  output host_r_t  host_r_o,
  output logic     host_r_valid_o,
  input  logic     host_r_ready_i,

  // descriptors to the sequencer
  output logic        host_seq_desc_valid_o,
  output descriptor_t host_seq_desc_o,
  input  logic        seq_host_desc_ready_i,
  output logic        host_seq_desc_open_o,
  input  logic        regs_host_desc_hold_i,

  // sector pieces to the vault ports
  output logic         [NumPorts-1:0] host_vp_ar_valid_o,
  output piece_req_t   [NumPorts-1:0] host_vp_ar_o,
  input  logic         [NumPorts-1:0] vp_host_ar_ready_i,
  input  logic         [NumPorts-1:0] vp_host_r_valid_i,
  input  piece_rdata_t [NumPorts-1:0] vp_host_r_i,
  output logic         [NumPorts-1:0] host_vp_r_ready_o,
  output logic         [NumPorts-1:0] host_vp_aw_valid_o,
  output piece_req_t   [NumPorts-1:0] host_vp_aw_o,
  input  logic         [NumPorts-1:0] vp_host_aw_ready_i,
  output logic         [NumPorts-1:0] host_vp_w_valid_o,
  output vault_w_t     [NumPorts-1:0] host_vp_w_o,
  input  logic         [NumPorts-1:0] vp_host_w_ready_i,
  input  logic         [NumPorts-1:0] vp_host_b_valid_i,
  input  piece_wrsp_t  [NumPorts-1:0] vp_host_b_i,

  // activity for the counters
  output logic host_regs_refused_o,
  output logic host_regs_held_o,

  // command table for the hazard filter
  input  cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
  input  cmd_ptr_t                   seq_head_ptr_i,
  input  cmd_ptr_t                   seq_tail_ptr_i,
  input  logic      [QueueDepth-1:0] seq_data_complete_i,
  input  logic      [QueueDepth-1:0] fetch_seq_src_done_i,
  output logic                       host_regs_hold_event_o,
  output logic      [QueueDepth-1:0] host_seq_wait_o
);
  localparam int unsigned GranW = $clog2(ReturnGranules);
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned WriteIdxW = $clog2(WriteBursts);
  localparam int unsigned ReadIdxW = $clog2(ReadBursts);
  localparam int unsigned EventCountW = 3;

  // piece ids carry a return granule or a write entry
  if ((ReturnGranules > (1 << HostPieceW)) || (WriteBursts > (1 << HostPieceW)) ||
      (ReturnGranules < 8) || ((ReturnGranules & (ReturnGranules - 1)) != 0) ||
      (ReadBursts < 2) || (WriteBursts < 2)) begin : g_bad_sizes
    $error("unsupported ReturnGranules, ReadBursts or WriteBursts");
  end

  // hazard filter state
  logic [QueueDepth-1:0] cmd_occupied;
  logic [QueueDepth-1:0] cmd_dst_live;
  logic [QueueDepth-1:0] cmd_src_live;
  logic [ReadBursts-1:0] read_active;
  logic [WriteBursts-1:0] write_active;
  logic [$clog2(QueueDepth)-1:0] desc_entry;
  logic [QueueDepth-1:0] desc_entry_mask;
  logic desc_accept;
  logic desc_resolve;
  logic [3:0] desc_pending_valid;
  sector_addr_t [3:0] desc_pending_first;
  sector_addr_t [3:0] desc_pending_last;
  logic [ReadBursts-1:0] desc_reads;
  logic [WriteBursts-1:0] desc_writes;

  // read path
  logic read_accept;
  logic read_accept_pass;
  logic [3:0] read_accept_first;
  logic [3:0] read_accept_last;
  logic read_burst_free;
  logic [ReadIdxW-1:0] read_burst_idx;
  logic read_release;
  logic [ReadIdxW-1:0] read_release_idx;
  page_t read_check_page;
  logic [3:0] read_check_first;
  logic [3:0] read_check_last;
  logic [QueueDepth-1:0] read_check_cmds;
  logic [WriteBursts-1:0] read_check_writes;
  logic [QueueDepth-1:0] racc_wait_dst;
  logic [WriteBursts-1:0] racc_wait_write;
  logic [ReadIdxW-1:0] read_held_burst;
  page_t read_held_page;
  logic [3:0] read_held_first;
  logic [GranW-1:0] ring_head;
  logic [3:0] ring_room;
  logic ring_reserve;
  logic [2:0] ring_reserve_count;
  logic [ReadBursts-1:0] read_issue_ready;
  logic read_issue;
  logic [GranW-1:0] read_issue_gran;
  logic read_issue_first;
  logic read_issue_last;
  logic [ReadIdxW-1:0] read_issue_burst;
  logic read_hold_new;
  logic read_held;

  // write path
  logic write_accept;
  logic [WriteIdxW-1:0] write_accept_idx;
  logic [3:0] write_accept_first;
  logic [3:0] write_accept_last;
  logic [WriteBursts-1:0] write_acked;
  page_t write_check_page;
  logic [3:0] write_check_first;
  logic [3:0] write_check_last;
  logic [ReadBursts-1:0] write_check_reads;
  logic [WriteBursts-1:0] write_check_writes;
  logic [QueueDepth-1:0] wacc_wait_dst;
  logic [QueueDepth-1:0] wacc_wait_src;
  logic [ReadBursts-1:0] wacc_wait_read;
  logic [WriteBursts-1:0] wacc_wait_write;
  logic write_hold_new;
  logic write_held;

  // activity
  logic [EventCountW-1:0] hold_events_q;
  logic held_q;

  assign desc_entry_mask = host_seq_desc_valid_o ? (QueueDepth'(1) << desc_entry) : '0;

  mpim_host_read #(
    .NumPorts(NumPorts),
    .ApertureBase(ApertureBase),
    .ReturnGranules(ReturnGranules),
    .ReadBursts(ReadBursts),
    .WriteBursts(WriteBursts),
    .QueueDepth(QueueDepth)
  ) u_read (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .host_ar_i(host_ar_i),
    .host_ar_valid_i(host_ar_valid_i),
    .host_ar_ready_o(host_ar_ready_o),
    .burst_free_i(read_burst_free),
    .burst_idx_i(read_burst_idx),
    .accept_o(read_accept),
    .accept_pass_o(read_accept_pass),
    .accept_first_o(read_accept_first),
    .accept_last_o(read_accept_last),
    .desc_accept_i(desc_accept),
    .desc_resolve_i(desc_resolve),
    .desc_pending_valid_i(desc_pending_valid),
    .desc_pending_first_i(desc_pending_first),
    .desc_pending_last_i(desc_pending_last),
    .desc_entry_mask_i(desc_entry_mask),
    .write_new_i(write_accept ? (WriteBursts'(1) << write_accept_idx) : '0),
    .cmd_occupied_i(cmd_occupied),
    .cmd_dst_live_i(cmd_dst_live),
    .write_active_i(write_active),
    .check_page_o(read_check_page),
    .check_first_o(read_check_first),
    .check_last_o(read_check_last),
    .check_cmds_o(read_check_cmds),
    .check_writes_o(read_check_writes),
    .wait_dst_i(racc_wait_dst),
    .wait_write_i(racc_wait_write),
    .held_burst_o(read_held_burst),
    .held_page_i(read_held_page),
    .held_first_i(read_held_first),
    .ring_head_i(ring_head),
    .ring_room_i(ring_room),
    .reserve_o(ring_reserve),
    .reserve_count_o(ring_reserve_count),
    .issue_ready_i(read_issue_ready),
    .issue_o(read_issue),
    .issue_gran_o(read_issue_gran),
    .issue_first_o(read_issue_first),
    .issue_last_o(read_issue_last),
    .issue_burst_o(read_issue_burst),
    .host_vp_ar_valid_o(host_vp_ar_valid_o),
    .host_vp_ar_o(host_vp_ar_o),
    .vp_host_ar_ready_i(vp_host_ar_ready_i),
    .hold_new_o(read_hold_new),
    .held_o(read_held)
  );

  // read return
  mpim_host_rbuf #(
    .NumPorts(NumPorts),
    .Granules(ReturnGranules),
    .Bursts(ReadBursts)
  ) u_rbuf (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ring_head_o(ring_head),
    .ring_room_o(ring_room),
    .reserve_i(ring_reserve),
    .reserve_count_i(ring_reserve_count),
    .issue_i(read_issue),
    .issue_gran_i(read_issue_gran),
    .issue_first_i(read_issue_first),
    .issue_last_i(read_issue_last),
    .issue_burst_i(read_issue_burst),
    .burst_free_o(read_burst_free),
    .burst_alloc_idx_o(read_burst_idx),
    .burst_alloc_i(read_accept),
    .burst_id_i(host_ar_i.id),
    .burst_err_i(!read_accept_pass),
    .burst_beats_m1_i(host_ar_i.len),
    .burst_addr_i(host_ar_i.addr[PortW+7:6]),
    .issue_ready_o(read_issue_ready),
    .burst_release_o(read_release),
    .burst_release_idx_o(read_release_idx),
    .vp_host_r_valid_i(vp_host_r_valid_i),
    .vp_host_r_i(vp_host_r_i),
    .host_vp_r_ready_o(host_vp_r_ready_o),
    .host_r_o(host_r_o),
    .host_r_valid_o(host_r_valid_o),
    .host_r_ready_i(host_r_ready_i)
  );

  mpim_host_write #(
    .NumPorts(NumPorts),
    .ApertureBase(ApertureBase),
    .ReadBursts(ReadBursts),
    .WriteBursts(WriteBursts),
    .WriteBufferBeats(WriteBufferBeats),
    .QueueDepth(QueueDepth)
  ) u_write (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .host_aw_i(host_aw_i),
    .host_aw_valid_i(host_aw_valid_i),
    .host_aw_ready_o(host_aw_ready_o),
    .host_w_i(host_w_i),
    .host_w_valid_i(host_w_valid_i),
    .host_w_ready_o(host_w_ready_o),
    .host_b_o(host_b_o),
    .host_b_valid_o(host_b_valid_o),
    .host_b_ready_i(host_b_ready_i),
    .host_seq_desc_valid_o(host_seq_desc_valid_o),
    .host_seq_desc_o(host_seq_desc_o),
    .seq_host_desc_ready_i(seq_host_desc_ready_i),
    .desc_accept_o(desc_accept),
    .desc_hold_i(regs_host_desc_hold_i),
    .desc_open_o(host_seq_desc_open_o),
    .desc_resolve_o(desc_resolve),
    .desc_pending_valid_o(desc_pending_valid),
    .desc_pending_first_o(desc_pending_first),
    .desc_pending_last_o(desc_pending_last),
    .desc_reads_o(desc_reads),
    .desc_writes_o(desc_writes),
    .accept_o(write_accept),
    .accept_idx_o(write_accept_idx),
    .accept_first_o(write_accept_first),
    .accept_last_o(write_accept_last),
    .acked_o(write_acked),
    .cmd_dst_live_i(cmd_dst_live),
    .cmd_src_live_i(cmd_src_live),
    .read_active_i(read_active),
    .write_active_i(write_active),
    .check_page_o(write_check_page),
    .check_first_o(write_check_first),
    .check_last_o(write_check_last),
    .check_reads_o(write_check_reads),
    .check_writes_o(write_check_writes),
    .wait_dst_i(wacc_wait_dst),
    .wait_src_i(wacc_wait_src),
    .wait_read_i(wacc_wait_read),
    .wait_write_i(wacc_wait_write),
    .host_vp_aw_valid_o(host_vp_aw_valid_o),
    .host_vp_aw_o(host_vp_aw_o),
    .vp_host_aw_ready_i(vp_host_aw_ready_i),
    .host_vp_w_valid_o(host_vp_w_valid_o),
    .host_vp_w_o(host_vp_w_o),
    .vp_host_w_ready_i(vp_host_w_ready_i),
    .vp_host_b_valid_i(vp_host_b_valid_i),
    .vp_host_b_i(vp_host_b_i),
    .refused_o(host_regs_refused_o),
    .hold_new_o(write_hold_new),
    .held_o(write_held)
  );

  // hold activity, one event per access that has to wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_events_q <= '0;
      held_q <= 1'b0;
    end else begin
      hold_events_q <= hold_events_q + EventCountW'(read_hold_new) + EventCountW'(write_hold_new) -
          EventCountW'(hold_events_q != '0);
      held_q <= read_held || write_held;
    end
  end

  assign host_regs_hold_event_o = hold_events_q != '0;
  assign host_regs_held_o = held_q;

  // command table, host ranges and the compares of both accept heads
  mpim_host_hazard #(
    .QueueDepth (QueueDepth),
    .ReadBursts (ReadBursts),
    .WriteBursts(WriteBursts)
  ) u_hazard (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seq_cmd_table_i(seq_cmd_table_i),
    .seq_head_ptr_i(seq_head_ptr_i),
    .seq_tail_ptr_i(seq_tail_ptr_i),
    .seq_data_complete_i(seq_data_complete_i),
    .fetch_seq_src_done_i(fetch_seq_src_done_i),
    .desc_take_i(host_seq_desc_valid_o),
    .desc_i(host_seq_desc_o),
    .desc_reads_i(desc_reads),
    .desc_writes_i(desc_writes),
    .desc_entry_o(desc_entry),
    .cmd_occupied_o(cmd_occupied),
    .cmd_dst_live_o(cmd_dst_live),
    .cmd_src_live_o(cmd_src_live),
    .read_alloc_i(read_accept && read_accept_pass),
    .read_alloc_idx_i(read_burst_idx),
    .read_alloc_page_i(page_t'(host_ar_i.addr[AddrW-1:12])),
    .read_alloc_first_i(read_accept_first),
    .read_alloc_last_i(read_accept_last),
    .read_release_i(read_release),
    .read_release_idx_i(read_release_idx),
    .write_alloc_i(write_accept),
    .write_alloc_idx_i(write_accept_idx),
    .write_alloc_page_i(page_t'(host_aw_i.addr[AddrW-1:12])),
    .write_alloc_first_i(write_accept_first),
    .write_alloc_last_i(write_accept_last),
    .write_acked_i(write_acked),
    .read_active_o(read_active),
    .write_active_o(write_active),
    .read_check_page_i(read_check_page),
    .read_check_first_i(read_check_first),
    .read_check_last_i(read_check_last),
    .read_check_cmds_i(read_check_cmds),
    .read_check_writes_i(read_check_writes),
    .read_wait_dst_o(racc_wait_dst),
    .read_wait_write_o(racc_wait_write),
    .read_held_idx_i(read_held_burst),
    .read_held_page_o(read_held_page),
    .read_held_first_o(read_held_first),
    .write_check_page_i(write_check_page),
    .write_check_first_i(write_check_first),
    .write_check_last_i(write_check_last),
    .write_check_reads_i(write_check_reads),
    .write_check_writes_i(write_check_writes),
    .write_wait_dst_o(wacc_wait_dst),
    .write_wait_src_o(wacc_wait_src),
    .write_wait_read_o(wacc_wait_read),
    .write_wait_write_o(wacc_wait_write),
    .host_seq_wait_o(host_seq_wait_o)
  );

endmodule
