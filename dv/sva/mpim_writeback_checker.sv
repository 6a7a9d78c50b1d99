module mpim_writeback_checker
  import mpim_pkg::*;
#(
  parameter  int unsigned NumPorts   = DefNumPorts,
  parameter  int unsigned QueueDepth = DefQueueDepth,
  localparam int unsigned QueuePtrW  = $clog2(QueueDepth) + 1
) (
  input logic clk_i,
  input logic rst_ni,

  input cmd_ptr_t                    seq_head_ptr_i,
  input cmd_ptr_t                    seq_tail_ptr_i,
  input cmd_ptr_t                    seq_release_ptr_i,
  input logic       [QueueDepth-1:0] wb_seq_write_done_o,
  input write_err_t [QueueDepth-1:0] wb_seq_write_err_o,

  input logic [NumPorts-1:0][QueuePtrW-1:0] walker_aw_ptr,

  input logic      [NumPorts-1:0] wb_opbuf_rd_valid_o,
  input buf_rreq_t [NumPorts-1:0] wb_opbuf_rd_o,
  input logic      [NumPorts-1:0] opbuf_wb_rd_ready_i,

  input logic         [NumPorts-1:0] wb_vp_aw_valid_o,
  input sector_addr_t [NumPorts-1:0] wb_vp_aw_o,
  input logic         [NumPorts-1:0] vp_wb_aw_ready_i,
  input logic         [NumPorts-1:0] wb_vp_w_valid_o,
  input vault_w_t     [NumPorts-1:0] wb_vp_w_o,
  input logic         [NumPorts-1:0] vp_wb_w_ready_i
);

  localparam int unsigned PortSelW = $clog2(NumPorts);

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueuePtrW-2:0] entry_t;

  ptr_t head_ptr;
  ptr_t release_ptr;

  assign head_ptr = seq_head_ptr_i[QueuePtrW-1:0];
  assign release_ptr = seq_release_ptr_i[QueuePtrW-1:0];

  // progress of a visible entry never goes back, and the outputs lag the
  // pointers by one cycle at most
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic visible;
    logic visible_q;
    write_err_t err_q;

    assign visible = ({1'b0, entry_t'(entry_t'(entry) - head_ptr[QueuePtrW-2:0])}
                      < ptr_t'(seq_tail_ptr_i[QueuePtrW-1:0] - head_ptr));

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
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic aw_fire;
    logic w_fire;
    logic read_fire;
    logic [2:0] bursts_open_q;
    beat_idx_t w_beat_q;
    beat_idx_t read_beat_q;

    assign aw_fire = wb_vp_aw_valid_o[port] && vp_wb_aw_ready_i[port];
    assign w_fire = wb_vp_w_valid_o[port] && vp_wb_w_ready_i[port];
    assign read_fire = wb_opbuf_rd_valid_o[port] && opbuf_wb_rd_ready_i[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bursts_open_q <= '0;
        w_beat_q <= '0;
        read_beat_q <= '0;
      end else begin
        if (aw_fire != (w_fire && wb_vp_w_o[port].last)) begin
          bursts_open_q <= aw_fire ? bursts_open_q + 1'b1 : bursts_open_q - 1'b1;
        end
        if (w_fire) begin
          w_beat_q <= w_beat_q + 1'b1;
        end
        if (read_fire) begin
          read_beat_q <= read_beat_q + 1'b1;
        end
      end
    end

    // aw and w handshakes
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

    // eight beats per burst, w behind its aw
    w_after_aw :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_vp_w_valid_o[port] |-> (bursts_open_q != '0));

    w_last_on_eighth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_vp_w_valid_o[port]
      |-> (wb_vp_w_o[port].last == (w_beat_q == beat_idx_t'(BeatsPerSector - 1))));

    // a write goes to the own port
    aw_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_vp_aw_valid_o[port] |-> (wb_vp_aw_o[port][PortSelW-1:0] == PortSelW'(port)));

    // release frontier
    aw_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire |-> (ptr_t'(walker_aw_ptr[port] - head_ptr) < ptr_t'(release_ptr - head_ptr)));

    // buffer reads in sector order, one release per sector
    read_release_on_eighth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_opbuf_rd_valid_o[port]
      |-> (wb_opbuf_rd_o[port].beat == read_beat_q)
          && (wb_opbuf_rd_o[port].release_use
              == (read_beat_q == beat_idx_t'(BeatsPerSector - 1))));

    read_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_opbuf_rd_valid_o[port] && !opbuf_wb_rd_ready_i[port]
      |=> wb_opbuf_rd_valid_o[port] && $stable(
        wb_opbuf_rd_o[port]
    ));
  end

endmodule

bind mpim_writeback mpim_writeback_checker #(
  .NumPorts  (NumPorts),
  .QueueDepth(QueueDepth)
) u_writeback_checker (.*);
