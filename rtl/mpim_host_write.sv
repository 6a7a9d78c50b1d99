module mpim_host_write
  import mpim_pkg::*;
  import mpim_host_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter logic [AddrW-1:0] ApertureBase = DefApertureBase,
  parameter int unsigned ReadBursts = 32,
  parameter int unsigned WriteBursts = 16,
  parameter int unsigned WriteBufferBeats = 8,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned HoldPieces = 4,
  parameter int unsigned HoldPieceBeats = 4,
  localparam int unsigned WriteIdxW = $clog2(WriteBursts)
) (
  input logic clk_i,
  input logic rst_ni,

  // host aw, w and b
  input  host_ax_t host_aw_i,
  input  logic     host_aw_valid_i,
  output logic     host_aw_ready_o,
  input  host_w_t  host_w_i,
  input  logic     host_w_valid_i,
  output logic     host_w_ready_o,
  output host_b_t  host_b_o,
  output logic     host_b_valid_o,
  input  logic     host_b_ready_i,

  // descriptors to the sequencer
  output logic        host_seq_desc_valid_o,
  output descriptor_t host_seq_desc_o,
  input  logic        seq_host_desc_ready_i,
  output logic        desc_accept_o,
  input  logic        desc_hold_i,
  output logic        desc_open_o,
  output logic        desc_resolve_o,
  output logic [ ReadBursts-1:0] desc_reads_o,
  output logic [WriteBursts-1:0] desc_writes_o,
  output logic         [3:0]     desc_pending_valid_o,
  output sector_addr_t [3:0]     desc_pending_first_o,
  output sector_addr_t [3:0]     desc_pending_last_o,

  // accepted pass-through write, for the host ranges
  output logic                 accept_o,
  output logic [WriteIdxW-1:0] accept_idx_o,
  output logic [          3:0] accept_first_o,
  output logic [          3:0] accept_last_o,
  output logic [WriteBursts-1:0] acked_o,

  // hazard check of the accept head
  input  logic [ QueueDepth-1:0] cmd_dst_live_i,
  input  logic [ QueueDepth-1:0] cmd_src_live_i,
  input  logic [ ReadBursts-1:0] read_active_i,
  input  logic [WriteBursts-1:0] write_active_i,
  output page_t                  check_page_o,
  output logic [            3:0] check_first_o,
  output logic [            3:0] check_last_o,
  output logic [ ReadBursts-1:0] check_reads_o,
  output logic [WriteBursts-1:0] check_writes_o,
  input  logic [ QueueDepth-1:0] wait_dst_i,
  input  logic [ QueueDepth-1:0] wait_src_i,
  input  logic [ ReadBursts-1:0] wait_read_i,
  input  logic [WriteBursts-1:0] wait_write_i,

  // sector pieces to the vault ports
  output logic        [NumPorts-1:0] host_vp_aw_valid_o,
  output piece_req_t  [NumPorts-1:0] host_vp_aw_o,
  input  logic        [NumPorts-1:0] vp_host_aw_ready_i,
  output logic        [NumPorts-1:0] host_vp_w_valid_o,
  output vault_w_t    [NumPorts-1:0] host_vp_w_o,
  input  logic        [NumPorts-1:0] vp_host_w_ready_i,
  input  logic        [NumPorts-1:0] vp_host_b_valid_i,
  input  piece_wrsp_t [NumPorts-1:0] vp_host_b_i,

  // activity
  output logic refused_o,
  output logic hold_new_o,
  output logic held_o
);

  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned WriteMaskW = ReadBursts + WriteBursts;
  localparam int unsigned WriteBufCountW = $clog2(WriteBufferBeats + 1);
  localparam int unsigned HoldIdxW = (HoldPieces > 1) ? $clog2(HoldPieces) : 1;
  localparam int unsigned HoldBeatW = $clog2(HoldPieceBeats);

  typedef logic [WriteIdxW-1:0] write_idx_t;

  // write accept, the first w beat comes with its aw
  logic aw_take;
  write_kind_e aw_kind;
  logic wacc_valid;
  write_kind_e wacc_kind;
  write_idx_t wacc_entry;
  beat_addr_t wacc_addr;
  logic [5:0] wacc_len;
  logic [3:0] wacc_first;
  logic [3:0] wacc_last;
  logic [DescW-1:0] wacc_data;
  logic [WriteMaskW-1:0] wacc_mask;
  logic wacc_pop;
  logic desc_resolve;
  logic wdone_set;
  write_idx_t wdone_entry;

  // write order and response merge
  logic write_free;
  write_idx_t write_alloc_idx;
  logic [WriteBursts-1:0][NumPorts-1:0] write_pending;

  // write issue stage, where a write with a hazard waits
  logic whaz_valid_q;
  logic whaz_blocked_q;
  logic whaz_fresh_q;
  write_kind_e whaz_kind_q;
  write_idx_t whaz_entry_q;
  logic [QueueDepth-1:0] whaz_wait_dst_q;
  logic [QueueDepth-1:0] whaz_wait_src_q;
  logic [ReadBursts-1:0] whaz_wait_read_q;
  logic [WriteBursts-1:0] whaz_wait_write_q;
  logic [ReadBursts-1:0] whaz_reads_q;
  logic [WriteBursts-1:0] whaz_writes_q;
  logic [QueueDepth-1:0] whaz_wait_dst_d;
  logic [QueueDepth-1:0] whaz_wait_src_d;
  logic [ReadBursts-1:0] whaz_wait_read_d;
  logic [WriteBursts-1:0] whaz_wait_write_d;
  beat_addr_t whaz_addr_q;
  beats_t whaz_left_q;
  logic [DescW-1:0] whaz_desc_q;
  logic [2:0] whaz_beats;
  logic [PortW-1:0] whaz_port;
  logic whaz_offer;
  logic whaz_fire;
  logic whaz_done;
  logic whaz_issued;
  logic whaz_walked;

  // pieces of a waiting write, each checked on the compares of the accept head
  logic piece_mode;
  logic piece_valid_q;
  logic piece_blocked_q;
  logic [QueueDepth-1:0] piece_wait_dst;
  logic [QueueDepth-1:0] piece_wait_src;
  logic [ReadBursts-1:0] piece_wait_read;
  logic [WriteBursts-1:0] piece_wait_write;
  logic [QueueDepth-1:0] piece_wait_dst_q;
  logic [QueueDepth-1:0] piece_wait_src_q;
  logic [ReadBursts-1:0] piece_wait_read_q;
  logic [WriteBursts-1:0] piece_wait_write_q;
  logic desc_refused;
  logic refused_q;

  // write data buffer, split in halves to stay below the flop array limit
  logic wbuf_valid;
  logic wbuf_low_pop;
  logic wbuf_high_pop;
  logic [WriteBufCountW-1:0] wbuf_low_count;

  // w streamer, one piece at a time with the next aw queued behind it
  logic stream_takes_aw;
  logic stream_wbuf_busy;
  logic stream_low_pop;
  logic stream_high_pop;
  logic [HoldIdxW-1:0] stream_hold_idx;
  logic [HoldBeatW-1:0] stream_hold_beat_idx;
  host_wbeat_t stream_hold_beat;
  logic stream_release;

  // waiting pieces parked with their data, so later accesses pass them
  logic park;
  logic park_last;
  logic park_last_q;
  logic parking_q;
  logic [WriteBursts-1:0] hold_owed;
  logic park_ready;
  logic park_fill;
  logic park_done;
  logic park_waiting;
  logic hold_offer;
  logic [WriteIdxW-1:0] hold_entry;
  beat_addr_t hold_addr;
  logic [1:0] hold_beats_m1;
  logic [PortW-1:0] hold_port;
  logic [HoldIdxW-1:0] hold_idx;
  logic hold_show;
  logic hold_fire;
  logic aw_shown_q;
  logic aw_shown_hold_q;
  logic aw_pick_hold;
  logic aw_fire;
  logic [WriteIdxW-1:0] aw_entry;
  logic [PortW-1:0] aw_port;
  logic [1:0] aw_beats_m1;
  host_wbeat_t wbuf_head;
  logic [3:0] accept_first;
  logic [3:0] accept_last;

  // write accept and data buffer
  mpim_host_write_accept #(
    .ApertureBase(ApertureBase),
    .ReadBursts(ReadBursts),
    .WriteBursts(WriteBursts),
    .WriteBufferBeats(WriteBufferBeats)
  ) u_accept (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .host_aw_i(host_aw_i),
    .host_aw_valid_i(host_aw_valid_i),
    .host_aw_ready_o(host_aw_ready_o),
    .host_w_i(host_w_i),
    .host_w_valid_i(host_w_valid_i),
    .host_w_ready_o(host_w_ready_o),
    .write_free_i(write_free),
    .write_alloc_idx_i(write_alloc_idx),
    .take_o(aw_take),
    .take_kind_o(aw_kind),
    .take_first_o(accept_first),
    .take_last_o(accept_last),
    .wdone_o(wdone_set),
    .wdone_idx_o(wdone_entry),
    .read_active_i(read_active_i),
    .write_active_i(write_active_i),
    .desc_hold_i(desc_hold_i),
    .desc_open_o(desc_open_o),
    .desc_resolve_i(desc_resolve),
    .pending_valid_o(desc_pending_valid_o),
    .pending_first_o(desc_pending_first_o),
    .pending_last_o(desc_pending_last_o),
    .head_valid_o(wacc_valid),
    .head_kind_o(wacc_kind),
    .head_entry_o(wacc_entry),
    .head_addr_o(wacc_addr),
    .head_len_o(wacc_len),
    .head_first_o(wacc_first),
    .head_last_o(wacc_last),
    .head_data_o(wacc_data),
    .head_mask_o(wacc_mask),
    .head_pop_i(wacc_pop),
    .wbuf_valid_o(wbuf_valid),
    .wbuf_head_o(wbuf_head),
    .wbuf_low_count_o(wbuf_low_count),
    .wbuf_pop_low_i(wbuf_low_pop),
    .wbuf_pop_high_i(wbuf_high_pop)
  );

  // a write is checked one cycle after a descriptor ahead of it, once that command's range is
  // known, and one cycle after a waiting write, whose pieces hold the compares until it is done
  assign wacc_pop = wacc_valid && (!whaz_valid_q || (whaz_done && !piece_mode)) && !desc_resolve;

  // hazard check, forwards in arrival order
  assign whaz_beats = piece_beats(whaz_addr_q[1:0], whaz_left_q);
  assign whaz_port = whaz_addr_q[2+:PortW];

  // aw waits until the piece's data is buffered so that its w beats leave without a gap
  assign whaz_offer = whaz_valid_q && (!whaz_blocked_q || (piece_valid_q && !piece_blocked_q)) &&
      (whaz_kind_q == WriteKindPass) &&
      !parking_q && !aw_pick_hold && stream_takes_aw &&
      (wbuf_low_count >= WriteBufCountW'(whaz_beats)) &&
      !write_pending[whaz_entry_q][whaz_port];
  assign whaz_fire = whaz_offer && vp_host_aw_ready_i[whaz_port];
  assign whaz_issued = whaz_valid_q &&
      ((whaz_kind_q != WriteKindPass) || (whaz_fire && (whaz_left_q == BeatsW'(whaz_beats))));
  assign whaz_done = whaz_issued || (park_done && park_last_q);
  assign whaz_walked = whaz_issued || (park && park_last);

  // a waiting write is walked piece by piece. Its sector is compared where the accept head
  // would be, against only what the whole write waits for, and the result is used a cycle
  // later, so a piece is never taken on the compare of the piece before it.
  assign piece_mode = whaz_valid_q && whaz_blocked_q && (whaz_kind_q == WriteKindPass);
  assign piece_wait_dst = wait_dst_i & whaz_wait_dst_d;
  assign piece_wait_src = wait_src_i & whaz_wait_src_d;
  assign piece_wait_read = wait_read_i & whaz_wait_read_d;
  assign piece_wait_write = wait_write_i & whaz_wait_write_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_valid_q <= 1'b0;
      piece_blocked_q <= 1'b0;
      piece_wait_dst_q <= '0;
      piece_wait_src_q <= '0;
      piece_wait_read_q <= '0;
      piece_wait_write_q <= '0;
    end else begin
      piece_valid_q <= piece_mode && !whaz_fire && !park;
      piece_blocked_q <= (piece_wait_dst != '0) || (piece_wait_src != '0) ||
          (piece_wait_read != '0) || (piece_wait_write != '0);
      piece_wait_dst_q <= piece_wait_dst;
      piece_wait_src_q <= piece_wait_src;
      piece_wait_read_q <= piece_wait_read;
      piece_wait_write_q <= piece_wait_write;
    end
  end

  // a piece that must wait moves to a hold entry once the data ahead of it has left the
  // buffer, so that its own data is at the head
  assign park = piece_mode && piece_valid_q && piece_blocked_q && !parking_q && park_ready &&
      !stream_wbuf_busy;
  assign park_last = whaz_left_q == BeatsW'(whaz_beats);
  assign park_fill = parking_q && wbuf_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parking_q   <= 1'b0;
      park_last_q <= 1'b0;
    end else if (park || park_done) begin
      parking_q   <= park;
      park_last_q <= park && park_last;
    end
  end

  mpim_host_write_hold #(
    .NumPorts(NumPorts),
    .ReadBursts(ReadBursts),
    .WriteBursts(WriteBursts),
    .QueueDepth(QueueDepth),
    .Entries(HoldPieces),
    .Beats(HoldPieceBeats)
  ) u_hold (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .park_ready_o(park_ready),
    .park_i(park),
    .park_entry_i(whaz_entry_q),
    .park_addr_i(whaz_addr_q),
    .park_beats_i(BeatsW'(whaz_beats)),
    .park_wait_dst_i(piece_wait_dst_q),
    .park_wait_src_i(piece_wait_src_q),
    .park_wait_read_i(piece_wait_read_q),
    .park_wait_write_i(piece_wait_write_q),
    .fill_i(park_fill),
    .fill_beat_i(wbuf_head),
    .fill_done_o(park_done),
    .cmd_dst_live_i(cmd_dst_live_i),
    .cmd_src_live_i(cmd_src_live_i),
    .read_active_i(read_active_i),
    .write_active_i(write_active_i),
    .offer_o(hold_offer),
    .offer_entry_o(hold_entry),
    .offer_addr_o(hold_addr),
    .offer_beats_m1_o(hold_beats_m1),
    .offer_port_o(hold_port),
    .offer_hold_o(hold_idx),
    .keep_i(aw_shown_q && aw_shown_hold_q),
    .fire_i(hold_fire),
    .read_hold_i(stream_hold_idx),
    .read_beat_i(stream_hold_beat_idx),
    .read_beat_o(stream_hold_beat),
    .release_i(stream_release),
    .release_hold_i(stream_hold_idx),
    .owed_o(hold_owed),
    .waiting_o(park_waiting)
  );

  // aw from a hold entry first, and a piece on show stays until taken
  assign aw_pick_hold = aw_shown_q ? aw_shown_hold_q : hold_offer;
  assign hold_show = aw_pick_hold && hold_offer && stream_takes_aw &&
      !write_pending[hold_entry][hold_port];
  assign hold_fire = hold_show && vp_host_aw_ready_i[hold_port];
  assign aw_fire = whaz_fire || hold_fire;
  assign aw_entry = aw_pick_hold ? hold_entry : whaz_entry_q;
  assign aw_port = aw_pick_hold ? hold_port : whaz_port;
  assign aw_beats_m1 = aw_pick_hold ? hold_beats_m1 : (whaz_beats[1:0] - 2'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_shown_q <= 1'b0;
      aw_shown_hold_q <= 1'b0;
    end else begin
      aw_shown_q <= (whaz_offer || hold_show) && !aw_fire;
      aw_shown_hold_q <= aw_pick_hold;
    end
  end

  // waits of the write, and the accesses ahead of a descriptor
  always_comb begin
    if (wacc_pop) begin
      if (wacc_kind == WriteKindPass) begin
        whaz_wait_dst_d   = wait_dst_i;
        whaz_wait_src_d   = wait_src_i;
        whaz_wait_read_d  = wait_read_i;
        whaz_wait_write_d = wait_write_i;
      end else begin
        whaz_wait_dst_d   = '0;
        whaz_wait_src_d   = '0;
        whaz_wait_read_d  = '0;
        whaz_wait_write_d = '0;
      end
    end else begin
      whaz_wait_dst_d   = whaz_wait_dst_q & cmd_dst_live_i;
      whaz_wait_src_d   = whaz_wait_src_q & cmd_src_live_i;
      whaz_wait_read_d  = whaz_wait_read_q & read_active_i;
      whaz_wait_write_d = whaz_wait_write_q & write_active_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whaz_valid_q <= 1'b0;
      whaz_blocked_q <= 1'b0;
      whaz_fresh_q <= 1'b0;
      whaz_wait_dst_q <= '0;
      whaz_wait_src_q <= '0;
      whaz_wait_read_q <= '0;
      whaz_wait_write_q <= '0;
      whaz_reads_q <= '0;
      whaz_writes_q <= '0;
    end else begin
      if (wacc_pop || whaz_done) begin
        whaz_valid_q <= wacc_pop;
      end
      whaz_fresh_q <= wacc_pop && (wacc_kind == WriteKindPass);
      whaz_wait_dst_q <= whaz_wait_dst_d;
      whaz_wait_src_q <= whaz_wait_src_d;
      whaz_wait_read_q <= whaz_wait_read_d;
      whaz_wait_write_q <= whaz_wait_write_d;
      whaz_blocked_q <= (whaz_wait_dst_d != '0) || (whaz_wait_src_d != '0) ||
          (whaz_wait_read_d != '0) || (whaz_wait_write_d != '0);
      if (wacc_pop) begin
        whaz_reads_q  <= wacc_mask[WriteMaskW-1:WriteBursts] & read_active_i;
        whaz_writes_q <= wacc_mask[WriteBursts-1:0] & write_active_i;
      end else begin
        whaz_reads_q  <= whaz_reads_q & read_active_i;
        whaz_writes_q <= whaz_writes_q & write_active_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wacc_pop) begin
      whaz_kind_q  <= wacc_kind;
      whaz_entry_q <= wacc_entry;
      whaz_addr_q  <= wacc_addr;
      whaz_left_q  <= BeatsW'(wacc_len) + 1'b1;
      whaz_desc_q  <= wacc_data;
    end else if (whaz_fire || park) begin
      whaz_addr_q <= next_sector(whaz_addr_q[BeatAddrW-1:2]);
      whaz_left_q <= whaz_left_q - BeatsW'(whaz_beats);
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      host_vp_aw_valid_o[port] = (whaz_offer || hold_show) && (aw_port == PortW'(port));
      host_vp_aw_o[port] = '{
          piece: HostPieceW'(aw_entry),
          addr: {aw_pick_hold ? hold_addr : whaz_addr_q, 6'd0},
          len: {aw_beats_m1, 1'b1}
      };
    end
  end

  // descriptors, dropped when the queue has no room
  assign host_seq_desc_valid_o = whaz_valid_q && (whaz_kind_q == WriteKindDesc) &&
      seq_host_desc_ready_i;
  assign host_seq_desc_o = descriptor_t'(whaz_desc_q);
  assign desc_refused = whaz_valid_q && (whaz_kind_q == WriteKindDesc) && !seq_host_desc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else begin
      refused_q <= desc_refused;
    end
  end

  assign refused_o = refused_q;


  // w streamer
  assign wbuf_low_pop = stream_low_pop || park_fill;
  assign wbuf_high_pop = stream_high_pop || park_fill;

  mpim_host_write_stream #(
    .NumPorts(NumPorts),
    .HoldPieces(HoldPieces),
    .HoldPieceBeats(HoldPieceBeats)
  ) u_stream (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .takes_aw_o(stream_takes_aw),
    .buffer_busy_o(stream_wbuf_busy),
    .aw_fire_i(aw_fire),
    .aw_port_i(aw_port),
    .aw_beats_m1_i(aw_beats_m1),
    .aw_hold_i(aw_pick_hold),
    .aw_hold_idx_i(hold_idx),
    .buffer_beat_i(wbuf_head),
    .buffer_pop_low_o(stream_low_pop),
    .buffer_pop_high_o(stream_high_pop),
    .hold_idx_o(stream_hold_idx),
    .hold_beat_o(stream_hold_beat_idx),
    .hold_beat_i(stream_hold_beat),
    .release_o(stream_release),
    .host_vp_w_valid_o(host_vp_w_valid_o),
    .host_vp_w_o(host_vp_w_o),
    .vp_host_w_ready_i(vp_host_w_ready_i)
  );

  // write bursts in acceptance order per id, with the responses of their pieces
  mpim_host_write_rsp #(
    .NumPorts(NumPorts),
    .WriteBursts(WriteBursts)
  ) u_rsp (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .free_o(write_free),
    .alloc_idx_o(write_alloc_idx),
    .alloc_i(aw_take),
    .alloc_id_i(host_aw_i.id),
    .wdone_i(wdone_set),
    .wdone_idx_i(wdone_entry),
    .aw_fire_i(aw_fire),
    .aw_idx_i(aw_entry),
    .aw_port_i(aw_port),
    .walked_i(whaz_walked),
    .error_i((whaz_valid_q && (whaz_kind_q == WriteKindError)) || desc_refused),
    .issue_idx_i(whaz_entry_q),
    .owed_i(hold_owed),
    .pending_o(write_pending),
    .acked_o(acked_o),
    .vp_host_b_valid_i(vp_host_b_valid_i),
    .vp_host_b_i(vp_host_b_i),
    .host_b_o(host_b_o),
    .host_b_valid_o(host_b_valid_o),
    .host_b_ready_i(host_b_ready_i)
  );

  // ranges and checks
  assign accept_o = aw_take && (aw_kind == WriteKindPass);
  assign accept_idx_o = write_alloc_idx;
  assign accept_first_o = accept_first;
  assign accept_last_o = accept_last;
  assign check_page_o = piece_mode ? page_t'(whaz_addr_q[BeatAddrW-1:6]) :
      page_t'(wacc_addr[BeatAddrW-1:6]);
  assign check_first_o = piece_mode ? whaz_addr_q[5:2] : wacc_first;
  assign check_last_o = piece_mode ? whaz_addr_q[5:2] : wacc_last;
  assign check_reads_o = piece_mode ? whaz_wait_read_q : wacc_mask[WriteMaskW-1:WriteBursts];
  assign check_writes_o = piece_mode ? whaz_wait_write_q : wacc_mask[WriteBursts-1:0];

  // descriptor ordering
  assign desc_accept_o = aw_take && (aw_kind == WriteKindDesc);
  assign desc_resolve = whaz_valid_q && (whaz_kind_q == WriteKindDesc);
  assign desc_resolve_o = desc_resolve;
  assign desc_reads_o = whaz_reads_q & read_active_i;
  assign desc_writes_o = whaz_writes_q & write_active_i;

  // activity
  assign hold_new_o = whaz_valid_q && whaz_fresh_q && whaz_blocked_q;
  assign held_o = (whaz_valid_q && whaz_blocked_q && !parking_q) || park_waiting;

endmodule
