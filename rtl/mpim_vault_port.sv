module mpim_vault_port
  import mpim_pkg::*;
#(
  /* verilator lint_off UNUSEDPARAM */
  // the engine limit is enforced by the fetch from its register, the port only caps the total
  parameter int unsigned EngineReadTags = DefEngineReadTags
  /* verilator lint_on UNUSEDPARAM */
) (
  input logic clk_i,
  input logic rst_ni,

  // vault axi master
  output vault_ax_t vault_aw_o,
  output logic      vault_aw_valid_o,
  input  logic      vault_aw_ready_i,
  output vault_w_t  vault_w_o,
  output logic      vault_w_valid_o,
  input  logic      vault_w_ready_i,
  input  vault_b_t  vault_b_i,
  input  logic      vault_b_valid_i,
  output logic      vault_b_ready_o,
  output vault_ax_t vault_ar_o,
  output logic      vault_ar_valid_o,
  input  logic      vault_ar_ready_i,
  input  vault_r_t  vault_r_i,
  input  logic      vault_r_valid_i,
  output logic      vault_r_ready_o,

  // host pieces
  input  logic         host_vp_ar_valid_i,
  input  piece_req_t   host_vp_ar_i,
  output logic         vp_host_ar_ready_o,
  output logic         vp_host_r_valid_o,
  output piece_rdata_t vp_host_r_o,
  input  logic         host_vp_r_ready_i,
  input  logic         host_vp_aw_valid_i,
  input  piece_req_t   host_vp_aw_i,
  output logic         vp_host_aw_ready_o,
  input  logic         host_vp_w_valid_i,
  input  vault_w_t     host_vp_w_i,
  output logic         vp_host_w_ready_o,
  output logic         vp_host_b_valid_o,
  output piece_wrsp_t  vp_host_b_o,

  // engine sector reads
  input  logic          fetch_vp_ar_valid_i,
  input  engine_rreq_t  fetch_vp_ar_i,
  output logic          vp_fetch_ar_ready_o,
  output logic          vp_fetch_r_valid_o,
  output engine_rdata_t vp_fetch_r_o,

  // engine sector writes
  input  logic         wb_vp_aw_valid_i,
  input  sector_addr_t wb_vp_aw_i,
  output logic         vp_wb_aw_ready_o,
  input  logic         wb_vp_w_valid_i,
  input  vault_w_t     wb_vp_w_i,
  output logic         vp_wb_w_ready_o,
  output logic         vp_wb_b_valid_o,
  output logic         vp_wb_b_err_o,

  // completion records
  input  logic        seq_vp_rec_valid_i,
  input  record_req_t seq_vp_rec_i,
  output logic        vp_seq_rec_ready_o,
  output logic        vp_seq_rec_done_valid_o,
  output record_rsp_t vp_seq_rec_done_o,

  input logic fetch_vp_r_ready_i
);

  localparam int unsigned HostTagW = VaultIdW - 1;
  localparam int unsigned RecordQueueDepth = 4;
  localparam int unsigned RecordsInFlight = 32;
  localparam int unsigned WriteOrderDepth = 2;
  localparam int unsigned BurstCountW = BeatIdxW + 1;
  localparam int unsigned ShareRatio = 6;
  localparam int unsigned SharePhaseW = 3;
  localparam logic [BurstCountW-1:0] OwedMax = '1;

  typedef logic [HostTagW-1:0] host_tag_t;

  typedef enum logic [1:0] {
    WriteSrcEngine = 2'd0,
    WriteSrcRecord = 2'd1,
    WriteSrcHost   = 2'd2
  } write_src_e;

  typedef struct packed {
    write_src_e src;
    beat_idx_t  len;
  } write_burst_t;

  logic port_open_q;
  logic r_take;
  logic r_host_take;
  host_tag_t r_host_tag;
  host_piece_t r_host_piece;
  beat_idx_t r_host_beat;

  // readies that are not already held low by their own state flops are gated with this
  // flop, which resets low and rises at the first clock edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // ar arbitration and read tags
  mpim_vault_port_ar u_ar (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .vault_ar_o(vault_ar_o),
    .vault_ar_valid_o(vault_ar_valid_o),
    .vault_ar_ready_i(vault_ar_ready_i),
    .host_vp_ar_valid_i(host_vp_ar_valid_i),
    .host_vp_ar_i(host_vp_ar_i),
    .vp_host_ar_ready_o(vp_host_ar_ready_o),
    .fetch_vp_ar_valid_i(fetch_vp_ar_valid_i),
    .fetch_vp_ar_i(fetch_vp_ar_i),
    .vp_fetch_ar_ready_o(vp_fetch_ar_ready_o),
    .r_take_i(r_take),
    .r_last_i(vault_r_i.last),
    .r_host_take_i(r_host_take),
    .r_host_tag_i(r_host_tag),
    .r_host_piece_o(r_host_piece),
    .r_host_beat_o(r_host_beat)
  );

  // r routing
  logic r_host;
  logic fetch_r_skid_valid_q;
  logic fetch_r_skid_valid_d;
  logic fetch_r_room_q;
  engine_rdata_t fetch_r_skid_q;
  engine_rdata_t r_engine_beat;
  logic fetch_r_pop;
  logic r_engine_take;
  logic fetch_r_valid_q;
  engine_rdata_t fetch_r_q;

  assign r_host = vault_r_i.id[VaultIdW-1] == VaultIdHost;
  assign r_host_tag = vault_r_i.id[HostTagW-1:0];
  assign vault_r_ready_o = r_host ? host_vp_r_ready_i : fetch_r_room_q;
  assign r_take = vault_r_valid_i && vault_r_ready_o;
  assign r_engine_take = r_take && !r_host;
  assign r_host_take = r_take && r_host;

  // engine skid, rready falls for an engine beat only while the skid is full. The
  // room flop resets low, so rready is low while reset is asserted.
  assign r_engine_beat = '{
          tag: vault_r_i.id[EngineTagW-1:0],
          data: vault_r_i.data,
          err: vault_r_i.resp[1],
          last: vault_r_i.last
      };
  assign fetch_r_pop = fetch_r_valid_q && fetch_vp_r_ready_i;

  always_comb begin
    if (!fetch_r_valid_q || fetch_r_pop) begin
      fetch_r_skid_valid_d = fetch_r_skid_valid_q && r_engine_take;
    end else begin
      fetch_r_skid_valid_d = fetch_r_skid_valid_q || r_engine_take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_r_valid_q <= 1'b0;
      fetch_r_skid_valid_q <= 1'b0;
      fetch_r_room_q <= 1'b0;
    end else begin
      if (!fetch_r_valid_q || fetch_r_pop) begin
        fetch_r_valid_q <= fetch_r_skid_valid_q || r_engine_take;
      end
      fetch_r_skid_valid_q <= fetch_r_skid_valid_d;
      fetch_r_room_q <= !fetch_r_skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!fetch_r_valid_q || fetch_r_pop) begin
      if (fetch_r_skid_valid_q) begin
        fetch_r_q <= fetch_r_skid_q;
      end else if (r_engine_take) begin
        fetch_r_q <= r_engine_beat;
      end
    end
    if (r_engine_take && (fetch_r_skid_valid_q || (fetch_r_valid_q && !fetch_r_pop))) begin
      fetch_r_skid_q <= r_engine_beat;
    end
  end

  assign vp_fetch_r_valid_o = fetch_r_valid_q;
  assign vp_fetch_r_o = fetch_r_q;

  // host beats pass straight through, the host port buffers them behind a registered ready
  assign vp_host_r_valid_o = vault_r_valid_i && r_host;

  always_comb begin
    vp_host_r_o.piece = r_host_piece;
    vp_host_r_o.beat  = r_host_beat;
    vp_host_r_o.data  = vault_r_i.data;
    vp_host_r_o.err   = vault_r_i.resp[1];
    vp_host_r_o.last  = vault_r_i.last;
  end

  // record queue
  logic record_push_ready;
  logic record_head_valid;
  record_req_t record_head;
  logic record_pop;
  logic [$clog2(RecordQueueDepth+1)-1:0] record_queue_count;
  logic record_in_order_q;

  mpim_fifo #(
    .data_t(record_req_t),
    .Depth (RecordQueueDepth)
  ) u_record_queue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(seq_vp_rec_valid_i),
    .push_data_i(seq_vp_rec_i),
    .push_ready_o(record_push_ready),
    .pop_valid_o(record_head_valid),
    .pop_data_o(record_head),
    .pop_ready_i(record_pop),
    .count_o(record_queue_count)
  );

  assign vp_seq_rec_ready_o = port_open_q && record_push_ready;

  // host aw slice, so that the host port sees a registered ready
  logic host_aw_valid_q;
  piece_req_t host_aw_q;

  // aw arbitration
  logic aw_valid_q;
  logic [VaultIdW-1:0] aw_id_q;
  addr_t aw_addr_q;
  beat_idx_t aw_len_q;
  logic aw_room;
  logic aw_host_eligible;
  logic aw_record_eligible;
  logic aw_host_owed;
  logic aw_grant_host;
  logic aw_grant_record;
  logic aw_grant_engine;
  logic aw_grant;
  write_burst_t aw_burst;

  logic order_push_ready;
  logic order_valid;
  write_burst_t order_head;
  logic [$clog2(WriteOrderDepth+1)-1:0] order_count;

  logic record_tag_push_ready;
  logic record_tag_valid;
  record_tag_t record_tag_head;
  logic [$clog2(RecordsInFlight+1)-1:0] record_tag_count;

  host_tag_t host_wtag_next;
  logic host_wtag_next_valid;

  logic [SharePhaseW-1:0] share_phase_q;
  logic [BurstCountW-1:0] share_owed_q;

  logic w_valid_q;
  vault_w_t w_q;
  logic [BeatIdxW-1:0] w_beat_q;
  logic w_room;
  logic w_source_valid;
  beat_data_t w_source_data;
  beat_strb_t w_source_strb;
  logic w_take;
  logic w_last;
  logic w_engine_take;

  // a burst is granted only once the previous one is on its last beat, so the
  // aw order never runs more than one burst ahead of w
  assign aw_room = (!aw_valid_q || vault_aw_ready_i) &&
                   (order_count == '0 ||
                    (order_count == 1 && w_beat_q == order_head.len));

  assign aw_host_eligible = host_aw_valid_q && host_wtag_next_valid;
  assign aw_record_eligible = record_head_valid && !record_in_order_q && record_tag_push_ready;
  assign aw_host_owed = share_owed_q > BurstCountW'(host_aw_q.len);

  always_comb begin
    aw_grant_host   = 1'b0;
    aw_grant_record = 1'b0;
    aw_grant_engine = 1'b0;
    if (aw_room) begin
      if (aw_host_eligible && aw_host_owed) begin
        aw_grant_host = 1'b1;
      end else if (aw_record_eligible) begin
        aw_grant_record = 1'b1;
      end else if (wb_vp_aw_valid_i) begin
        aw_grant_engine = 1'b1;
      end else if (aw_host_eligible) begin
        aw_grant_host = 1'b1;
      end
    end
  end

  assign aw_grant = aw_grant_host || aw_grant_record || aw_grant_engine;
  assign vp_host_aw_ready_o = port_open_q && !host_aw_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_aw_valid_q <= 1'b0;
    end else if (aw_grant_host || !host_aw_valid_q) begin
      host_aw_valid_q <= !host_aw_valid_q && host_vp_aw_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!host_aw_valid_q && host_vp_aw_valid_i) begin
      host_aw_q <= host_vp_aw_i;
    end
  end
  assign vp_wb_aw_ready_o = aw_grant_engine;

  always_comb begin
    aw_burst.src = WriteSrcEngine;
    aw_burst.len = beat_idx_t'(BeatsPerSector - 1);
    if (aw_grant_host) begin
      aw_burst.src = WriteSrcHost;
      aw_burst.len = host_aw_q.len;
    end else if (aw_grant_record) begin
      aw_burst.src = WriteSrcRecord;
      aw_burst.len = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_grant) begin
      aw_valid_q <= 1'b1;
    end else if (vault_aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_grant) begin
      aw_len_q <= aw_burst.len;
      if (aw_grant_host) begin
        aw_id_q   <= {VaultIdHost, host_wtag_next};
        aw_addr_q <= host_aw_q.addr;
      end else if (aw_grant_record) begin
        aw_id_q   <= VaultAwIdRecord;
        aw_addr_q <= record_head.addr;
      end else begin
        aw_id_q   <= VaultAwIdEngine;
        aw_addr_q <= {wb_vp_aw_i, SectorOffW'(0)};
      end
    end
  end

  assign vault_aw_valid_o = aw_valid_q;
  always_comb begin
    vault_aw_o.id = aw_id_q;
    vault_aw_o.addr = aw_addr_q;
    vault_aw_o.len = 8'(aw_len_q);
    vault_aw_o.size = VaultAxiSize;
    vault_aw_o.burst = AxiBurstIncr;
  end

  mpim_fifo #(
    .data_t(write_burst_t),
    .Depth (WriteOrderDepth)
  ) u_write_order (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(aw_grant),
    .push_data_i(aw_burst),
    .push_ready_o(order_push_ready),
    .pop_valid_o(order_valid),
    .pop_data_o(order_head),
    .pop_ready_i(w_take && w_last),
    .count_o(order_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_in_order_q <= 1'b0;
    end else if (aw_grant_record) begin
      record_in_order_q <= 1'b1;
    end else if (record_pop) begin
      record_in_order_q <= 1'b0;
    end
  end

  // w follows the aw order
  always_comb begin
    unique case (order_head.src)
      WriteSrcRecord: begin
        w_source_valid = record_head_valid;
        w_source_data  = record_head.data;
        w_source_strb  = '1;
      end
      WriteSrcHost: begin
        w_source_valid = host_vp_w_valid_i;
        w_source_data  = host_vp_w_i.data;
        w_source_strb  = host_vp_w_i.strb;
      end
      default: begin
        w_source_valid = wb_vp_w_valid_i;
        w_source_data  = wb_vp_w_i.data;
        w_source_strb  = wb_vp_w_i.strb;
      end
    endcase
  end

  assign w_room = !w_valid_q || vault_w_ready_i;
  assign w_take = order_valid && w_source_valid && w_room;
  assign w_last = w_beat_q == order_head.len;
  assign w_engine_take = w_take && order_head.src == WriteSrcEngine;
  assign vp_wb_w_ready_o = w_engine_take;
  assign vp_host_w_ready_o = w_take && order_head.src == WriteSrcHost;
  assign record_pop = w_take && order_head.src == WriteSrcRecord;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (w_take) begin
        w_valid_q <= 1'b1;
      end else if (vault_w_ready_i) begin
        w_valid_q <= 1'b0;
      end
      if (w_take) begin
        w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  // wlast comes from the granted length, never from the source
  always_ff @(posedge clk_i) begin
    if (w_take) begin
      w_q.data <= w_source_data;
      w_q.strb <= w_source_strb;
      w_q.last <= w_last;
    end
  end

  assign vault_w_valid_o = w_valid_q;
  assign vault_w_o = w_q;

  // host share of data beats
  logic [1:0] share_engine_beats;
  logic [SharePhaseW:0] share_phase_sum;
  logic share_wrap;
  logic [BurstCountW-1:0] share_owed_inc;
  logic [BurstCountW-1:0] share_host_beats;

  // a waiting host piece is owed one beat for every six engine beats on r and w.
  // that gives the host one beat in seven rather than the one in eight it needs,
  // so a finite measurement window still shows at least its share.
  assign share_engine_beats = 2'(r_engine_take) + 2'(w_engine_take);
  assign share_phase_sum = (SharePhaseW + 1)'(share_phase_q) + (SharePhaseW + 1)'(share_engine_beats);
  assign share_wrap = share_phase_sum >= (SharePhaseW + 1)'(ShareRatio);
  assign share_owed_inc = (share_wrap && share_owed_q != OwedMax) ? share_owed_q + 1'b1
                                                                  : share_owed_q;
  assign share_host_beats = BurstCountW'(host_aw_q.len) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_phase_q <= '0;
      share_owed_q  <= '0;
    end else if (!host_aw_valid_q) begin
      share_phase_q <= '0;
      share_owed_q  <= '0;
    end else begin
      share_phase_q <= share_wrap ? SharePhaseW'(share_phase_sum - (SharePhaseW + 1)'(ShareRatio))
                                  : SharePhaseW'(share_phase_sum);
      if (aw_grant_host) begin
        share_owed_q <= (share_owed_inc > share_host_beats) ? share_owed_inc - share_host_beats
                                                            : '0;
      end else begin
        share_owed_q <= share_owed_inc;
      end
    end
  end

  // b routing
  logic b_take;
  logic b_engine;
  logic b_record;
  logic b_host;
  host_tag_t b_host_tag;
  logic wb_b_valid_q;
  logic wb_b_err_q;
  logic record_done_valid_q;
  record_rsp_t record_done_q;
  logic host_b_valid_q;
  piece_wrsp_t host_b_q;
  host_piece_t b_host_piece;

  assign vault_b_ready_o = port_open_q;
  assign b_take = vault_b_valid_i && port_open_q;
  assign b_engine = b_take && vault_b_i.id == VaultAwIdEngine;
  assign b_record = b_take && vault_b_i.id == VaultAwIdRecord;
  assign b_host = b_take && vault_b_i.id[VaultIdW-1] == VaultIdHost;
  assign b_host_tag = vault_b_i.id[HostTagW-1:0];

  mpim_fifo #(
    .data_t(record_tag_t),
    .Depth (RecordsInFlight)
  ) u_record_tags (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(aw_grant_record),
    .push_data_i(record_head.tag),
    .push_ready_o(record_tag_push_ready),
    .pop_valid_o(record_tag_valid),
    .pop_data_o(record_tag_head),
    .pop_ready_i(b_record),
    .count_o(record_tag_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_b_valid_q <= 1'b0;
      record_done_valid_q <= 1'b0;
      host_b_valid_q <= 1'b0;
    end else begin
      wb_b_valid_q <= b_engine;
      record_done_valid_q <= b_record;
      host_b_valid_q <= b_host;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_engine) begin
      wb_b_err_q <= vault_b_i.resp[1];
    end
    if (b_record) begin
      record_done_q.tag <= record_tag_head;
      record_done_q.err <= vault_b_i.resp[1];
    end
    if (b_host) begin
      host_b_q.piece <= b_host_piece;
      host_b_q.err   <= vault_b_i.resp[1];
    end
  end

  // host write tags
  mpim_vault_port_tags u_host_write_tags (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .next_tag_o(host_wtag_next),
    .next_valid_o(host_wtag_next_valid),
    .keep_i(1'b0),
    .take_i(aw_grant_host),
    .take_piece_i(host_aw_q.piece),
    .free_i(b_host),
    .free_tag_i(b_host_tag),
    .lookup_tag_i(b_host_tag),
    .lookup_piece_o(b_host_piece)
  );

  assign vp_wb_b_valid_o = wb_b_valid_q;
  assign vp_wb_b_err_o = wb_b_err_q;
  assign vp_seq_rec_done_valid_o = record_done_valid_q;
  assign vp_seq_rec_done_o = record_done_q;
  assign vp_host_b_valid_o = host_b_valid_q;
  assign vp_host_b_o = host_b_q;

  // bits read by the checker only
  logic unused_bits;
  assign unused_bits = ^{
    host_vp_w_i.last,
    wb_vp_w_i.last,
    record_queue_count,
    record_tag_count,
    record_tag_valid,
    order_push_ready
  };

endmodule
