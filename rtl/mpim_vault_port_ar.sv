module mpim_vault_port_ar
  import mpim_pkg::*;
#(
  localparam int unsigned HostTagW = VaultIdW - 1
) (
  input logic clk_i,
  input logic rst_ni,

  // vault ar
  output vault_ax_t vault_ar_o,
  output logic      vault_ar_valid_o,
  input  logic      vault_ar_ready_i,

  // host pieces and engine sector reads
  input  logic         host_vp_ar_valid_i,
  input  piece_req_t   host_vp_ar_i,
  output logic         vp_host_ar_ready_o,
  input  logic         fetch_vp_ar_valid_i,
  input  engine_rreq_t fetch_vp_ar_i,
  output logic         vp_fetch_ar_ready_o,

  // r beats taken, and the piece and beat of a host one
  input  logic                r_take_i,
  input  logic                r_last_i,
  input  logic                r_host_take_i,
  input  logic [HostTagW-1:0] r_host_tag_i,
  output host_piece_t         r_host_piece_o,
  output beat_idx_t           r_host_beat_o
);

  localparam int unsigned HostReadTags = 1 << HostTagW;
  localparam int unsigned ReadCountW = $clog2(VaultReadTags + 1);

  logic ar_room_q;
  logic [ReadCountW-1:0] reads_out_q;
  logic [ReadCountW-1:0] reads_out_d;
  logic ar_hold_q;
  logic ar_hold_host_q;
  logic ar_engine_turn_q;
  logic ar_host_eligible;
  logic ar_grant_host;
  logic ar_valid;
  logic ar_handshake;
  logic ar_host_handshake;
  logic ar_engine_handshake;
  logic [HostTagW-1:0] host_tag_next;
  logic host_tag_next_valid;
  beat_idx_t [HostReadTags-1:0] host_beat_q;

  // ar is a pass-through, so a request shown to the vault keeps its source and
  // tag until it is taken
  assign ar_host_eligible = host_vp_ar_valid_i && host_tag_next_valid;
  assign ar_grant_host = ar_hold_q ? ar_hold_host_q
                                   : ar_host_eligible &&
                                     !(fetch_vp_ar_valid_i && ar_engine_turn_q);
  assign ar_valid = ar_room_q && (ar_grant_host ? ar_host_eligible : fetch_vp_ar_valid_i);
  assign ar_handshake = ar_valid && vault_ar_ready_i;
  assign ar_host_handshake = ar_handshake && ar_grant_host;
  assign ar_engine_handshake = ar_handshake && !ar_grant_host;

  assign vault_ar_valid_o = ar_valid;
  assign vp_host_ar_ready_o = ar_host_handshake;
  assign vp_fetch_ar_ready_o = ar_engine_handshake;

  always_comb begin
    vault_ar_o.size  = VaultAxiSize;
    vault_ar_o.burst = AxiBurstIncr;
    if (ar_grant_host) begin
      vault_ar_o.id   = {VaultIdHost, host_tag_next};
      vault_ar_o.addr = host_vp_ar_i.addr;
      vault_ar_o.len  = 8'(host_vp_ar_i.len);
    end else begin
      vault_ar_o.id   = {VaultIdEngine, fetch_vp_ar_i.tag};
      vault_ar_o.addr = {fetch_vp_ar_i.sector, SectorOffW'(0)};
      vault_ar_o.len  = 8'(BeatsPerSector - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q <= 1'b0;
      ar_hold_host_q <= 1'b0;
    end else begin
      ar_hold_q <= ar_valid && !vault_ar_ready_i;
      ar_hold_host_q <= ar_grant_host;
    end
  end

  // reads outstanding, engine and host together. A request on show is never
  // withdrawn, because the count only falls while it waits. The room flop
  // resets low, so no read is shown while reset is asserted.
  always_comb begin
    reads_out_d = reads_out_q;
    if (ar_handshake) begin
      reads_out_d = reads_out_d + 1'b1;
    end
    if (r_take_i && r_last_i) begin
      reads_out_d = reads_out_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_out_q <= '0;
      ar_room_q   <= 1'b0;
    end else begin
      reads_out_q <= reads_out_d;
      ar_room_q   <= reads_out_d < ReadCountW'(VaultReadTags);
    end
  end

  // the engine wins the next contested grant after the host passed it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_engine_turn_q <= 1'b0;
    end else if (ar_engine_handshake) begin
      ar_engine_turn_q <= 1'b0;
    end else if (ar_host_handshake && fetch_vp_ar_valid_i) begin
      ar_engine_turn_q <= 1'b1;
    end
  end

  // host read tags, held while a host read is on show
  mpim_vault_port_tags u_host_tags (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .next_tag_o(host_tag_next),
    .next_valid_o(host_tag_next_valid),
    .keep_i(ar_valid && ar_grant_host && !vault_ar_ready_i),
    .take_i(ar_host_handshake),
    .take_piece_i(host_vp_ar_i.piece),
    .free_i(r_host_take_i && r_last_i),
    .free_tag_i(r_host_tag_i),
    .lookup_tag_i(r_host_tag_i),
    .lookup_piece_o(r_host_piece_o)
  );

  // beat of each host piece, so the host port can place it without a lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_beat_q <= '0;
    end else begin
      for (int tag = 0; tag < HostReadTags; tag++) begin
        if (ar_host_handshake && (host_tag_next == HostTagW'(tag))) begin
          host_beat_q[tag] <= '0;
        end else if (r_host_take_i && (r_host_tag_i == HostTagW'(tag))) begin
          host_beat_q[tag] <= host_beat_q[tag] + 1'b1;
        end
      end
    end
  end

  assign r_host_beat_o = host_beat_q[r_host_tag_i];

endmodule
