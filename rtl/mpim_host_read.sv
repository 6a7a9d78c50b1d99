module mpim_host_read
  import mpim_pkg::*;
  import mpim_host_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter logic [AddrW-1:0] ApertureBase = DefApertureBase,
  parameter int unsigned ReturnGranules = DefHostReturnGranules,
  parameter int unsigned ReadBursts = 32,
  parameter int unsigned WriteBursts = 16,
  parameter int unsigned QueueDepth = DefQueueDepth,
  localparam int unsigned PortW = $clog2(NumPorts),
  localparam int unsigned GranW = $clog2(ReturnGranules),
  localparam int unsigned ReadIdxW = $clog2(ReadBursts),
  localparam int unsigned AheadW = 2
) (
  input logic clk_i,
  input logic rst_ni,

  // host ar
  input  host_ax_t host_ar_i,
  input  logic     host_ar_valid_i,
  output logic     host_ar_ready_o,

  // accepted read, for the burst table and the host ranges
  input  logic                burst_free_i,
  input  logic [ReadIdxW-1:0] burst_idx_i,
  output logic                accept_o,
  output logic                accept_pass_o,
  output logic [       3:0] accept_first_o,
  output logic [       3:0] accept_last_o,

  // ordering against descriptors and writes accepted around it
  input logic                   desc_accept_i,
  input logic                   desc_resolve_i,
  input logic         [3:0]     desc_pending_valid_i,
  input sector_addr_t [3:0]     desc_pending_first_i,
  input sector_addr_t [3:0]     desc_pending_last_i,
  input logic [ QueueDepth-1:0] desc_entry_mask_i,
  input logic [WriteBursts-1:0] write_new_i,
  input logic [ QueueDepth-1:0] cmd_occupied_i,
  input logic [ QueueDepth-1:0] cmd_dst_live_i,
  input logic [WriteBursts-1:0] write_active_i,

  // hazard check of the accept head
  output page_t                   check_page_o,
  output logic [             3:0] check_first_o,
  output logic [             3:0] check_last_o,
  output logic [  QueueDepth-1:0] check_cmds_o,
  output logic [ WriteBursts-1:0] check_writes_o,
  input  logic [  QueueDepth-1:0] wait_dst_i,
  input  logic [ WriteBursts-1:0] wait_write_i,

  // range of the held read that returns to issue
  output logic [    ReadIdxW-1:0] held_burst_o,
  input  page_t                   held_page_i,
  input  logic [             3:0] held_first_i,

  // return space, taken per piece at the ring head, and the issue order within an id
  input  logic [     GranW-1:0] ring_head_i,
  input  logic [           3:0] ring_room_i,
  output logic                  reserve_o,
  output logic [           2:0] reserve_count_o,
  input  logic [ReadBursts-1:0] issue_ready_i,
  output logic                  issue_o,
  output logic [     GranW-1:0] issue_gran_o,
  output logic                  issue_first_o,
  output logic                  issue_last_o,
  output logic [  ReadIdxW-1:0] issue_burst_o,

  // sector pieces to the vault ports
  output logic       [NumPorts-1:0] host_vp_ar_valid_o,
  output piece_req_t [NumPorts-1:0] host_vp_ar_o,
  input  logic       [NumPorts-1:0] vp_host_ar_ready_i,

  // activity
  output logic hold_new_o,
  output logic held_o
);

  localparam int unsigned ReadMaskW = QueueDepth + WriteBursts;

  typedef logic [GranW-1:0] gran_t;
  typedef logic [ReadIdxW-1:0] read_idx_t;
  typedef logic [AheadW-1:0] ahead_t;

  typedef struct packed {
    host_ax_t ax;
    logic pass;
    read_idx_t burst;
    logic [3:0] first;
    logic [3:0] last;
  } read_accept_t;

  // the granules of a piece are free at the ring head
  function automatic logic ring_fits(logic [3:0] room, logic [2:0] count);
    logic fits;
    fits = 1'b1;
    for (int granule = 0; granule < 4; granule++) begin
      if ((3'(granule) < count) && !room[granule]) begin
        fits = 1'b0;
      end
    end
    return fits;
  endfunction

  // read accept
  logic ar_open_q;
  logic ar_legal;
  logic ar_pass;
  logic ar_take;
  read_accept_t ar_push_data;
  logic [ReadMaskW-1:0] ar_push_mask;
  ahead_t ar_push_ahead;
  logic ar_push_ready;
  ahead_t desc_pipe_q;
  logic racc_valid;
  read_accept_t racc;
  logic [ReadMaskW-1:0] racc_mask;
  ahead_t racc_ahead;
  logic racc_pop;
  logic racc_pop_pass;
  logic racc_issue_ok;
  logic racc_desc_overlap;
  /* verilator lint_off UNUSED */
  // the accept stage is sized by its own ready
  logic [1:0] racc_count;
  /* verilator lint_on UNUSED */

  // read issue stage
  logic rhaz_valid_q;
  logic rhaz_blocked_q;
  logic rhaz_fresh_q;
  logic rhaz_reserved_q;
  beat_addr_t rhaz_addr_q;
  beats_t rhaz_left_q;
  read_idx_t rhaz_burst_q;
  gran_t rhaz_gran_q;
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
  logic rhaz_stay;
  logic rhaz_valid_d;
  logic rhaz_blocked_d;
  logic [2:0] rhaz_beats_d;
  logic rhaz_reserve;

  // held reads, one entry per read burst, and the read that returns to issue next
  logic [ReadBursts-1:0] hold_valid_q;
  logic [ReadBursts-1:0] hold_valid_d;
  logic [ReadBursts-1:0] hold_ready_q;
  logic [ReadBursts-1:0][1:0] hold_beat_q;
  beats_t [ReadBursts-1:0] hold_left_q;
  logic [ReadBursts-1:0][QueueDepth-1:0] hold_wait_dst_q;
  logic [ReadBursts-1:0][WriteBursts-1:0] hold_wait_write_q;
  logic [ReadBursts-1:0][QueueDepth-1:0] hold_wait_dst_d;
  logic [ReadBursts-1:0][WriteBursts-1:0] hold_wait_write_d;
  /* verilator lint_off UNUSED */
  // the arbiter index is used, its one-hot grant is not
  logic [ReadBursts-1:0] hold_grant;
  /* verilator lint_on UNUSED */
  read_idx_t hold_pick_idx;
  logic hold_pick_any;
  logic hold_pick;
  logic hold_release;
  logic next_valid_q;
  read_idx_t next_burst_q;
  logic [1:0] next_beat_q;
  beats_t next_left_q;

  assign ar_legal = burst_legal(
      host_ar_i.addr[11:0], host_ar_i.len, host_ar_i.size, host_ar_i.burst
  );
  assign ar_pass = ar_legal && (host_ar_i.addr[AddrW-1:12] != ApertureBase[AddrW-1:12]);
  assign ar_take = host_ar_valid_i && host_ar_ready_o;
  assign host_ar_ready_o = ar_open_q && ar_push_ready && burst_free_i;

  // arready is held low by a reset flop until the first clock edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_open_q <= 1'b0;
    end else begin
      ar_open_q <= 1'b1;
    end
  end
  assign accept_o = ar_take;
  assign accept_pass_o = ar_pass;
  assign accept_first_o = ar_push_data.first;
  assign accept_last_o = ar_push_data.last;

  // a read is ordered after every descriptor accepted before it, and an aw in
  // the same cycle goes first
  assign ar_push_ahead = desc_pipe_q + ahead_t'(desc_accept_i) - ahead_t'(desc_resolve_i);
  assign ar_push_mask = {cmd_occupied_i | desc_entry_mask_i, write_active_i | write_new_i};
  assign ar_push_data = '{
          ax: host_ar_i,
          pass: ar_pass,
          burst: burst_idx_i,
          first: host_ar_i.addr[11:8],
          last: last_sector(host_ar_i.addr[11:6], host_ar_i.len[5:0])
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_pipe_q <= '0;
    end else begin
      desc_pipe_q <= ar_push_ahead;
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
    .mask_clear_i({~cmd_occupied_i, ~write_active_i}),
    .ahead_mask_set_i({desc_entry_mask_i, WriteBursts'(0)}),
    .ahead_dec_i(desc_resolve_i),
    .count_o(racc_count)
  );

  // a read behind descriptors still in the write path waits for their hand-off only when it
  // meets one of their destinations, so that a read that meets nothing gains no cycle here
  always_comb begin
    racc_desc_overlap = 1'b0;
    for (int desc = 0; desc < 4; desc++) begin
      if (desc_pending_valid_i[desc] &&
          ({racc.ax.addr[AddrW-1:12], racc.first} <= desc_pending_last_i[desc]) &&
          (desc_pending_first_i[desc] <= {racc.ax.addr[AddrW-1:12], racc.last})) begin
        racc_desc_overlap = 1'b1;
      end
    end
  end

  // hazard check of the head
  assign check_page_o = page_t'(racc.ax.addr[AddrW-1:12]);
  assign check_first_o = racc.first;
  assign check_last_o = racc.last;
  assign check_cmds_o = racc_mask[ReadMaskW-1:WriteBursts];
  assign check_writes_o = racc_mask[WriteBursts-1:0];

  assign racc_pop_pass = racc_valid && racc.pass && ((racc_ahead == '0) || !racc_desc_overlap) &&
      rhaz_free && !hold_release;
  assign racc_pop = racc_pop_pass || (racc_valid && !racc.pass);
  assign racc_issue_ok = issue_ready_i[racc.burst];

  // read issue, a blocked read moves to the hold entry of its burst
  assign rhaz_beats = piece_beats(rhaz_addr_q[1:0], rhaz_left_q);
  assign rhaz_port = rhaz_addr_q[2+:PortW];
  assign rhaz_fire = rhaz_valid_q && !rhaz_blocked_q && rhaz_reserved_q &&
      vp_host_ar_ready_i[rhaz_port];
  assign rhaz_done = rhaz_fire && (rhaz_left_q == BeatsW'(rhaz_beats));
  assign rhaz_to_hold = rhaz_valid_q && rhaz_blocked_q;
  assign rhaz_free = !rhaz_valid_q || rhaz_done || rhaz_to_hold;
  assign hold_release = rhaz_free && next_valid_q;
  assign rhaz_stay = rhaz_valid_q && !rhaz_fire && !rhaz_to_hold;

  always_comb begin
    if (racc_pop_pass) begin
      rhaz_wait_dst_d   = wait_dst_i;
      rhaz_wait_write_d = wait_write_i;
    end else if (hold_release) begin
      rhaz_wait_dst_d   = '0;
      rhaz_wait_write_d = '0;
    end else begin
      rhaz_wait_dst_d   = rhaz_wait_dst_q & cmd_dst_live_i;
      rhaz_wait_write_d = rhaz_wait_write_q & write_active_i;
    end
  end

  // return space of the piece that is on show next, taken in the cycle it loads
  // when the ring has room, so that a read with no hazard shows ar without delay
  always_comb begin
    rhaz_valid_d = racc_pop_pass || hold_release || rhaz_stay || (rhaz_fire && !rhaz_done);
    rhaz_blocked_d = (rhaz_wait_dst_d != '0) || (rhaz_wait_write_d != '0);
    if (racc_pop_pass) begin
      rhaz_beats_d = piece_beats(racc.ax.addr[7:6], BeatsW'(racc.ax.len[5:0]) + 1'b1);
      rhaz_blocked_d = rhaz_blocked_d || !racc_issue_ok;
    end else if (hold_release) begin
      rhaz_beats_d = piece_beats(next_beat_q, next_left_q);
    end else if (rhaz_fire) begin
      rhaz_beats_d = piece_beats(2'd0, rhaz_left_q - BeatsW'(rhaz_beats));
    end else begin
      rhaz_beats_d = rhaz_beats;
    end
    rhaz_reserve = rhaz_valid_d && !rhaz_blocked_d && !(rhaz_stay && rhaz_reserved_q) &&
        ring_fits(ring_room_i, rhaz_beats_d);
  end

  assign reserve_o = rhaz_reserve;
  assign reserve_count_o = rhaz_beats_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rhaz_valid_q <= 1'b0;
      rhaz_blocked_q <= 1'b0;
      rhaz_fresh_q <= 1'b0;
      rhaz_reserved_q <= 1'b0;
      rhaz_wait_dst_q <= '0;
      rhaz_wait_write_q <= '0;
    end else begin
      rhaz_valid_q <= rhaz_valid_d;
      rhaz_fresh_q <= racc_pop_pass;
      rhaz_reserved_q <= rhaz_reserve || (rhaz_stay && rhaz_reserved_q);
      rhaz_wait_dst_q <= rhaz_wait_dst_d;
      rhaz_wait_write_q <= rhaz_wait_write_d;
      rhaz_blocked_q <= rhaz_blocked_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (racc_pop_pass) begin
      rhaz_addr_q  <= racc.ax.addr[AddrW-1:6];
      rhaz_left_q  <= BeatsW'(racc.ax.len[5:0]) + 1'b1;
      rhaz_burst_q <= racc.burst;
      rhaz_first_q <= 1'b1;
    end else if (hold_release) begin
      rhaz_addr_q  <= {held_page_i, held_first_i, next_beat_q};
      rhaz_left_q  <= next_left_q;
      rhaz_burst_q <= next_burst_q;
      rhaz_first_q <= 1'b1;
    end else if (rhaz_fire) begin
      rhaz_addr_q  <= next_sector(rhaz_addr_q[BeatAddrW-1:2]);
      rhaz_left_q  <= rhaz_left_q - BeatsW'(rhaz_beats);
      rhaz_first_q <= 1'b0;
    end
    if (rhaz_reserve) begin
      rhaz_gran_q <= ring_head_i;
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      host_vp_ar_valid_o[port] = rhaz_valid_q && !rhaz_blocked_q && rhaz_reserved_q &&
          (rhaz_port == PortW'(port));
      host_vp_ar_o[port] = '{
          piece: HostPieceW'(rhaz_gran_q),
          addr: {rhaz_addr_q, 6'd0},
          len: {rhaz_beats[1:0] - 2'd1, 1'b1}
      };
    end
  end

  // Held reads. A read waits here for its hazards and for every older read of its id to
  // issue, and there is an entry for every read the port can accept, so a waiting read
  // never keeps later reads out of the issue stage.
  always_comb begin
    for (int burst = 0; burst < ReadBursts; burst++) begin
      if (rhaz_to_hold && (rhaz_burst_q == ReadIdxW'(burst))) begin
        hold_valid_d[burst]      = 1'b1;
        hold_wait_dst_d[burst]   = rhaz_wait_dst_q & cmd_dst_live_i;
        hold_wait_write_d[burst] = rhaz_wait_write_q & write_active_i;
      end else begin
        hold_valid_d[burst] = hold_valid_q[burst] &&
            !(hold_pick && (hold_pick_idx == ReadIdxW'(burst)));
        hold_wait_dst_d[burst] = hold_wait_dst_q[burst] & cmd_dst_live_i;
        hold_wait_write_d[burst] = hold_wait_write_q[burst] & write_active_i;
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
      hold_valid_q <= hold_valid_d;
      hold_wait_dst_q <= hold_wait_dst_d;
      hold_wait_write_q <= hold_wait_write_d;
      for (int burst = 0; burst < ReadBursts; burst++) begin
        hold_ready_q[burst] <= hold_valid_d[burst] && (hold_wait_dst_d[burst] == '0) &&
            (hold_wait_write_d[burst] == '0) && issue_ready_i[burst];
      end
    end
  end

  // a held read has issued nothing, so its start and length are those it was accepted with
  always_ff @(posedge clk_i) begin
    if (rhaz_to_hold) begin
      hold_beat_q[rhaz_burst_q] <= rhaz_addr_q[1:0];
      hold_left_q[rhaz_burst_q] <= rhaz_left_q;
    end
  end

  // one ready held read at a time moves to a register in front of the issue stage
  mpim_rr_arb #(
    .NumReq(ReadBursts)
  ) u_hold_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(hold_ready_q),
    .advance_i(hold_pick),
    .grant_o(hold_grant),
    .grant_idx_o(hold_pick_idx),
    .grant_valid_o(hold_pick_any)
  );

  assign hold_pick = hold_pick_any && (!next_valid_q || hold_release);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_burst_q <= '0;
    end else begin
      if (hold_pick || hold_release) begin
        next_valid_q <= hold_pick;
      end
      if (hold_pick) begin
        next_burst_q <= hold_pick_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_pick) begin
      next_beat_q <= hold_beat_q[hold_pick_idx];
      next_left_q <= hold_left_q[hold_pick_idx];
    end
  end

  assign held_burst_o = next_burst_q;

  // granules of each piece
  assign issue_o = rhaz_fire;
  assign issue_gran_o = rhaz_gran_q;
  assign issue_first_o = rhaz_first_q;
  assign issue_last_o = rhaz_done;
  assign issue_burst_o = rhaz_burst_q;

  // activity
  assign hold_new_o = rhaz_valid_q && rhaz_fresh_q &&
      ((rhaz_wait_dst_q != '0) || (rhaz_wait_write_q != '0));
  assign held_o = (rhaz_valid_q && rhaz_blocked_q) || (hold_valid_q != '0);

endmodule
