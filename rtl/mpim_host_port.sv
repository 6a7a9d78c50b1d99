module mpim_host_port
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter logic [AddrW-1:0] ApertureBase = DefApertureBase,
  parameter int unsigned ReturnSlots = 32,
  parameter int unsigned ReadBursts = 32,
  parameter int unsigned WriteBursts = 16,
  parameter int unsigned WriteBufferBeats = 8,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned HoldEntries = 4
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

  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned SlotW = $clog2(ReturnSlots);
  localparam int unsigned WriteIdxW = $clog2(WriteBursts);
  localparam int unsigned ReadIdxW = $clog2(ReadBursts);
  localparam int unsigned HoldIdxW = $clog2(HoldEntries);
  localparam int unsigned BeatAddrW = AddrW - 6;
  localparam int unsigned PageW = SectorAddrW - 4;
  localparam int unsigned BeatsW = 7;
  localparam int unsigned AheadW = 2;
  localparam int unsigned ReadMaskW = QueueDepth + WriteBursts;
  localparam int unsigned WriteMaskW = ReadBursts + WriteBursts;
  localparam int unsigned MaxPieces = 4096 / SectorBytes;
  localparam int unsigned WriteBufCountW = $clog2(WriteBufferBeats + 1);
  localparam int unsigned HalfDataW = HostDataW / 2;
  localparam int unsigned HalfStrbW = HostStrbW / 2;
  localparam int unsigned EventCountW = 3;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [WriteIdxW-1:0] write_idx_t;
  typedef logic [ReadIdxW-1:0] read_idx_t;
  typedef logic [BeatAddrW-1:0] beat_addr_t;
  typedef logic [BeatsW-1:0] beats_t;
  typedef logic [PageW-1:0] page_t;
  typedef logic [AheadW-1:0] ahead_t;

  typedef enum logic [1:0] {
    KindPass  = 2'd0,
    KindDesc  = 2'd1,
    KindError = 2'd2
  } kind_e;

  typedef struct packed {
    host_ax_t ax;
    logic pass;
    read_idx_t burst;
    logic [3:0] first;
    logic [3:0] last;
  } read_accept_t;

  typedef struct packed {
    host_ax_t ax;
    kind_e kind;
    write_idx_t entry;
    logic [3:0] first;
    logic [3:0] last;
    logic [DescW-1:0] data;
  } write_accept_t;

  typedef struct packed {
    logic [HalfDataW-1:0] data;
    logic [HalfStrbW-1:0] strb;
  } half_beat_t;

  function automatic logic in_aperture(logic [AddrW-13:0] page);
    return page == ApertureBase[AddrW-1:12];
  endfunction

  // incr, full width, aligned, inside one 4 KiB page
  function automatic logic burst_legal(logic [11:0] offset, logic [7:0] len, logic [2:0] size,
                                       logic [1:0] burst);
    return (burst == AxiBurstIncr) && (size == HostAxiSize) && (offset[5:0] == '0) &&
        ((9'(offset[11:6]) + 9'(len)) < 9'd64);
  endfunction

  // sector of the last beat within the page, for a legal burst
  function automatic logic [3:0] last_sector(logic [5:0] beat, logic [5:0] len);
    return 4'((beat + len) >> 2);
  endfunction

  // host beats of the piece that starts at beat offset 'offset' of its sector
  function automatic logic [2:0] piece_beats(logic [1:0] offset, beats_t left);
    logic [2:0] to_sector_end;
    to_sector_end = 3'd4 - {1'b0, offset};
    return (left < BeatsW'(to_sector_end)) ? left[2:0] : to_sector_end;
  endfunction

  function automatic beat_addr_t next_sector(logic [BeatAddrW-3:0] sector);
    return {sector + 1'b1, 2'b00};
  endfunction

  function automatic slot_t lowest_slot(logic [ReturnSlots-1:0] free);
    slot_t slot;
    slot = '0;
    for (int idx = ReturnSlots - 1; idx >= 0; idx--) begin
      if (free[idx]) begin
        slot = SlotW'(idx);
      end
    end
    return slot;
  endfunction

  // piece ids carry a return slot or a write entry, and a 4 KiB read must fit the return buffer
  if ((ReturnSlots > (1 << HostPieceW)) || (WriteBursts > (1 << HostPieceW)) ||
      (ReturnSlots < MaxPieces) || ((ReturnSlots & (ReturnSlots - 1)) != 0) ||
      (ReadBursts < 2) || (WriteBursts < 2) || (HoldEntries < 2)) begin : g_bad_sizes
    $error("unsupported ReturnSlots, ReadBursts, WriteBursts or HoldEntries");
  end

  // write accept, the first w beat comes with its aw
  kind_e aw_kind;
  logic aw_legal;
  logic aw_take;
  logic w_take;
  logic wacc_push_ready;
  write_accept_t wacc_push_data;
  logic wacc_valid;
  write_accept_t wacc;
  logic [WriteMaskW-1:0] wacc_mask;
  /* verilator lint_off UNUSED */
  // writes are checked in order with descriptors, so they need no count
  ahead_t wacc_ahead;
  /* verilator lint_on UNUSED */
  logic wacc_pop;
  logic [QueueDepth-1:0] wacc_wait_dst;
  logic [QueueDepth-1:0] wacc_wait_src;
  logic [ReadBursts-1:0] wacc_wait_read;
  logic [WriteBursts-1:0] wacc_wait_write;
  logic wroute_active_q;
  logic wroute_discard_q;
  write_idx_t wroute_entry_q;
  logic wbuf_push;
  logic wbuf_ready;
  logic wbuf_low_ready;
  logic wbuf_high_ready;
  logic wdone_set;
  write_idx_t wdone_entry;

  // write order and response merge
  logic write_free;
  write_idx_t write_alloc_idx;
  logic [WriteBursts-1:0] write_head;
  logic [WriteBursts-1:0][HostIdW-1:0] write_id;
  logic [WriteBursts-1:0] write_issued_q;
  logic [WriteBursts-1:0] write_wdone_q;
  logic [WriteBursts-1:0] write_err_q;
  logic [WriteBursts-1:0][NumPorts-1:0] write_pending_q;
  logic [WriteBursts-1:0][NumPorts-1:0] write_rsp;
  logic [WriteBursts-1:0] write_rsp_err;
  logic [WriteBursts-1:0] write_complete;
  /* verilator lint_off UNUSED */
  // the arbiter index is used, its one-hot grant is not
  logic [WriteBursts-1:0] b_grant;
  /* verilator lint_on UNUSED */
  write_idx_t b_idx;
  logic b_any;
  logic b_load;
  logic b_valid_q;
  host_b_t b_q;

  // write issue stage, where a write with a hazard waits
  logic whaz_valid_q;
  logic whaz_blocked_q;
  logic whaz_fresh_q;
  kind_e whaz_kind_q;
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
  logic desc_refused;
  logic refused_q;

  // write data buffer, split in halves to stay below the flop array limit
  half_beat_t wbuf_low_push;
  half_beat_t wbuf_high_push;
  half_beat_t wbuf_low;
  half_beat_t wbuf_high;
  logic wbuf_low_pop;
  logic wbuf_high_pop;
  logic [WriteBufCountW-1:0] wbuf_low_count;

  // w streamer, one piece at a time with the next aw queued behind it
  logic stream_active_q;
  logic [PortW-1:0] stream_port_q;
  beat_idx_t stream_beat_q;
  beat_idx_t stream_last_q;
  logic stream_next_valid_q;
  logic [PortW-1:0] stream_next_port_q;
  beat_idx_t stream_next_last_q;
  logic stream_on_last;
  logic stream_fire;
  logic stream_finish;
  logic stream_takes_aw;

  // hazard filter state
  logic [QueueDepth-1:0] cmd_occupied;
  logic [QueueDepth-1:0] cmd_dst_live;
  logic [QueueDepth-1:0] cmd_src_live;
  logic [ReadBursts-1:0] read_active;
  logic [WriteBursts-1:0] write_active;
  logic [WriteBursts-1:0] write_acked;
  logic [$clog2(QueueDepth)-1:0] desc_entry;
  logic [QueueDepth-1:0] desc_entry_mask;
  logic desc_take;
  logic desc_resolve;
  ahead_t desc_pipe_q;

  // read accept
  logic ar_legal;
  logic ar_pass;
  logic ar_take;
  read_accept_t ar_push_data;
  logic [ReadMaskW-1:0] ar_push_mask;
  ahead_t ar_push_ahead;
  logic ar_push_ready;
  logic racc_valid;
  read_accept_t racc;
  logic [ReadMaskW-1:0] racc_mask;
  ahead_t racc_ahead;
  logic racc_pop;
  logic racc_pop_pass;
  logic [SlotW:0] racc_pieces;
  logic [QueueDepth-1:0] racc_wait_dst;
  logic [WriteBursts-1:0] racc_wait_write;
  /* verilator lint_off UNUSED */
  // status of the accept and data buffers that the flow control does not need
  logic [1:0] racc_count;
  logic [1:0] wacc_count;
  logic wbuf_low_valid;
  logic wbuf_high_valid;
  logic [WriteBufCountW-1:0] wbuf_high_count;
  /* verilator lint_on UNUSED */
  logic read_burst_free;
  read_idx_t read_burst_idx;
  logic read_release;
  read_idx_t read_release_idx;

  // read issue stage
  logic rhaz_valid_q;
  logic rhaz_blocked_q;
  logic rhaz_fresh_q;
  beat_addr_t rhaz_addr_q;
  beats_t rhaz_left_q;
  read_idx_t rhaz_burst_q;
  slot_t rhaz_slot_q;
  slot_t rhaz_prev_q;
  logic rhaz_first_q;
  logic [QueueDepth-1:0] rhaz_wait_dst_q;
  logic [WriteBursts-1:0] rhaz_wait_write_q;
  logic [QueueDepth-1:0] rhaz_wait_dst_d;
  logic [WriteBursts-1:0] rhaz_wait_write_d;
  logic [2:0] rhaz_beats;
  logic [PortW-1:0] rhaz_port;
  logic rhaz_fire;
  logic rhaz_done;
  logic rhaz_free;
  logic rhaz_to_hold;
  logic [ReturnSlots-1:0] slot_free;
  logic [SlotW:0] slot_avail;
  logic [ReturnSlots-1:0] slot_claimed;
  slot_t slot_pick;

  // read hold table
  logic [HoldEntries-1:0] hold_valid_q;
  logic [HoldEntries-1:0] hold_ready_q;
  beat_addr_t [HoldEntries-1:0] hold_addr_q;
  beats_t [HoldEntries-1:0] hold_left_q;
  read_idx_t [HoldEntries-1:0] hold_burst_q;
  logic [HoldEntries-1:0][QueueDepth-1:0] hold_wait_dst_q;
  logic [HoldEntries-1:0][WriteBursts-1:0] hold_wait_write_q;
  logic [HoldEntries-1:0][QueueDepth-1:0] hold_wait_dst_d;
  logic [HoldEntries-1:0][WriteBursts-1:0] hold_wait_write_d;
  logic hold_free_any;
  logic [HoldIdxW-1:0] hold_free_idx;
  logic hold_release;
  logic [HoldIdxW-1:0] hold_release_idx;

  // activity
  logic read_hold_new;
  logic write_hold_new;
  logic [EventCountW-1:0] hold_events_q;
  logic held_q;

  assign ar_legal = burst_legal(
      host_ar_i.addr[11:0], host_ar_i.len, host_ar_i.size, host_ar_i.burst
  );
  assign ar_pass = ar_legal && !in_aperture(host_ar_i.addr[AddrW-1:12]);
  assign ar_take = rst_ni && host_ar_valid_i && ar_push_ready && read_burst_free;
  assign host_ar_ready_o = rst_ni && ar_push_ready && read_burst_free;

  // a read is ordered after every descriptor accepted before it, and an aw in
  // the same cycle goes first
  assign desc_take = host_seq_desc_valid_o;
  assign desc_resolve = whaz_valid_q && (whaz_kind_q == KindDesc);
  assign desc_entry_mask = desc_take ? (QueueDepth'(1) << desc_entry) : '0;
  assign ar_push_ahead = desc_pipe_q + ahead_t'(aw_take && (aw_kind == KindDesc)) -
      ahead_t'(desc_resolve);
  assign ar_push_mask = {
    cmd_occupied | desc_entry_mask,
    write_active | ((aw_take && (aw_kind == KindPass)) ? (WriteBursts'(1) << write_alloc_idx) : '0)
  };
  assign ar_push_data = '{
          ax: host_ar_i,
          pass: ar_pass,
          burst: read_burst_idx,
          first: host_ar_i.addr[11:8],
          last: last_sector(host_ar_i.addr[11:6], host_ar_i.len[5:0])
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_pipe_q <= '0;
    end else begin
      desc_pipe_q <= desc_pipe_q + ahead_t'(aw_take && (aw_kind == KindDesc)) -
          ahead_t'(desc_resolve);
    end
  end

  mpim_host_accept #(
    .data_t(read_accept_t),
    .MaskW (ReadMaskW),
    .AheadW(AheadW)
  ) u_read_accept (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(ar_take),
    .push_data_i(ar_push_data),
    .push_mask_i(ar_push_mask),
    .push_ahead_i(ar_push_ahead),
    .push_ready_o(ar_push_ready),
    .pop_valid_o(racc_valid),
    .pop_data_o(racc),
    .pop_mask_o(racc_mask),
    .pop_ahead_o(racc_ahead),
    .pop_ready_i(racc_pop),
    .mask_clear_i({~cmd_occupied, ~write_active}),
    .ahead_mask_set_i({desc_entry_mask, WriteBursts'(0)}),
    .ahead_dec_i(desc_resolve),
    .count_o(racc_count)
  );

  // return space for every piece is reserved here, in arrival order, so that a
  // held read never waits for slots taken by later reads
  assign racc_pieces = (SlotW + 1)'((7'(racc.ax.addr[7:6]) + 7'(racc.ax.len[5:0])) >> 2) + 1'b1;
  assign racc_pop_pass = racc_valid && racc.pass && (racc_ahead == '0) && rhaz_free &&
      !hold_release && (slot_avail >= racc_pieces);
  assign racc_pop = racc_pop_pass || (racc_valid && !racc.pass);

  // read issue, a blocked read moves to the hold table
  assign rhaz_beats = piece_beats(rhaz_addr_q[1:0], rhaz_left_q);
  assign rhaz_port = rhaz_addr_q[2+:PortW];
  assign rhaz_fire = rhaz_valid_q && !rhaz_blocked_q && vp_host_ar_ready_i[rhaz_port];
  assign rhaz_done = rhaz_fire && (rhaz_left_q == BeatsW'(rhaz_beats));
  assign rhaz_to_hold = rhaz_valid_q && rhaz_blocked_q && hold_free_any;
  assign rhaz_free = !rhaz_valid_q || rhaz_done || rhaz_to_hold;
  assign hold_release = rhaz_free && (hold_valid_q & hold_ready_q) != '0;

  // the slot of the next piece is picked one cycle ahead so that ar stays stable
  assign slot_claimed = rhaz_fire ? (ReturnSlots'(1) << rhaz_slot_q) : '0;
  assign slot_pick = lowest_slot(slot_free & ~slot_claimed);

  always_comb begin
    if (racc_pop_pass) begin
      rhaz_wait_dst_d   = racc_wait_dst;
      rhaz_wait_write_d = racc_wait_write;
    end else if (hold_release) begin
      rhaz_wait_dst_d   = '0;
      rhaz_wait_write_d = '0;
    end else begin
      rhaz_wait_dst_d   = rhaz_wait_dst_q & cmd_dst_live;
      rhaz_wait_write_d = rhaz_wait_write_q & write_active;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rhaz_valid_q <= 1'b0;
      rhaz_blocked_q <= 1'b0;
      rhaz_fresh_q <= 1'b0;
      rhaz_wait_dst_q <= '0;
      rhaz_wait_write_q <= '0;
    end else begin
      if (racc_pop_pass || hold_release) begin
        rhaz_valid_q <= 1'b1;
      end else if (rhaz_done || rhaz_to_hold) begin
        rhaz_valid_q <= 1'b0;
      end
      rhaz_fresh_q <= racc_pop_pass;
      rhaz_wait_dst_q <= rhaz_wait_dst_d;
      rhaz_wait_write_q <= rhaz_wait_write_d;
      rhaz_blocked_q <= (rhaz_wait_dst_d != '0) || (rhaz_wait_write_d != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (racc_pop_pass) begin
      rhaz_addr_q  <= racc.ax.addr[AddrW-1:6];
      rhaz_left_q  <= BeatsW'(racc.ax.len[5:0]) + 1'b1;
      rhaz_burst_q <= racc.burst;
      rhaz_slot_q  <= slot_pick;
      rhaz_first_q <= 1'b1;
    end else if (hold_release) begin
      rhaz_addr_q  <= hold_addr_q[hold_release_idx];
      rhaz_left_q  <= hold_left_q[hold_release_idx];
      rhaz_burst_q <= hold_burst_q[hold_release_idx];
      rhaz_slot_q  <= slot_pick;
      rhaz_first_q <= 1'b1;
    end else if (rhaz_fire) begin
      rhaz_addr_q  <= next_sector(rhaz_addr_q[BeatAddrW-1:2]);
      rhaz_left_q  <= rhaz_left_q - BeatsW'(rhaz_beats);
      rhaz_slot_q  <= slot_pick;
      rhaz_prev_q  <= rhaz_slot_q;
      rhaz_first_q <= 1'b0;
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      host_vp_ar_valid_o[port] = rhaz_valid_q && !rhaz_blocked_q && (rhaz_port == PortW'(port));
      host_vp_ar_o[port] = '{
          piece: HostPieceW'(rhaz_slot_q),
          addr: {rhaz_addr_q, 6'd0},
          len: {rhaz_beats[1:0] - 2'd1, 1'b1}
      };
    end
  end

  // hold table of reads
  always_comb begin
    hold_free_any = 1'b0;
    hold_free_idx = '0;
    hold_release_idx = '0;
    for (int entry = HoldEntries - 1; entry >= 0; entry--) begin
      if (!hold_valid_q[entry]) begin
        hold_free_any = 1'b1;
        hold_free_idx = HoldIdxW'(entry);
      end
      if (hold_valid_q[entry] && hold_ready_q[entry]) begin
        hold_release_idx = HoldIdxW'(entry);
      end
    end
    for (int entry = 0; entry < HoldEntries; entry++) begin
      if (rhaz_to_hold && (hold_free_idx == HoldIdxW'(entry))) begin
        hold_wait_dst_d[entry]   = rhaz_wait_dst_q & cmd_dst_live;
        hold_wait_write_d[entry] = rhaz_wait_write_q & write_active;
      end else begin
        hold_wait_dst_d[entry]   = hold_wait_dst_q[entry] & cmd_dst_live;
        hold_wait_write_d[entry] = hold_wait_write_q[entry] & write_active;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_ready_q <= '0;
      hold_wait_dst_q <= '0;
      hold_wait_write_q <= '0;
    end else begin
      hold_wait_dst_q   <= hold_wait_dst_d;
      hold_wait_write_q <= hold_wait_write_d;
      for (int entry = 0; entry < HoldEntries; entry++) begin
        hold_ready_q[entry] <= (hold_wait_dst_d[entry] == '0) && (hold_wait_write_d[entry] == '0);
        if (rhaz_to_hold && (hold_free_idx == HoldIdxW'(entry))) begin
          hold_valid_q[entry] <= 1'b1;
        end else if (hold_release && (hold_release_idx == HoldIdxW'(entry))) begin
          hold_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rhaz_to_hold) begin
      hold_addr_q[hold_free_idx]  <= rhaz_addr_q;
      hold_left_q[hold_free_idx]  <= rhaz_left_q;
      hold_burst_q[hold_free_idx] <= rhaz_burst_q;
    end
  end

  // read return
  mpim_host_rbuf #(
    .NumPorts(NumPorts),
    .Slots(ReturnSlots),
    .Bursts(ReadBursts)
  ) u_rbuf (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .slot_free_o(slot_free),
    .slot_avail_o(slot_avail),
    .reserve_i(racc_pop_pass),
    .reserve_count_i(racc_pieces),
    .issue_i(rhaz_fire),
    .issue_slot_i(rhaz_slot_q),
    .issue_port_i(rhaz_port),
    .issue_beats_m1_i(rhaz_beats[1:0] - 2'd1),
    .issue_link_i(!rhaz_first_q),
    .issue_prev_slot_i(rhaz_prev_q),
    .burst_free_o(read_burst_free),
    .burst_alloc_idx_o(read_burst_idx),
    .burst_alloc_i(ar_take),
    .burst_id_i(host_ar_i.id),
    .burst_err_i(!ar_pass),
    .burst_beats_m1_i(host_ar_i.len),
    .burst_start_i(rhaz_fire && rhaz_first_q),
    .burst_start_idx_i(rhaz_burst_q),
    .burst_start_slot_i(rhaz_slot_q),
    .burst_release_o(read_release),
    .burst_release_idx_o(read_release_idx),
    .vp_host_r_valid_i(vp_host_r_valid_i),
    .vp_host_r_i(vp_host_r_i),
    .host_vp_r_ready_o(host_vp_r_ready_o),
    .host_r_o(host_r_o),
    .host_r_valid_o(host_r_valid_o),
    .host_r_ready_i(host_r_ready_i)
  );

  // write accept
  assign aw_legal = burst_legal(
      host_aw_i.addr[11:0], host_aw_i.len, host_aw_i.size, host_aw_i.burst
  );

  always_comb begin
    if (in_aperture(host_aw_i.addr[AddrW-1:12])) begin
      aw_kind = (aw_legal && (host_aw_i.len == '0) && (&host_w_i.strb)) ? KindDesc : KindError;
    end else begin
      aw_kind = aw_legal ? KindPass : KindError;
    end
  end

  assign wbuf_ready = wbuf_low_ready && wbuf_high_ready;
  assign aw_take = rst_ni && !wroute_active_q && host_aw_valid_i && host_w_valid_i &&
      wacc_push_ready && write_free && ((aw_kind != KindPass) || wbuf_ready);
  assign host_aw_ready_o = aw_take;
  assign host_w_ready_o = rst_ni && (wroute_active_q ? (wroute_discard_q || wbuf_ready) : aw_take);
  assign w_take = host_w_valid_i && host_w_ready_o;
  assign wbuf_push = w_take && (wroute_active_q ? !wroute_discard_q : (aw_kind == KindPass));
  assign wdone_set = w_take && host_w_i.last;
  assign wdone_entry = wroute_active_q ? wroute_entry_q : write_alloc_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wroute_active_q <= 1'b0;
    end else if (w_take) begin
      wroute_active_q <= !host_w_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      wroute_discard_q <= (aw_kind != KindPass);
      wroute_entry_q   <= write_alloc_idx;
    end
  end

  assign wacc_push_data = '{
          ax: host_aw_i,
          kind: aw_kind,
          entry: write_alloc_idx,
          first: host_aw_i.addr[11:8],
          last: last_sector(host_aw_i.addr[11:6], host_aw_i.len[5:0]),
          data: host_w_i.data
      };

  // the host accesses ahead of a write are those in flight when it is accepted
  mpim_host_accept #(
    .data_t(write_accept_t),
    .MaskW (WriteMaskW),
    .AheadW(AheadW)
  ) u_write_accept (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(aw_take),
    .push_data_i(wacc_push_data),
    .push_mask_i({read_active, write_active}),
    .push_ahead_i('0),
    .push_ready_o(wacc_push_ready),
    .pop_valid_o(wacc_valid),
    .pop_data_o(wacc),
    .pop_mask_o(wacc_mask),
    .pop_ahead_o(wacc_ahead),
    .pop_ready_i(wacc_pop),
    .mask_clear_i({~read_active, ~write_active}),
    .ahead_mask_set_i('0),
    .ahead_dec_i(1'b0),
    .count_o(wacc_count)
  );

  // write data buffer
  assign wbuf_low_push = '{
          data: host_w_i.data[HalfDataW-1:0],
          strb: host_w_i.strb[HalfStrbW-1:0]
      };
  assign wbuf_high_push = '{
          data: host_w_i.data[HostDataW-1:HalfDataW],
          strb: host_w_i.strb[HostStrbW-1:HalfStrbW]
      };

  mpim_fifo #(
    .data_t(half_beat_t),
    .Depth (WriteBufferBeats)
  ) u_wbuf_low (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(wbuf_push),
    .push_data_i(wbuf_low_push),
    .push_ready_o(wbuf_low_ready),
    .pop_valid_o(wbuf_low_valid),
    .pop_data_o(wbuf_low),
    .pop_ready_i(wbuf_low_pop),
    .count_o(wbuf_low_count)
  );

  mpim_fifo #(
    .data_t(half_beat_t),
    .Depth (WriteBufferBeats)
  ) u_wbuf_high (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(wbuf_push),
    .push_data_i(wbuf_high_push),
    .push_ready_o(wbuf_high_ready),
    .pop_valid_o(wbuf_high_valid),
    .pop_data_o(wbuf_high),
    .pop_ready_i(wbuf_high_pop),
    .count_o(wbuf_high_count)
  );

  // a write is checked one cycle after a descriptor ahead of it, once that command's range is known
  assign wacc_pop = wacc_valid && (!whaz_valid_q || whaz_done) && !desc_resolve;

  // hazard check, forwards in arrival order
  assign whaz_beats = piece_beats(whaz_addr_q[1:0], whaz_left_q);
  assign whaz_port = whaz_addr_q[2+:PortW];
  assign stream_on_last = stream_active_q && (stream_beat_q == stream_last_q);
  assign stream_takes_aw = !stream_next_valid_q && (!stream_active_q || stream_on_last);

  // aw waits until the piece's data is buffered so that its w beats leave without a gap
  assign whaz_offer = whaz_valid_q && !whaz_blocked_q && (whaz_kind_q == KindPass) &&
      stream_takes_aw &&
      (wbuf_low_count >= WriteBufCountW'(whaz_beats)) &&
      !write_pending_q[whaz_entry_q][whaz_port];
  assign whaz_fire = whaz_offer && vp_host_aw_ready_i[whaz_port];
  assign whaz_issued = whaz_valid_q &&
      ((whaz_kind_q != KindPass) || (whaz_fire && (whaz_left_q == BeatsW'(whaz_beats))));
  assign whaz_done = whaz_issued;

  // waits of the write, and the accesses ahead of a descriptor
  always_comb begin
    if (wacc_pop) begin
      if (wacc.kind == KindPass) begin
        whaz_wait_dst_d   = wacc_wait_dst;
        whaz_wait_src_d   = wacc_wait_src;
        whaz_wait_read_d  = wacc_wait_read;
        whaz_wait_write_d = wacc_wait_write;
      end else begin
        whaz_wait_dst_d   = '0;
        whaz_wait_src_d   = '0;
        whaz_wait_read_d  = '0;
        whaz_wait_write_d = '0;
      end
    end else begin
      whaz_wait_dst_d   = whaz_wait_dst_q & cmd_dst_live;
      whaz_wait_src_d   = whaz_wait_src_q & cmd_src_live;
      whaz_wait_read_d  = whaz_wait_read_q & read_active;
      whaz_wait_write_d = whaz_wait_write_q & write_active;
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
      whaz_fresh_q <= wacc_pop && (wacc.kind == KindPass);
      whaz_wait_dst_q <= whaz_wait_dst_d;
      whaz_wait_src_q <= whaz_wait_src_d;
      whaz_wait_read_q <= whaz_wait_read_d;
      whaz_wait_write_q <= whaz_wait_write_d;
      whaz_blocked_q <= (whaz_wait_dst_d != '0) || (whaz_wait_src_d != '0) ||
          (whaz_wait_read_d != '0) || (whaz_wait_write_d != '0);
      if (wacc_pop) begin
        whaz_reads_q  <= wacc_mask[WriteMaskW-1:WriteBursts] & read_active;
        whaz_writes_q <= wacc_mask[WriteBursts-1:0] & write_active;
      end else begin
        whaz_reads_q  <= whaz_reads_q & read_active;
        whaz_writes_q <= whaz_writes_q & write_active;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wacc_pop) begin
      whaz_kind_q  <= wacc.kind;
      whaz_entry_q <= wacc.entry;
      whaz_addr_q  <= wacc.ax.addr[AddrW-1:6];
      whaz_left_q  <= BeatsW'(wacc.ax.len[5:0]) + 1'b1;
      whaz_desc_q  <= wacc.data;
    end else if (whaz_fire) begin
      whaz_addr_q <= next_sector(whaz_addr_q[BeatAddrW-1:2]);
      whaz_left_q <= whaz_left_q - BeatsW'(whaz_beats);
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      host_vp_aw_valid_o[port] = whaz_offer && (whaz_port == PortW'(port));
      host_vp_aw_o[port] = '{
          piece: HostPieceW'(whaz_entry_q),
          addr: {whaz_addr_q, 6'd0},
          len: {whaz_beats[1:0] - 2'd1, 1'b1}
      };
    end
  end

  // descriptors, dropped when the queue has no room
  assign host_seq_desc_valid_o = whaz_valid_q && (whaz_kind_q == KindDesc) && seq_host_desc_ready_i;
  assign host_seq_desc_o = descriptor_t'(whaz_desc_q);
  assign desc_refused = whaz_valid_q && (whaz_kind_q == KindDesc) && !seq_host_desc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else begin
      refused_q <= desc_refused;
    end
  end

  assign host_regs_refused_o = refused_q;

  // hold activity, one event per access that has to wait
  assign read_hold_new = rhaz_valid_q && rhaz_fresh_q && rhaz_blocked_q;
  assign write_hold_new = whaz_valid_q && whaz_fresh_q && whaz_blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_events_q <= '0;
      held_q <= 1'b0;
    end else begin
      hold_events_q <= hold_events_q + EventCountW'(read_hold_new) + EventCountW'(write_hold_new) -
          EventCountW'(hold_events_q != '0);
      held_q <= (rhaz_valid_q && rhaz_blocked_q) || (hold_valid_q != '0) ||
          (whaz_valid_q && whaz_blocked_q);
    end
  end

  assign host_regs_hold_event_o = hold_events_q != '0;
  assign host_regs_held_o = held_q;

  // w streamer
  assign stream_fire = stream_active_q && vp_host_w_ready_i[stream_port_q];
  assign stream_finish = stream_fire && stream_on_last;
  assign wbuf_low_pop = stream_fire && !stream_beat_q[0];
  assign wbuf_high_pop = stream_fire && stream_beat_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_next_valid_q <= 1'b0;
    end else if (!stream_active_q || stream_finish) begin
      stream_active_q <= stream_next_valid_q || whaz_fire;
      stream_next_valid_q <= 1'b0;
    end else if (whaz_fire) begin
      stream_next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stream_active_q || stream_finish) begin
      stream_beat_q <= '0;
      if (stream_next_valid_q) begin
        stream_port_q <= stream_next_port_q;
        stream_last_q <= stream_next_last_q;
      end else begin
        stream_port_q <= whaz_port;
        stream_last_q <= {whaz_beats[1:0] - 2'd1, 1'b1};
      end
    end else begin
      if (stream_fire) begin
        stream_beat_q <= stream_beat_q + 1'b1;
      end
      if (whaz_fire) begin
        stream_next_port_q <= whaz_port;
        stream_next_last_q <= {whaz_beats[1:0] - 2'd1, 1'b1};
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      host_vp_w_valid_o[port] = stream_active_q && (stream_port_q == PortW'(port));
      host_vp_w_o[port] = '{
          data: stream_beat_q[0] ? wbuf_high.data : wbuf_low.data,
          strb: stream_beat_q[0] ? wbuf_high.strb : wbuf_low.strb,
          last: stream_on_last
      };
    end
  end

  // write bursts in acceptance order per id
  mpim_host_order #(
    .Entries(WriteBursts)
  ) u_write_order (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .free_valid_o(write_free),
    .free_idx_o(write_alloc_idx),
    .alloc_i(aw_take),
    .alloc_id_i(host_aw_i.id),
    .release_i(b_load),
    .release_idx_i(b_idx),
    .head_o(write_head),
    .id_o(write_id)
  );

  // piece responses
  always_comb begin
    for (int entry = 0; entry < WriteBursts; entry++) begin
      write_rsp_err[entry] = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        write_rsp[entry][port] = vp_host_b_valid_i[port] &&
            (vp_host_b_i[port].piece == HostPieceW'(entry));
        write_rsp_err[entry] = write_rsp_err[entry] ||
            (write_rsp[entry][port] && vp_host_b_i[port].err);
      end
      write_complete[entry] = write_head[entry] && write_issued_q[entry] && write_wdone_q[entry] &&
          (write_pending_q[entry] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_issued_q <= '0;
      write_wdone_q <= '0;
      write_err_q <= '0;
      write_pending_q <= '0;
    end else begin
      for (int entry = 0; entry < WriteBursts; entry++) begin
        if (aw_take && (write_alloc_idx == WriteIdxW'(entry))) begin
          write_issued_q[entry] <= 1'b0;
          write_err_q[entry] <= 1'b0;
          write_pending_q[entry] <= '0;
        end else begin
          if (whaz_issued && (whaz_entry_q == WriteIdxW'(entry))) begin
            write_issued_q[entry] <= 1'b1;
          end
          if (((whaz_valid_q && (whaz_kind_q == KindError)) || desc_refused) &&
              (whaz_entry_q == WriteIdxW'(entry))) begin
            write_err_q[entry] <= 1'b1;
          end
          if (write_rsp_err[entry]) begin
            write_err_q[entry] <= 1'b1;
          end
          for (int port = 0; port < NumPorts; port++) begin
            if (whaz_fire && (whaz_entry_q == WriteIdxW'(entry)) &&
                (whaz_port == PortW'(port))) begin
              write_pending_q[entry][port] <= 1'b1;
            end else if (write_rsp[entry][port]) begin
              write_pending_q[entry][port] <= 1'b0;
            end
          end
        end
        if (wdone_set && (wdone_entry == WriteIdxW'(entry))) begin
          write_wdone_q[entry] <= 1'b1;
        end else if (aw_take && (write_alloc_idx == WriteIdxW'(entry))) begin
          write_wdone_q[entry] <= 1'b0;
        end
      end
    end
  end

  // merged host b
  mpim_rr_arb #(
    .NumReq(WriteBursts)
  ) u_b_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(write_complete),
    .advance_i(b_load),
    .grant_o(b_grant),
    .grant_idx_o(b_idx),
    .grant_valid_o(b_any)
  );

  assign b_load = b_any && (!b_valid_q || host_b_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (!b_valid_q || host_b_ready_i) begin
      b_valid_q <= b_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_q <= '{id: write_id[b_idx], resp: write_err_q[b_idx] ? AxiRespSlvErr : AxiRespOkay};
    end
  end

  assign host_b_o = b_q;
  assign host_b_valid_o = b_valid_q;

  // write responses back from every piece
  always_comb begin
    for (int entry = 0; entry < WriteBursts; entry++) begin
      write_acked[entry] = write_issued_q[entry] && write_wdone_q[entry] &&
          (write_pending_q[entry] == '0);
    end
  end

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
    .desc_take_i(desc_take),
    .desc_i(host_seq_desc_o),
    .desc_reads_i(whaz_reads_q & read_active),
    .desc_writes_i(whaz_writes_q & write_active),
    .desc_entry_o(desc_entry),
    .cmd_occupied_o(cmd_occupied),
    .cmd_dst_live_o(cmd_dst_live),
    .cmd_src_live_o(cmd_src_live),
    .read_alloc_i(ar_take && ar_pass),
    .read_alloc_idx_i(read_burst_idx),
    .read_alloc_page_i(page_t'(host_ar_i.addr[AddrW-1:12])),
    .read_alloc_first_i(ar_push_data.first),
    .read_alloc_last_i(ar_push_data.last),
    .read_release_i(read_release),
    .read_release_idx_i(read_release_idx),
    .write_alloc_i(aw_take && (aw_kind == KindPass)),
    .write_alloc_idx_i(write_alloc_idx),
    .write_alloc_page_i(page_t'(host_aw_i.addr[AddrW-1:12])),
    .write_alloc_first_i(wacc_push_data.first),
    .write_alloc_last_i(wacc_push_data.last),
    .write_acked_i(write_acked),
    .read_active_o(read_active),
    .write_active_o(write_active),
    .read_check_page_i(page_t'(racc.ax.addr[AddrW-1:12])),
    .read_check_first_i(racc.first),
    .read_check_last_i(racc.last),
    .read_check_cmds_i(racc_mask[ReadMaskW-1:WriteBursts]),
    .read_check_writes_i(racc_mask[WriteBursts-1:0]),
    .read_wait_dst_o(racc_wait_dst),
    .read_wait_write_o(racc_wait_write),
    .write_check_page_i(page_t'(wacc.ax.addr[AddrW-1:12])),
    .write_check_first_i(wacc.first),
    .write_check_last_i(wacc.last),
    .write_check_reads_i(wacc_mask[WriteMaskW-1:WriteBursts]),
    .write_check_writes_i(wacc_mask[WriteBursts-1:0]),
    .write_wait_dst_o(wacc_wait_dst),
    .write_wait_src_o(wacc_wait_src),
    .write_wait_read_o(wacc_wait_read),
    .write_wait_write_o(wacc_wait_write),
    .host_seq_wait_o(host_seq_wait_o)
  );

endmodule
