module mpim_host_write_accept
  import mpim_pkg::*;
  import mpim_host_pkg::*;
#(
  parameter logic [AddrW-1:0] ApertureBase = DefApertureBase,
  parameter int unsigned ReadBursts = 32,
  parameter int unsigned WriteBursts = 16,
  parameter int unsigned WriteBufferBeats = 8,
  localparam int unsigned WriteIdxW = $clog2(WriteBursts),
  localparam int unsigned WriteMaskW = ReadBursts + WriteBursts,
  localparam int unsigned WriteBufCountW = $clog2(WriteBufferBeats + 1),
  localparam int unsigned PendingDescs = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // host aw and w, whose id goes to the response order
  /* verilator lint_off UNUSEDSIGNAL */
  input  host_ax_t host_aw_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic     host_aw_valid_i,
  output logic     host_aw_ready_o,
  input  host_w_t  host_w_i,
  input  logic     host_w_valid_i,
  output logic     host_w_ready_o,

  // write entry for the burst, and what was taken
  input  logic                 write_free_i,
  input  logic [WriteIdxW-1:0] write_alloc_idx_i,
  output logic                 take_o,
  output write_kind_e          take_kind_o,
  output logic [          3:0] take_first_o,
  output logic [          3:0] take_last_o,
  output logic                 wdone_o,
  output logic [WriteIdxW-1:0] wdone_idx_o,

  // host accesses ahead of each write
  input logic [ ReadBursts-1:0] read_active_i,
  input logic [WriteBursts-1:0] write_active_i,

  // descriptor acceptance held for an apb write, and descriptors not yet handed over
  input  logic desc_hold_i,
  output logic desc_open_o,

  // destinations of the descriptors not yet handed to the sequencer, oldest first
  input  logic                                desc_resolve_i,
  output logic         [PendingDescs-1:0]     pending_valid_o,
  output sector_addr_t [PendingDescs-1:0]     pending_first_o,
  output sector_addr_t [PendingDescs-1:0]     pending_last_o,

  // accept head
  output logic                  head_valid_o,
  output write_kind_e           head_kind_o,
  output logic [ WriteIdxW-1:0] head_entry_o,
  output beat_addr_t            head_addr_o,
  output logic [           5:0] head_len_o,
  output logic [           3:0] head_first_o,
  output logic [           3:0] head_last_o,
  output logic [     DescW-1:0] head_data_o,
  output logic [WriteMaskW-1:0] head_mask_o,
  input  logic                  head_pop_i,

  // write data buffer
  output logic                      wbuf_valid_o,
  output host_wbeat_t               wbuf_head_o,
  output logic [WriteBufCountW-1:0] wbuf_low_count_o,
  input  logic                      wbuf_pop_low_i,
  input  logic                      wbuf_pop_high_i
);

  localparam int unsigned AheadW = 2;

  typedef logic [WriteIdxW-1:0] write_idx_t;
  typedef logic [AheadW-1:0] ahead_t;

  typedef struct packed {
    write_kind_e kind;
    write_idx_t entry;
    beat_addr_t addr;
    logic [5:0] len;
    logic [3:0] first;
    logic [3:0] last;
    logic [DescW-1:0] data;
  } write_accept_t;

  logic aw_open_q;
  write_kind_e aw_kind;
  logic aw_aperture;
  logic aw_legal;
  logic aw_take;
  logic desc_take;
  logic w_take;
  logic wacc_push_ready;
  write_accept_t wacc_push_data;
  write_accept_t wacc;
  /* verilator lint_off UNUSED */
  // writes are checked in order with descriptors, so they need no count
  ahead_t wacc_ahead;
  // fill of the accept stage, which its ready already covers
  logic [1:0] wacc_count;
  /* verilator lint_on UNUSED */
  logic wroute_active_q;
  logic wroute_discard_q;
  write_idx_t wroute_entry_q;
  logic wbuf_push;
  logic wbuf_ready;

  assign aw_legal = burst_legal(
      host_aw_i.addr[11:0], host_aw_i.len, host_aw_i.size, host_aw_i.burst
  );

  assign aw_aperture = (host_aw_i.addr[AddrW-1:12] == ApertureBase[AddrW-1:12]);

  always_comb begin
    if (aw_aperture) begin
      aw_kind = (aw_legal && (host_aw_i.len == '0) && (&host_w_i.strb)) ? WriteKindDesc :
          WriteKindError;
    end else begin
      aw_kind = aw_legal ? WriteKindPass : WriteKindError;
    end
  end

  // awready and wready are held low by a reset flop until the first clock edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= 1'b0;
    end else begin
      aw_open_q <= 1'b1;
    end
  end

  // An illegal burst outside the aperture waits for buffer room like a legal one, and the
  // descriptor hold stops every write to the aperture whatever its strobes. Both keep awready
  // and wready clear of the legality adder and of the 64-byte strobe AND.
  assign aw_take = aw_open_q && !wroute_active_q && host_aw_valid_i && host_w_valid_i &&
      wacc_push_ready && write_free_i && (aw_aperture ? !desc_hold_i : wbuf_ready);
  assign desc_take = aw_take && (aw_kind == WriteKindDesc);
  assign host_aw_ready_o = aw_take;
  assign host_w_ready_o = wroute_active_q ? (wroute_discard_q || wbuf_ready) : aw_take;
  assign w_take = host_w_valid_i && host_w_ready_o;
  assign wbuf_push = w_take && (wroute_active_q ? !wroute_discard_q : (aw_kind == WriteKindPass));

  assign take_o = aw_take;
  assign take_kind_o = aw_kind;
  assign take_first_o = wacc_push_data.first;
  assign take_last_o = wacc_push_data.last;
  assign wdone_o = w_take && host_w_i.last;
  assign wdone_idx_o = wroute_active_q ? wroute_entry_q : write_alloc_idx_i;

  // later beats of a burst follow its first one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wroute_active_q <= 1'b0;
    end else if (w_take) begin
      wroute_active_q <= !host_w_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      wroute_discard_q <= (aw_kind != WriteKindPass);
      wroute_entry_q   <= write_alloc_idx_i;
    end
  end

  assign wacc_push_data = '{
          kind: aw_kind,
          entry: write_alloc_idx_i,
          addr: host_aw_i.addr[AddrW-1:6],
          len: host_aw_i.len[5:0],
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
    .push_mask_i({read_active_i, write_active_i}),
    .push_ahead_i('0),
    .push_ready_o(wacc_push_ready),
    .pop_valid_o(head_valid_o),
    .pop_data_o(wacc),
    .pop_mask_o(head_mask_o),
    .pop_ahead_o(wacc_ahead),
    .pop_ready_i(head_pop_i),
    .mask_clear_i({~read_active_i, ~write_active_i}),
    .ahead_mask_set_i('0),
    .ahead_dec_i(1'b0),
    .count_o(wacc_count)
  );

  // destination of each descriptor from its acceptance until its hand-off, in the ring
  // order of acceptance. The accept stage and the issue stage hold at most three.
  logic [1:0] pending_head_q;
  logic [1:0] pending_tail_q;
  logic [1:0] pending_head;
  logic desc_open_q;
  logic [SectorCntW-2:0] desc_last_offset;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the length and the destination are needed here
  descriptor_t desc_in;
  /* verilator lint_on UNUSEDSIGNAL */

  if ((MaxLenBytes != (1 << (LenW - 1))) ||
      (MaxSectors != (1 << (SectorCntW - 1)))) begin : g_bad_len
    $error("the last destination sector assumes a power-of-two MaxLenBytes and MaxSectors");
  end

  // The last sector lies (length - 1) >> 8 sectors on for 1 to MaxLenBytes bytes, and a longer
  // descriptor spans MaxSectors. This avoids the sector count and a second adder on the w path.
  assign desc_in = descriptor_t'(host_w_i.data);
  assign desc_last_offset = (desc_in.length[31:LenW-1] != '0) ? '1 :
      (SectorCntW - 1)'((desc_in.length[LenW-2:0] - 1'b1) >> SectorOffW);
  assign pending_head = pending_head_q + 2'(desc_resolve_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_valid_o <= '0;
      desc_open_q     <= 1'b0;
    end else begin
      if (desc_take) begin
        pending_tail_q <= pending_tail_q + 1'b1;
        pending_valid_o[pending_tail_q] <= (desc_in.length != '0);
      end
      if (desc_resolve_i) begin
        pending_head_q <= pending_head;
        pending_valid_o[pending_head_q] <= 1'b0;
      end
      desc_open_q <= desc_take || (pending_head != pending_tail_q);
    end
  end

  // registered, so it rises the cycle after the descriptor's handshake
  assign desc_open_o = desc_open_q;

  always_ff @(posedge clk_i) begin
    if (desc_take) begin
      pending_first_o[pending_tail_q] <= desc_in.dst_addr[AddrW-1:SectorOffW];
      pending_last_o[pending_tail_q] <= desc_in.dst_addr[AddrW-1:SectorOffW] +
          SectorAddrW'(desc_last_offset);
    end
  end

  assign head_kind_o = wacc.kind;
  assign head_entry_o = wacc.entry;
  assign head_addr_o = wacc.addr;
  assign head_len_o = wacc.len;
  assign head_first_o = wacc.first;
  assign head_last_o = wacc.last;
  assign head_data_o = wacc.data;

  mpim_host_write_buffer #(
    .Beats(WriteBufferBeats)
  ) u_wbuf (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(wbuf_push),
    .push_beat_i('{data: host_w_i.data, strb: host_w_i.strb}),
    .ready_o(wbuf_ready),
    .head_valid_o(wbuf_valid_o),
    .head_o(wbuf_head_o),
    .pop_low_i(wbuf_pop_low_i),
    .pop_high_i(wbuf_pop_high_i),
    .low_count_o(wbuf_low_count_o)
  );

endmodule
