// channel structs are bound whole, and only some of their fields are checked
/* verilator lint_off UNUSEDSIGNAL */
// disable iff samples the asynchronous reset, which is intended here
/* verilator lint_off SYNCASYNCNET */
module mpim_vault_port_checker
  import mpim_pkg::*;
#(
  parameter int unsigned EngineReadTags = DefEngineReadTags
) (
  input logic clk_i,
  input logic rst_ni,

  input vault_ax_t vault_aw_o,
  input logic      vault_aw_valid_o,
  input logic      vault_aw_ready_i,
  input vault_w_t  vault_w_o,
  input logic      vault_w_valid_o,
  input logic      vault_w_ready_i,
  input vault_b_t  vault_b_i,
  input logic      vault_b_valid_i,
  input logic      vault_b_ready_o,
  input vault_ax_t vault_ar_o,
  input logic      vault_ar_valid_o,
  input logic      vault_ar_ready_i,
  input vault_r_t  vault_r_i,
  input logic      vault_r_valid_i,
  input logic      vault_r_ready_o,

  input logic         host_vp_ar_valid_i,
  input piece_req_t   host_vp_ar_i,
  input logic         vp_host_ar_ready_o,
  input logic         vp_host_r_valid_o,
  input piece_rdata_t vp_host_r_o,
  input logic         host_vp_r_ready_i,
  input logic         host_vp_aw_valid_i,
  input piece_req_t   host_vp_aw_i,
  input logic         vp_host_aw_ready_o,
  input vault_w_t     host_vp_w_i,
  input logic         vp_host_w_ready_o,
  input logic         vp_host_b_valid_o,

  input logic          fetch_vp_ar_valid_i,
  input engine_rreq_t  fetch_vp_ar_i,
  input logic          vp_fetch_ar_ready_o,
  input logic          vp_fetch_r_valid_o,
  input engine_rdata_t vp_fetch_r_o,
  input logic          fetch_vp_r_ready_i,
  input logic          fetch_r_skid_valid_q,

  input logic         wb_vp_aw_valid_i,
  input sector_addr_t wb_vp_aw_i,
  input logic         vp_wb_aw_ready_o,
  input vault_w_t     wb_vp_w_i,
  input logic         vp_wb_w_ready_o,
  input logic         vp_wb_b_valid_o,

  input logic vp_seq_rec_ready_o,
  input logic vp_seq_rec_done_valid_o,

  input logic [2:0] record_queue_count,
  input logic [5:0] record_tag_count,
  input logic       record_tag_push_ready,
  input logic       w_last,
  input logic       aw_grant,
  input logic       order_push_ready,
  input logic [1:0] order_count
);

  localparam int unsigned HostReadTags = 1 << (VaultIdW - 1);
  localparam int unsigned RecordQueueDepth = 4;
  localparam int unsigned RecordsInFlight = 32;
  localparam int unsigned AwTrackDepth = 8;
  localparam int unsigned AwTrackW = 3;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  logic ar_handshake;
  logic r_handshake;

  assign aw_handshake = vault_aw_valid_o && vault_aw_ready_i;
  assign w_handshake  = vault_w_valid_o && vault_w_ready_i;
  assign b_handshake  = vault_b_valid_i && vault_b_ready_o;
  assign ar_handshake = vault_ar_valid_o && vault_ar_ready_i;
  assign r_handshake  = vault_r_valid_i && vault_r_ready_o;

  // open from the first clock edge after reset
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // quiet in reset
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni |->
    !vault_aw_valid_o && !vault_w_valid_o && !vault_b_ready_o && !vault_ar_valid_o &&
    !vault_r_ready_o && !vp_host_ar_ready_o && !vp_host_r_valid_o && !vp_host_aw_ready_o &&
    !vp_host_w_ready_o && !vp_host_b_valid_o && !vp_fetch_ar_ready_o && !vp_fetch_r_valid_o &&
    !vp_wb_aw_ready_o && !vp_wb_w_ready_o && !vp_wb_b_valid_o && !vp_seq_rec_ready_o &&
    !vp_seq_rec_done_valid_o);

  // vault master handshakes
  assert property (vault_aw_valid_o && !vault_aw_ready_i |=> vault_aw_valid_o && $stable(
      vault_aw_o
  ));
  assert property (vault_w_valid_o && !vault_w_ready_i |=> vault_w_valid_o && $stable(vault_w_o));
  assert property (vault_ar_valid_o && !vault_ar_ready_i |=> vault_ar_valid_o && $stable(
      vault_ar_o
  ));
  assert property (vault_aw_valid_o |-> vault_aw_o.size == VaultAxiSize &&
                   vault_aw_o.burst == AxiBurstIncr && vault_aw_o.len < 8'(BeatsPerSector));
  assert property (vault_ar_valid_o |-> vault_ar_o.size == VaultAxiSize &&
                   vault_ar_o.burst == AxiBurstIncr && vault_ar_o.len < 8'(BeatsPerSector));
  assert property (open_q |-> vault_b_ready_o);

  // host read data toward the host port, passed through from a vault that holds its beat
  assert property (vault_r_valid_i && !vault_r_ready_o |=> vault_r_valid_i && $stable(vault_r_i));
  assert property (vp_host_r_valid_o && !host_vp_r_ready_i |=> vp_host_r_valid_o && $stable(
      vp_host_r_o
  ));
  assert property (vault_r_valid_i && vault_r_i.id[VaultIdW-1] |-> vp_host_r_valid_o &&
                   vault_r_ready_o == host_vp_r_ready_i);

  // sources hold their requests, which the ar pass-through relies on
  assert property (host_vp_ar_valid_i && !vp_host_ar_ready_o |=> host_vp_ar_valid_i && $stable(
      host_vp_ar_i
  ));
  assert property (fetch_vp_ar_valid_i && !vp_fetch_ar_ready_o |=> fetch_vp_ar_valid_i && $stable(
      fetch_vp_ar_i
  ));
  assert property (host_vp_aw_valid_i && !vp_host_aw_ready_o |=> host_vp_aw_valid_i && $stable(
      host_vp_aw_i
  ));
  assert property (wb_vp_aw_valid_i && !vp_wb_aw_ready_o |=> wb_vp_aw_valid_i && $stable(
      wb_vp_aw_i
  ));

  // w beats against aw lengths
  logic [7:0] aw_len_q[AwTrackDepth];
  logic [AwTrackW-1:0] aw_count_q;
  logic [AwTrackW-1:0] w_burst_q;
  logic [7:0] w_beat_q;
  logic w_ahead;
  logic [7:0] w_expected_len;
  logic [AwTrackW-1:0] aw_lead;

  assign aw_lead = aw_count_q - w_burst_q;
  assign w_ahead = w_burst_q == aw_count_q;
  assign w_expected_len = w_ahead ? vault_aw_o.len : aw_len_q[w_burst_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_burst_q  <= '0;
      w_beat_q   <= '0;
    end else begin
      if (aw_handshake) begin
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (w_handshake) begin
        w_beat_q <= vault_w_o.last ? '0 : w_beat_q + 1'b1;
        if (vault_w_o.last) begin
          w_burst_q <= w_burst_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_handshake) begin
      aw_len_q[aw_count_q] <= vault_aw_o.len;
    end
  end

  assert property (w_handshake && w_ahead |-> vault_aw_valid_o);
  assert property (w_handshake |-> vault_w_o.last == (w_beat_q == w_expected_len));
  assert property (aw_lead < AwTrackW'(AwTrackDepth / 2) || aw_lead == '1);
  assert property (w_handshake |-> aw_lead != '1);

  // the aw order runs at most one burst ahead of w
  assert property (aw_grant |-> order_push_ready);
  assert property (order_count == 2'd2 |-> w_last);

  // sources mark the same last beat that the port counts
  assert property (vp_host_w_ready_o |-> host_vp_w_i.last == w_last);
  assert property (vp_wb_w_ready_o |-> wb_vp_w_i.last == w_last);

  // outstanding ids
  logic [VaultReadTags-1:0] engine_read_q;
  logic [VaultReadTags-1:0] host_read_q;
  logic [VaultReadTags-1:0] host_write_q;
  logic [15:0] engine_write_count_q;
  logic [15:0] record_write_count_q;
  logic [4:0] ar_tag;
  logic [4:0] aw_tag;
  logic [4:0] r_tag;
  logic [4:0] b_tag;
  logic ar_host;
  logic r_host;

  assign ar_tag  = vault_ar_o.id[4:0];
  assign aw_tag  = vault_aw_o.id[4:0];
  assign r_tag   = vault_r_i.id[4:0];
  assign b_tag   = vault_b_i.id[4:0];
  assign ar_host = vault_ar_o.id[VaultIdW-1];
  assign r_host  = vault_r_i.id[VaultIdW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_read_q <= '0;
      host_read_q <= '0;
      host_write_q <= '0;
      engine_write_count_q <= '0;
      record_write_count_q <= '0;
    end else begin
      if (r_handshake && vault_r_i.last) begin
        if (r_host) begin
          host_read_q[r_tag] <= 1'b0;
        end else begin
          engine_read_q[r_tag] <= 1'b0;
        end
      end
      if (ar_handshake) begin
        if (ar_host) begin
          host_read_q[ar_tag] <= 1'b1;
        end else begin
          engine_read_q[ar_tag] <= 1'b1;
        end
      end
      if (b_handshake && vault_b_i.id[VaultIdW-1]) begin
        host_write_q[b_tag] <= 1'b0;
      end
      if (aw_handshake && vault_aw_o.id[VaultIdW-1]) begin
        host_write_q[aw_tag] <= 1'b1;
      end
      engine_write_count_q <= engine_write_count_q +
          16'(aw_handshake && vault_aw_o.id == VaultAwIdEngine) -
          16'(b_handshake && vault_b_i.id == VaultAwIdEngine);
      record_write_count_q <= record_write_count_q +
          16'(aw_handshake && vault_aw_o.id == VaultAwIdRecord) -
          16'(b_handshake && vault_b_i.id == VaultAwIdRecord);
    end
  end

  // the engine limit is a register of the fetch, the port caps the total at 32
  assert property (ar_handshake && !ar_host |-> !engine_read_q[ar_tag]);
  assert property (ar_handshake && ar_host |-> 32'(ar_tag) < HostReadTags && !host_read_q[ar_tag]);
  assert property ($countones(engine_read_q) + $countones(host_read_q) <= VaultReadTags);
  assert property (ar_handshake |-> $countones(
      engine_read_q
  ) + $countones(
      host_read_q
  ) < VaultReadTags);

  // engine read data waits for the fetch, and rready falls for it only with the skid full
  assert property (vp_fetch_r_valid_o && !fetch_vp_r_ready_i |=> vp_fetch_r_valid_o && $stable(
      vp_fetch_r_o
  ));
  assert property (vault_r_valid_i && !r_host && !vault_r_ready_o && rst_ni |->
      fetch_r_skid_valid_q);
  assert property (fetch_r_skid_valid_q |-> vp_fetch_r_valid_o);
  assert property (aw_handshake |-> vault_aw_o.id == VaultAwIdEngine ||
                   vault_aw_o.id == VaultAwIdRecord || vault_aw_o.id[VaultIdW-1]);
  assert property (aw_handshake && vault_aw_o.id[VaultIdW-1] |-> !host_write_q[aw_tag]);
  assert property (r_handshake |-> (r_host ? host_read_q[r_tag] : engine_read_q[r_tag]));
  assert property (b_handshake && vault_b_i.id[VaultIdW-1] |-> host_write_q[b_tag]);
  assert property (b_handshake && vault_b_i.id == VaultAwIdEngine |-> engine_write_count_q != '0);
  assert property (b_handshake && vault_b_i.id == VaultAwIdRecord |-> record_write_count_q != '0);
  assert property (b_handshake |-> vault_b_i.id == VaultAwIdEngine ||
                   vault_b_i.id == VaultAwIdRecord || vault_b_i.id[VaultIdW-1]);

  // record queues
  assert property (32'(record_queue_count) <= RecordQueueDepth);
  assert property (open_q |-> vp_seq_rec_ready_o == (32'(record_queue_count) < RecordQueueDepth));
  assert property (32'(record_tag_count) <= RecordsInFlight);
  assert property (32'(record_tag_count) >= 32'(record_write_count_q));
  assert property (record_tag_push_ready == (32'(record_tag_count) < RecordsInFlight));

  // engine keeps every other ar grant while it waits
  logic engine_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_passed_q <= 1'b0;
    end else if (vp_fetch_ar_ready_o) begin
      engine_passed_q <= 1'b0;
    end else if (vp_host_ar_ready_o && fetch_vp_ar_valid_i) begin
      engine_passed_q <= 1'b1;
    end
  end

  assert property (!(engine_passed_q && fetch_vp_ar_valid_i && vp_host_ar_ready_o));

  // cover points
  cover property ($countones(engine_read_q) == EngineReadTags);
  cover property ($countones(engine_read_q) + $countones(host_read_q) == VaultReadTags);
  cover property (vp_fetch_r_valid_o && !fetch_vp_r_ready_i);
  cover property ($countones(host_write_q) == VaultReadTags);
  cover property (vault_r_valid_i && !vault_r_ready_o);
  cover property (host_vp_ar_valid_i && fetch_vp_ar_valid_i && vp_fetch_ar_ready_o);
  cover property (aw_grant && order_count == 2'd1);
  cover property (32'(record_queue_count) == RecordQueueDepth);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mpim_vault_port mpim_vault_port_checker #(.EngineReadTags(EngineReadTags)) u_checker (.*);
