module mpim_vault_port_formal
  import mpim_pkg::*;
#(
    parameter int unsigned EngineReadTags = DefEngineReadTags,
    parameter int unsigned DeliverBound = 3,
    localparam int unsigned NumIds = 1 << VaultIdW,
    localparam int unsigned EngineTags = 1 << EngineTagW,
    localparam int unsigned OutstandingW = VaultIdW + 1,
    localparam int unsigned DataW = 8,
    localparam int unsigned RequestDepth = 4,
    localparam int unsigned RequestCountW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     vault_aw_ready_i,
    input logic     vault_w_ready_i,
    input vault_b_t vault_b_i,
    input logic     vault_b_valid_i,
    input logic     vault_ar_ready_i,
    input logic [VaultIdW-1:0] vault_r_id_i,
    input logic [DataW-1:0] vault_r_data_i,
    input logic [1:0] vault_r_resp_i,
    input logic vault_r_last_i,
    input logic     vault_r_valid_i,

    input logic       host_vp_ar_valid_i,
    input host_piece_t host_ar_piece_i,
    input logic [DataW-1:0] host_ar_addr_i,
    input beat_idx_t host_ar_len_i,
    input logic       host_vp_r_ready_i,
    input logic       host_vp_aw_valid_i,
    input host_piece_t host_aw_piece_i,
    input beat_idx_t host_aw_len_i,
    input logic       host_vp_w_valid_i,
    input logic       host_w_last_i,

    input logic         fetch_vp_ar_valid_i,
    input engine_tag_t  fetch_ar_tag_i,
    input logic [DataW-1:0] fetch_ar_sector_i,
    input logic         fetch_vp_r_ready_i,

    input logic         wb_vp_aw_valid_i,
    input logic         wb_vp_w_valid_i,
    input logic         wb_w_last_i,

    input logic        seq_vp_rec_valid_i,
    input record_tag_t seq_rec_tag_i,

    // tracked engine tag and beat, constant over a run
    input engine_tag_t tracked_tag_i,
    input beat_idx_t   tracked_beat_i
);

  typedef logic [VaultIdW-1:0] id_t;

  // data and addresses are narrowed, because the vault port only moves them
  vault_r_t vault_r_i;
  piece_req_t host_vp_ar_i;
  piece_req_t host_vp_aw_i;
  vault_w_t host_vp_w_i;
  engine_rreq_t fetch_vp_ar_i;
  sector_addr_t wb_vp_aw_i;
  vault_w_t wb_vp_w_i;
  record_req_t seq_vp_rec_i;

  always_comb begin
    vault_r_i = '0;
    vault_r_i.id = vault_r_id_i;
    vault_r_i.data = beat_data_t'(vault_r_data_i);
    vault_r_i.resp = vault_r_resp_i;
    vault_r_i.last = vault_r_last_i;
    host_vp_ar_i = '0;
    host_vp_ar_i.piece = host_ar_piece_i;
    host_vp_ar_i.addr = addr_t'(host_ar_addr_i);
    host_vp_ar_i.len = host_ar_len_i;
    host_vp_aw_i = '0;
    host_vp_aw_i.piece = host_aw_piece_i;
    host_vp_aw_i.len = host_aw_len_i;
    host_vp_w_i = '0;
    host_vp_w_i.last = host_w_last_i;
    fetch_vp_ar_i.tag = fetch_ar_tag_i;
    fetch_vp_ar_i.sector = sector_addr_t'(fetch_ar_sector_i);
    wb_vp_aw_i = '0;
    wb_vp_w_i = '0;
    wb_vp_w_i.last = wb_w_last_i;
    seq_vp_rec_i = '0;
    seq_vp_rec_i.tag = seq_rec_tag_i;
  end

  // unit under proof
  vault_ax_t vault_aw;
  logic vault_aw_valid;
  vault_w_t vault_w;
  logic vault_w_valid;
  logic vault_b_ready;
  vault_ax_t vault_ar;
  logic vault_ar_valid;
  logic vault_r_ready;
  logic vp_host_ar_ready;
  logic vp_host_r_valid;
  piece_rdata_t vp_host_r;
  logic vp_fetch_ar_ready;
  logic vp_fetch_r_valid;
  engine_rdata_t vp_fetch_r;

  /* verilator lint_off UNUSEDSIGNAL */
  logic vp_host_aw_ready;
  logic vp_host_w_ready;
  logic vp_host_b_valid;
  piece_wrsp_t vp_host_b;
  logic vp_wb_aw_ready;
  logic vp_wb_w_ready;
  logic vp_wb_b_valid;
  logic vp_wb_b_err;
  logic vp_seq_rec_ready;
  logic vp_seq_rec_done_valid;
  record_rsp_t vp_seq_rec_done;
  /* verilator lint_on UNUSEDSIGNAL */

  mpim_vault_port #(
      .EngineReadTags(EngineReadTags)
  ) u_vault_port (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .vault_aw_o(vault_aw),
      .vault_aw_valid_o(vault_aw_valid),
      .vault_aw_ready_i(vault_aw_ready_i),
      .vault_w_o(vault_w),
      .vault_w_valid_o(vault_w_valid),
      .vault_w_ready_i(vault_w_ready_i),
      .vault_b_i(vault_b_i),
      .vault_b_valid_i(vault_b_valid_i),
      .vault_b_ready_o(vault_b_ready),
      .vault_ar_o(vault_ar),
      .vault_ar_valid_o(vault_ar_valid),
      .vault_ar_ready_i(vault_ar_ready_i),
      .vault_r_i(vault_r_i),
      .vault_r_valid_i(vault_r_valid_i),
      .vault_r_ready_o(vault_r_ready),
      .host_vp_ar_valid_i(host_vp_ar_valid_i),
      .host_vp_ar_i(host_vp_ar_i),
      .vp_host_ar_ready_o(vp_host_ar_ready),
      .vp_host_r_valid_o(vp_host_r_valid),
      .vp_host_r_o(vp_host_r),
      .host_vp_r_ready_i(host_vp_r_ready_i),
      .host_vp_aw_valid_i(host_vp_aw_valid_i),
      .host_vp_aw_i(host_vp_aw_i),
      .vp_host_aw_ready_o(vp_host_aw_ready),
      .host_vp_w_valid_i(host_vp_w_valid_i),
      .host_vp_w_i(host_vp_w_i),
      .vp_host_w_ready_o(vp_host_w_ready),
      .vp_host_b_valid_o(vp_host_b_valid),
      .vp_host_b_o(vp_host_b),
      .fetch_vp_ar_valid_i(fetch_vp_ar_valid_i),
      .fetch_vp_ar_i(fetch_vp_ar_i),
      .vp_fetch_ar_ready_o(vp_fetch_ar_ready),
      .vp_fetch_r_valid_o(vp_fetch_r_valid),
      .vp_fetch_r_o(vp_fetch_r),
      .wb_vp_aw_valid_i(wb_vp_aw_valid_i),
      .wb_vp_aw_i(wb_vp_aw_i),
      .vp_wb_aw_ready_o(vp_wb_aw_ready),
      .wb_vp_w_valid_i(wb_vp_w_valid_i),
      .wb_vp_w_i(wb_vp_w_i),
      .vp_wb_w_ready_o(vp_wb_w_ready),
      .vp_wb_b_valid_o(vp_wb_b_valid),
      .vp_wb_b_err_o(vp_wb_b_err),
      .seq_vp_rec_valid_i(seq_vp_rec_valid_i),
      .seq_vp_rec_i(seq_vp_rec_i),
      .vp_seq_rec_ready_o(vp_seq_rec_ready),
      .vp_seq_rec_done_valid_o(vp_seq_rec_done_valid),
      .vp_seq_rec_done_o(vp_seq_rec_done),
      .fetch_vp_r_ready_i(fetch_vp_r_ready_i)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // handshakes
  logic ar_fire;
  logic r_fire;
  logic r_last_fire;
  logic engine_ar_fire;
  logic host_ar_fire;
  logic fetch_beat;
  logic host_beat;
  id_t r_id;

  assign ar_fire = vault_ar_valid && vault_ar_ready_i;
  assign r_fire = vault_r_valid_i && vault_r_ready;
  assign r_last_fire = r_fire && vault_r_i.last;
  assign engine_ar_fire = fetch_vp_ar_valid_i && vp_fetch_ar_ready;
  assign host_ar_fire = host_vp_ar_valid_i && vp_host_ar_ready;
  assign fetch_beat = vp_fetch_r_valid && fetch_vp_r_ready_i;
  assign host_beat = vp_host_r_valid && host_vp_r_ready_i;
  assign r_id = vault_r_i.id;

  // requests taken from the fetch and the host port, in order, until the vault takes them
  logic engine_ar_sent;
  logic host_ar_sent;
  engine_rreq_t [RequestDepth-1:0] engine_request_q;
  host_piece_t [RequestDepth-1:0] host_request_q;
  logic [RequestCountW-1:0] engine_request_count_q;
  logic [RequestCountW-1:0] host_request_count_q;
  engine_rreq_t engine_expect;
  host_piece_t host_expect_piece;

  assign engine_ar_sent = ar_fire && vault_ar.id[VaultIdW-1] == VaultIdEngine;
  assign host_ar_sent = ar_fire && vault_ar.id[VaultIdW-1] == VaultIdHost;
  assign engine_expect = (engine_request_count_q == '0) ? fetch_vp_ar_i : engine_request_q[0];
  assign host_expect_piece = (host_request_count_q == '0) ? host_vp_ar_i.piece
                                                          : host_request_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_request_q <= '0;
      host_request_q <= '0;
      engine_request_count_q <= '0;
      host_request_count_q <= '0;
    end else begin
      if (engine_ar_sent) begin
        for (int slot = 0; slot < RequestDepth - 1; slot++) begin
          engine_request_q[slot] <= engine_request_q[slot+1];
        end
      end
      if (engine_ar_fire) begin
        engine_request_q[engine_request_count_q - RequestCountW'(engine_ar_sent)] <= fetch_vp_ar_i;
      end
      engine_request_count_q <= engine_request_count_q + RequestCountW'(engine_ar_fire)
                              - RequestCountW'(engine_ar_sent);
      if (host_ar_sent) begin
        for (int slot = 0; slot < RequestDepth - 1; slot++) begin
          host_request_q[slot] <= host_request_q[slot+1];
        end
      end
      if (host_ar_fire) begin
        host_request_q[host_request_count_q - RequestCountW'(host_ar_sent)] <= host_vp_ar_i.piece;
      end
      host_request_count_q <= host_request_count_q + RequestCountW'(host_ar_fire)
                            - RequestCountW'(host_ar_sent);
    end
  end

  // the vault as a free slave: one burst per outstanding id, last on the burst's final beat
  logic [NumIds-1:0] id_open_q;
  beat_idx_t [NumIds-1:0] id_len_q;
  beat_idx_t [NumIds-1:0] id_beat_q;
  logic [OutstandingW-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_open_q <= '0;
      id_len_q <= '0;
      id_beat_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (r_fire) begin
        id_beat_q[r_id] <= id_beat_q[r_id] + 1'b1;
        if (vault_r_i.last) begin
          id_open_q[r_id] <= 1'b0;
        end
      end
      if (ar_fire) begin
        id_open_q[vault_ar.id] <= 1'b1;
        id_len_q[vault_ar.id] <= beat_idx_t'(vault_ar.len);
        id_beat_q[vault_ar.id] <= '0;
      end
      outstanding_q <= outstanding_q + OutstandingW'(ar_fire) - OutstandingW'(r_last_fire);
    end
  end

  // axi hold rules on the inputs
  logic r_wait_q;
  vault_r_t r_q;
  logic fetch_ar_wait_q;
  engine_rreq_t fetch_ar_q;
  logic host_ar_wait_q;
  piece_req_t host_ar_q;
  logic ar_wait_q;
  vault_ax_t ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_wait_q <= 1'b0;
      fetch_ar_wait_q <= 1'b0;
      host_ar_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
    end else begin
      r_wait_q <= vault_r_valid_i && !vault_r_ready;
      fetch_ar_wait_q <= fetch_vp_ar_valid_i && !vp_fetch_ar_ready;
      host_ar_wait_q <= host_vp_ar_valid_i && !vp_host_ar_ready;
      ar_wait_q <= vault_ar_valid && !vault_ar_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_q <= vault_r_i;
    fetch_ar_q <= fetch_vp_ar_i;
    host_ar_q <= host_vp_ar_i;
    ar_q <= vault_ar;
  end

  always_comb begin
    if (rst_ni) begin
      assume (!vault_r_valid_i || id_open_q[r_id]);
      assume (!vault_r_valid_i || vault_r_i.last == (id_beat_q[r_id] == id_len_q[r_id]));
      assume (!r_wait_q || (vault_r_valid_i && vault_r_i == r_q));
      assume (!fetch_ar_wait_q || (fetch_vp_ar_valid_i && fetch_vp_ar_i == fetch_ar_q));
      assume (!host_ar_wait_q || (host_vp_ar_valid_i && host_vp_ar_i == host_ar_q));
    end
  end

  // the fetch reuses an engine tag only after its last beat
  logic [EngineTags-1:0] tag_open_q;
  beat_idx_t [EngineTags-1:0] tag_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_open_q <= '0;
      tag_beat_q <= '0;
    end else begin
      if (fetch_beat) begin
        tag_beat_q[vp_fetch_r.tag] <= tag_beat_q[vp_fetch_r.tag] + 1'b1;
        if (vp_fetch_r.last) begin
          tag_open_q[vp_fetch_r.tag] <= 1'b0;
        end
      end
      if (engine_ar_fire) begin
        tag_open_q[fetch_vp_ar_i.tag] <= 1'b1;
        tag_beat_q[fetch_vp_ar_i.tag] <= '0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!fetch_vp_ar_valid_i || !tag_open_q[fetch_vp_ar_i.tag]);
    end
  end

  // the tracked tag and beat stay put
  engine_tag_t tracked_tag_q;
  beat_idx_t tracked_beat_q;

  always_ff @(posedge clk_i) begin
    tracked_tag_q <= tracked_tag_i;
    tracked_beat_q <= tracked_beat_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (tracked_tag_i == tracked_tag_q && tracked_beat_i == tracked_beat_q);
    end
  end

  // the tracked beat as the vault sent it
  id_t tracked_id;
  logic tracked_vault_beat;
  logic tracked_fetch_beat;
  logic tracked_sent_q;
  beat_data_t tracked_data_q;
  logic tracked_err_q;
  logic [BeatIdxW:0] tracked_pending_q;
  logic [1:0] deliver_timer_q;

  assign tracked_id = {VaultIdEngine, tracked_tag_i};
  assign tracked_vault_beat = r_fire && r_id == tracked_id;
  assign tracked_fetch_beat = fetch_beat && vp_fetch_r.tag == tracked_tag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_sent_q <= 1'b0;
      tracked_data_q <= '0;
      tracked_err_q <= 1'b0;
      tracked_pending_q <= '0;
      deliver_timer_q <= '0;
    end else begin
      if (tracked_vault_beat && id_beat_q[r_id] == tracked_beat_i) begin
        tracked_sent_q <= 1'b1;
        tracked_data_q <= vault_r_i.data;
        tracked_err_q <= vault_r_i.resp[1];
      end else if (tracked_fetch_beat && tag_beat_q[tracked_tag_i] == tracked_beat_i) begin
        tracked_sent_q <= 1'b0;
      end
      tracked_pending_q <= tracked_pending_q + (BeatIdxW + 1)'(tracked_vault_beat)
                         - (BeatIdxW + 1)'(tracked_fetch_beat);
      if (tracked_pending_q != '0 && fetch_vp_r_ready_i && !tracked_fetch_beat) begin
        deliver_timer_q <= deliver_timer_q + 1'b1;
      end else begin
        deliver_timer_q <= '0;
      end
    end
  end

  // host beats pass through in the cycle in which the vault gives them
  host_piece_t [NumIds/2-1:0] host_piece_q;
  piece_rdata_t host_arrive;
  logic host_arrive_fire;

  assign host_arrive_fire = r_fire && r_id[VaultIdW-1] == VaultIdHost;

  always_comb begin
    host_arrive.piece = host_piece_q[r_id[VaultIdW-2:0]];
    host_arrive.beat = id_beat_q[r_id];
    host_arrive.data = vault_r_i.data;
    host_arrive.err = vault_r_i.resp[1];
    host_arrive.last = vault_r_i.last;
  end

  always_ff @(posedge clk_i) begin
    if (host_ar_sent) begin
      host_piece_q[vault_ar.id[VaultIdW-2:0]] <= host_expect_piece;
    end
  end

  // the fetch of the earlier contract takes every beat at once
`ifdef MPIM_FORMAL_FETCH_ALWAYS_READY
  always_comb begin
    assume (fetch_vp_r_ready_i);
  end
`endif

  // read properties
`ifdef MPIM_FORMAL_VAULT_AXI
  always_comb begin
    if (rst_ni) begin
      assert (outstanding_q <= OutstandingW'(VaultReadTags));
      assert (!ar_fire || !id_open_q[vault_ar.id]);
      assert (!ar_wait_q || (vault_ar_valid && vault_ar == ar_q));
      assert (!engine_ar_sent || ((engine_request_count_q != '0 || engine_ar_fire)
                                  && vault_ar.id == {VaultIdEngine, engine_expect.tag}
                                  && vault_ar.len == 8'(BeatsPerSector - 1)
                                  && vault_ar.addr == {engine_expect.sector, SectorOffW'(0)}
                                  && vault_ar.burst == AxiBurstIncr
                                  && vault_ar.size == VaultAxiSize));
      assert (!host_ar_sent || host_request_count_q != '0 || host_ar_fire);
      assert (engine_request_count_q <= RequestCountW'(RequestDepth));
      assert (host_request_count_q <= RequestCountW'(RequestDepth));
    end
  end
`endif

`ifdef MPIM_FORMAL_VAULT_ENGINE
  always_comb begin
    if (rst_ni) begin
      assert (!fetch_beat || tag_open_q[vp_fetch_r.tag]);
      assert (!fetch_beat
              || vp_fetch_r.last == (tag_beat_q[vp_fetch_r.tag] == beat_idx_t'(BeatsPerSector - 1)));
      assert (!(tracked_fetch_beat && tag_beat_q[tracked_tag_i] == tracked_beat_i)
              || (tracked_sent_q && vp_fetch_r.data == tracked_data_q
                  && vp_fetch_r.err == tracked_err_q));
      assert (deliver_timer_q < 2'(DeliverBound));
    end
  end
`endif

`ifdef MPIM_FORMAL_VAULT_HOST
  always_comb begin
    if (rst_ni) begin
      assert (host_beat == host_arrive_fire);
      assert (!host_beat || vp_host_r == host_arrive);
    end
  end
`endif

endmodule
