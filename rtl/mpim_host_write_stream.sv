module mpim_host_write_stream
  import mpim_pkg::*;
  import mpim_host_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned HoldPieces = 4,
  parameter int unsigned HoldPieceBeats = 4,
  localparam int unsigned PortW = $clog2(NumPorts),
  localparam int unsigned HoldIdxW = (HoldPieces > 1) ? $clog2(HoldPieces) : 1,
  localparam int unsigned HoldBeatW = $clog2(HoldPieceBeats)
) (
  input logic clk_i,
  input logic rst_ni,

  // piece whose aw is taken, streamed after the one in flight
  output logic                takes_aw_o,
  output logic                buffer_busy_o,
  input  logic                aw_fire_i,
  input  logic [   PortW-1:0] aw_port_i,
  input  logic [         1:0] aw_beats_m1_i,
  input  logic                aw_hold_i,
  input  logic [HoldIdxW-1:0] aw_hold_idx_i,

  // data from the head of the write buffer or from a hold entry
  input  host_wbeat_t                 buffer_beat_i,
  output logic                        buffer_pop_low_o,
  output logic                        buffer_pop_high_o,
  output logic        [ HoldIdxW-1:0] hold_idx_o,
  output logic        [HoldBeatW-1:0] hold_beat_o,
  input  host_wbeat_t                 hold_beat_i,
  output logic                        release_o,

  // w beats to the vault ports
  output logic     [NumPorts-1:0] host_vp_w_valid_o,
  output vault_w_t [NumPorts-1:0] host_vp_w_o,
  input  logic     [NumPorts-1:0] vp_host_w_ready_i
);

  localparam int unsigned HalfDataW = HostDataW / 2;
  localparam int unsigned HalfStrbW = HostStrbW / 2;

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
  logic stream_hold_q;
  logic [HoldIdxW-1:0] stream_hold_idx_q;
  logic stream_next_hold_q;
  logic [HoldIdxW-1:0] stream_next_hold_idx_q;

  assign stream_on_last = stream_active_q && (stream_beat_q == stream_last_q);
  assign takes_aw_o = !stream_next_valid_q && (!stream_active_q || stream_on_last);
  assign buffer_busy_o = (stream_active_q && !stream_hold_q) ||
      (stream_next_valid_q && !stream_next_hold_q);

  assign stream_fire = stream_active_q && vp_host_w_ready_i[stream_port_q];
  assign stream_finish = stream_fire && stream_on_last;
  assign buffer_pop_low_o = stream_fire && !stream_hold_q && !stream_beat_q[0];
  assign buffer_pop_high_o = stream_fire && !stream_hold_q && stream_beat_q[0];
  assign release_o = stream_finish && stream_hold_q;
  assign hold_idx_o = stream_hold_idx_q;
  assign hold_beat_o = HoldBeatW'(stream_beat_q[BeatIdxW-1:1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_next_valid_q <= 1'b0;
    end else if (!stream_active_q || stream_finish) begin
      stream_active_q <= stream_next_valid_q || aw_fire_i;
      stream_next_valid_q <= 1'b0;
    end else if (aw_fire_i) begin
      stream_next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stream_active_q || stream_finish) begin
      stream_beat_q <= '0;
      if (stream_next_valid_q) begin
        stream_port_q <= stream_next_port_q;
        stream_last_q <= stream_next_last_q;
        stream_hold_q <= stream_next_hold_q;
        stream_hold_idx_q <= stream_next_hold_idx_q;
      end else begin
        stream_port_q <= aw_port_i;
        stream_last_q <= {aw_beats_m1_i, 1'b1};
        stream_hold_q <= aw_hold_i;
        stream_hold_idx_q <= aw_hold_idx_i;
      end
    end else begin
      if (stream_fire) begin
        stream_beat_q <= stream_beat_q + 1'b1;
      end
      if (aw_fire_i) begin
        stream_next_port_q <= aw_port_i;
        stream_next_last_q <= {aw_beats_m1_i, 1'b1};
        stream_next_hold_q <= aw_hold_i;
        stream_next_hold_idx_q <= aw_hold_idx_i;
      end
    end
  end

  // streamed beat, from a hold entry or the write buffer
  host_wbeat_t stream_beat;

  assign stream_beat = stream_hold_q ? hold_beat_i : buffer_beat_i;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      host_vp_w_valid_o[port] = stream_active_q && (stream_port_q == PortW'(port));
      host_vp_w_o[port] = '{
          data: stream_beat_q[0] ? stream_beat.data[HostDataW-1:HalfDataW]
                                 : stream_beat.data[HalfDataW-1:0],
          strb: stream_beat_q[0] ? stream_beat.strb[HostStrbW-1:HalfStrbW]
                                 : stream_beat.strb[HalfStrbW-1:0],
          last: stream_on_last
      };
    end
  end

endmodule
