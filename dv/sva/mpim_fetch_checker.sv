module mpim_fetch_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned EngineReadTags = DefEngineReadTags
) (
  input logic clk_i,
  input logic rst_ni,

  input cmd_ptr_t                   seq_head_ptr_i,
  input cmd_ptr_t                   seq_tail_ptr_i,
  input logic      [QueueDepth-1:0] fetch_seq_src_done_o,
  input read_err_t [QueueDepth-1:0] fetch_seq_read_err_o,

  input logic          [NumPorts-1:0] fetch_vp_ar_valid_o,
  input engine_rreq_t  [NumPorts-1:0] fetch_vp_ar_o,
  input logic          [NumPorts-1:0] vp_fetch_ar_ready_i,
  input logic          [NumPorts-1:0] vp_fetch_r_valid_i,
  input engine_rdata_t [NumPorts-1:0] vp_fetch_r_i,

  input logic        [NumPorts-1:0] fetch_opbuf_alloc_valid_o,
  input slot_alloc_t [NumPorts-1:0] fetch_opbuf_alloc_o,
  input logic        [NumPorts-1:0] fetch_opbuf_fill_valid_o,
  input slot_fill_t  [NumPorts-1:0] fetch_opbuf_fill_o
);

  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned QueuePtrW = QueueIdxW + 1;

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueueIdxW-1:0] entry_t;

  // progress of a visible entry never goes back, and the outputs lag the
  // pointers by one cycle at most
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic visible;
    logic visible_q;
    read_err_t err_q;

    assign visible = ({1'b0, entry_t'(entry_t'(entry) - seq_head_ptr_i[QueueIdxW-1:0])}
                      < ptr_t'(seq_tail_ptr_i - seq_head_ptr_i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        visible_q <= 1'b0;
        err_q <= '0;
      end else begin
        visible_q <= visible;
        err_q <= fetch_seq_read_err_o[entry];
      end
    end

    src_done_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible && fetch_seq_src_done_o[entry] |=> !visible || fetch_seq_src_done_o[entry]);

    read_err_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible && fetch_seq_src_done_o[entry]
      |=> !visible || (fetch_seq_read_err_o[entry] == err_q));

    src_done_visible :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_seq_src_done_o[entry] |-> visible || visible_q);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic [VaultReadTags-1:0] tag_busy_q;
    beat_idx_t [VaultReadTags-1:0] tag_beats_q;
    logic ar_fire;
    engine_tag_t r_tag;

    assign ar_fire = fetch_vp_ar_valid_o[port] && vp_fetch_ar_ready_i[port];
    assign r_tag   = vp_fetch_r_i[port].tag;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_busy_q  <= '0;
        tag_beats_q <= '0;
      end else begin
        if (ar_fire) begin
          tag_busy_q[fetch_vp_ar_o[port].tag]  <= 1'b1;
          tag_beats_q[fetch_vp_ar_o[port].tag] <= '0;
        end
        if (vp_fetch_r_valid_i[port]) begin
          tag_beats_q[r_tag] <= tag_beats_q[r_tag] + 1'b1;
          if (vp_fetch_r_i[port].last) begin
            tag_busy_q[r_tag] <= 1'b0;
          end
        end
      end
    end

    // ar handshake
    ar_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_vp_ar_valid_o[port] && !vp_fetch_ar_ready_i[port]
      |=> fetch_vp_ar_valid_o[port] && $stable(
        fetch_vp_ar_o[port]
    ));

    // engine tags
    ar_tag_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_vp_ar_valid_o[port] |-> (fetch_vp_ar_o[port].tag < EngineTagW'(EngineReadTags)));

    ar_tag_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> !tag_busy_q[fetch_vp_ar_o[port].tag]);

    tags_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        tag_busy_q
    ) <= EngineReadTags);

    // read data
    r_tag_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      vp_fetch_r_valid_i[port] |-> tag_busy_q[r_tag]);

    r_last_on_eighth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      vp_fetch_r_valid_i[port]
      |-> (vp_fetch_r_i[port].last == (tag_beats_q[r_tag] == beat_idx_t'(BeatsPerSector - 1))));

    // slots
    alloc_operand :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_alloc_valid_o[port] |-> (fetch_opbuf_alloc_o[port].operand != OperandNone));

    fill_last_on_eighth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_fill_valid_o[port]
      |-> (fetch_opbuf_fill_o[port].last
           == (fetch_opbuf_fill_o[port].beat == beat_idx_t'(BeatsPerSector - 1))));

    // one reserve holder at a time
    reserve_single :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_alloc_valid_o[port] && fetch_opbuf_alloc_o[port].use_reserve
      |-> (fetch_opbuf_alloc_o[port].cmd
           == fetch_opbuf_alloc_o[(port+1)%NumPorts].cmd)
          || !(fetch_opbuf_alloc_valid_o[(port+1)%NumPorts]
               && fetch_opbuf_alloc_o[(port+1)%NumPorts].use_reserve));
  end

endmodule

bind mpim_fetch mpim_fetch_checker #(
  .NumPorts      (NumPorts),
  .QueueDepth    (QueueDepth),
  .EngineReadTags(EngineReadTags)
) u_fetch_checker (.*);
