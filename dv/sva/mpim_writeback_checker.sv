module mpim_writeback_checker
  import mpim_pkg::*;
#(
  parameter  int unsigned NumPorts   = DefNumPorts,
  parameter  int unsigned QueueDepth = DefQueueDepth,
  localparam int unsigned QueueIdxW  = $clog2(QueueDepth),
  localparam int unsigned QueuePtrW  = QueueIdxW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  input cmd_ptr_t                    seq_head_ptr_i,
  input cmd_ptr_t                    seq_tail_ptr_i,
  input cmd_ptr_t                    seq_release_ptr_i,
  input logic       [QueueDepth-1:0] wb_seq_write_done_o,
  input write_err_t [QueueDepth-1:0] wb_seq_write_err_o,

  input logic [NumPorts-1:0][QueueIdxW-1:0] sender_aw_entry,
  input logic [NumPorts-1:0]                sender_w_open,
  input logic [NumPorts-1:0]                sender_b_valid,
  input logic [NumPorts-1:0][QueueIdxW-1:0] sender_b_entry,
  input logic [NumPorts-1:0]                sender_release_valid,
  input logic [NumPorts-1:0][QueueIdxW-1:0] sender_release_entry,

  input logic         [NumPorts-1:0] wb_opbuf_lookup_valid_o,
  input slot_lookup_t [NumPorts-1:0] wb_opbuf_lookup_o,
  input logic         [NumPorts-1:0] opbuf_wb_lookup_ready_i,

  input logic      [NumPorts-1:0] wb_opbuf_rd_valid_o,
  input buf_rreq_t [NumPorts-1:0] wb_opbuf_rd_o,
  input logic      [NumPorts-1:0] opbuf_wb_rd_ready_i,

  input logic         [NumPorts-1:0] wb_vp_aw_valid_o,
  input sector_addr_t [NumPorts-1:0] wb_vp_aw_o,
  input logic         [NumPorts-1:0] vp_wb_aw_ready_i,
  input logic         [NumPorts-1:0] wb_vp_w_valid_o,
  input vault_w_t     [NumPorts-1:0] wb_vp_w_o,
  input logic         [NumPorts-1:0] vp_wb_w_ready_i,
  input logic         [NumPorts-1:0] vp_wb_b_valid_i
);

  localparam int unsigned PortSelW = $clog2(NumPorts);
  localparam int unsigned ShadowDepth = 64;
  localparam int unsigned ShadowPtrW = $clog2(ShadowDepth);
  localparam int unsigned OpenW = $clog2(NumPorts * MaxSectors + 1);

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueueIdxW-1:0] entry_t;

  ptr_t head_ptr;
  ptr_t release_fill;
  ptr_t queue_fill;

  assign head_ptr = seq_head_ptr_i[QueuePtrW-1:0];
  assign release_fill = ptr_t'(seq_release_ptr_i[QueuePtrW-1:0] - head_ptr);
  assign queue_fill = ptr_t'(seq_tail_ptr_i[QueuePtrW-1:0] - head_ptr);

  function automatic logic released(entry_t entry);
    return {1'b0, entry_t'(entry - head_ptr[QueueIdxW-1:0])} < release_fill;
  endfunction

  // shadow of the writes in flight, in aw order per port
  logic [NumPorts-1:0] aw_fire;
  logic [NumPorts-1:0] w_fire;
  logic [NumPorts-1:0] b_fire;
  entry_t shadow_q[NumPorts][ShadowDepth];
  logic [NumPorts-1:0][ShadowPtrW:0] shadow_push_q;
  logic [NumPorts-1:0][ShadowPtrW:0] shadow_pop_q;
  logic [QueueDepth-1:0][OpenW-1:0] open_q;
  logic [QueueDepth-1:0][OpenW-1:0] aw_count_q;
  logic [QueueDepth-1:0][OpenW-1:0] release_count_q;

  for (genvar port = 0; port < NumPorts; port++) begin : g_fire
    assign aw_fire[port] = wb_vp_aw_valid_o[port] && vp_wb_aw_ready_i[port];
    assign w_fire[port] = wb_vp_w_valid_o[port] && vp_wb_w_ready_i[port];
    assign b_fire[port] = vp_wb_b_valid_i[port];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_push_q <= '0;
      shadow_pop_q <= '0;
      open_q <= '0;
      aw_count_q <= '0;
      release_count_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (aw_fire[port]) begin
          shadow_q[port][shadow_push_q[port][ShadowPtrW-1:0]] <= sender_aw_entry[port];
          shadow_push_q[port] <= shadow_push_q[port] + 1'b1;
        end
        if (b_fire[port]) begin
          shadow_pop_q[port] <= shadow_pop_q[port] + 1'b1;
        end
      end
      for (int entry = 0; entry < QueueDepth; entry++) begin
        automatic logic [OpenW-1:0] count = open_q[entry];
        automatic logic [OpenW-1:0] aws = aw_count_q[entry];
        automatic logic [OpenW-1:0] releases = release_count_q[entry];
        for (int port = 0; port < NumPorts; port++) begin
          if (aw_fire[port] && (sender_aw_entry[port] == entry_t'(entry))) begin
            aws = aws + 1'b1;
          end
          if (sender_release_valid[port] && (sender_release_entry[port] == entry_t'(entry))) begin
            releases = releases + 1'b1;
          end
        end
        if (!({1'b0, entry_t'(entry_t'(entry) - head_ptr[QueueIdxW-1:0])} < queue_fill)) begin
          aws = '0;
          releases = '0;
        end
        aw_count_q[entry] <= aws;
        release_count_q[entry] <= releases;
        for (int port = 0; port < NumPorts; port++) begin
          if (aw_fire[port] && (sender_aw_entry[port] == entry_t'(entry))) begin
            count = count + 1'b1;
          end
          if (b_fire[port] && (shadow_q[port][shadow_pop_q[port][ShadowPtrW-1:0]]
                               == entry_t'(entry))) begin
            count = count - 1'b1;
          end
        end
        open_q[entry] <= count;
      end
    end
  end

  // done and error hold while the entry is visible, and done means no write
  // of the entry is still waiting for its response
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic visible;
    logic visible_q;
    write_err_t err_q;

    assign visible = ({1'b0, entry_t'(entry_t'(entry) - head_ptr[QueueIdxW-1:0])} < queue_fill);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        visible_q <= 1'b0;
        err_q <= '0;
      end else begin
        visible_q <= visible;
        err_q <= wb_seq_write_err_o[entry];
      end
    end

    write_done_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible && wb_seq_write_done_o[entry] |=> !visible || wb_seq_write_done_o[entry]);

    write_err_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible && wb_seq_write_done_o[entry]
      |=> !visible || (wb_seq_write_err_o[entry] == err_q));

    write_done_visible :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_seq_write_done_o[entry] |-> visible || visible_q);

    write_done_all_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible && wb_seq_write_done_o[entry] |-> (open_q[entry] == '0));

    // every slot of a written sector is released before its command is done
    write_done_all_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible && wb_seq_write_done_o[entry] |-> (release_count_q[entry] == aw_count_q[entry]));
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic read_fire;
    logic [2:0] bursts_open_q;
    beat_idx_t w_beat_q;

    assign read_fire = wb_opbuf_rd_valid_o[port] && opbuf_wb_rd_ready_i[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bursts_open_q <= '0;
        w_beat_q <= '0;
      end else begin
        if (aw_fire[port] != (w_fire[port] && wb_vp_w_o[port].last)) begin
          bursts_open_q <= aw_fire[port] ? bursts_open_q + 1'b1 : bursts_open_q - 1'b1;
        end
        if (w_fire[port]) begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
    end

    // requests hold until taken
    lookup_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_opbuf_lookup_valid_o[port] && !opbuf_wb_lookup_ready_i[port]
      |=> wb_opbuf_lookup_valid_o[port] && $stable(
        wb_opbuf_lookup_o[port]
    ));

    read_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_opbuf_rd_valid_o[port] && !opbuf_wb_rd_ready_i[port]
      |=> wb_opbuf_rd_valid_o[port] && $stable(
        wb_opbuf_rd_o[port]
    ));

    aw_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_vp_aw_valid_o[port] && !vp_wb_aw_ready_i[port]
      |=> wb_vp_aw_valid_o[port] && $stable(
        wb_vp_aw_o[port]
    ));

    w_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_vp_w_valid_o[port] && !vp_wb_w_ready_i[port]
      |=> wb_vp_w_valid_o[port] && $stable(
        wb_vp_w_o[port]
    ));

    // eight beats per burst, w behind its aw, and no gap once the aw is taken
    w_after_aw :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_vp_w_valid_o[port] |-> (bursts_open_q != '0));

    w_without_gap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bursts_open_q != '0) |-> wb_vp_w_valid_o[port]);

    w_open_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sender_w_open[port] == (bursts_open_q != '0));

    w_last_on_eighth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_vp_w_valid_o[port]
      |-> (wb_vp_w_o[port].last == (w_beat_q == beat_idx_t'(BeatsPerSector - 1))));

    // a write goes to the own port, and only once its command is released
    aw_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_vp_aw_valid_o[port] |-> (wb_vp_aw_o[port][PortSelW-1:0] == PortSelW'(port)));

    aw_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire[port] |-> released(sender_aw_entry[port]));

    // every response belongs to a write, and is counted for that write's entry
    b_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_fire[port] |-> (shadow_push_q[port] != shadow_pop_q[port]) && sender_b_valid[port]);

    b_entry_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_fire[port]
      |-> (sender_b_entry[port] == shadow_q[port][shadow_pop_q[port][ShadowPtrW-1:0]]));

    // a slot is released only on the last beat, and only once its command can no
    // longer stop, because the flush of a stopped command frees its slots
    read_release_on_eighth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_opbuf_rd_valid_o[port] && wb_opbuf_rd_o[port].release_use
      |-> (wb_opbuf_rd_o[port].beat == beat_idx_t'(BeatsPerSector - 1)));

    release_when_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sender_release_valid[port]
      |-> read_fire && wb_opbuf_rd_o[port].release_use && released(sender_release_entry[port]));
  end

endmodule

bind mpim_writeback mpim_writeback_checker #(
  .NumPorts  (NumPorts),
  .QueueDepth(QueueDepth)
) u_writeback_checker (.*);
