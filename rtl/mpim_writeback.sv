module mpim_writeback
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts   = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth
) (
  input logic clk_i,
  input logic rst_ni,

  // command table and release frontier
  input  cmd_info_t  [QueueDepth-1:0] seq_cmd_table_i,
  /* verilator lint_off UNUSEDSIGNAL */  // upper pointer bits stay zero below the largest depth
  input  cmd_ptr_t                    seq_head_ptr_i,
  input  cmd_ptr_t                    seq_tail_ptr_i,
  input  cmd_ptr_t                    seq_release_ptr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic       [QueueDepth-1:0] wb_seq_write_done_o,
  output write_err_t [QueueDepth-1:0] wb_seq_write_err_o,

  // operand buffer
  output logic             [NumPorts-1:0] wb_opbuf_lookup_valid_o,
  output slot_lookup_t     [NumPorts-1:0] wb_opbuf_lookup_o,
  input  logic             [NumPorts-1:0] opbuf_wb_lookup_ready_i,
  input  logic             [NumPorts-1:0] opbuf_wb_lookup_rsp_valid_i,
  input  slot_lookup_rsp_t [NumPorts-1:0] opbuf_wb_lookup_rsp_i,
  output logic             [NumPorts-1:0] wb_opbuf_rd_valid_o,
  output buf_rreq_t        [NumPorts-1:0] wb_opbuf_rd_o,
  input  logic             [NumPorts-1:0] opbuf_wb_rd_ready_i,
  input  logic             [NumPorts-1:0] opbuf_wb_rd_valid_i,
  input  beat_data_t       [NumPorts-1:0] opbuf_wb_rd_data_i,

  // sector writes to the vault ports
  output logic         [NumPorts-1:0] wb_vp_aw_valid_o,
  output sector_addr_t [NumPorts-1:0] wb_vp_aw_o,
  input  logic         [NumPorts-1:0] vp_wb_aw_ready_i,
  output logic         [NumPorts-1:0] wb_vp_w_valid_o,
  output vault_w_t     [NumPorts-1:0] wb_vp_w_o,
  input  logic         [NumPorts-1:0] vp_wb_w_ready_i,
  input  logic         [NumPorts-1:0] vp_wb_b_valid_i,
  input  logic         [NumPorts-1:0] vp_wb_b_err_i,

  // activity for the counters
  output logic wb_regs_stall_o
);

  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned QueuePtrW = QueueIdxW + 1;
  localparam int unsigned WriteErrKeyW = SectorIdxW + 1;

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [WriteErrKeyW-1:0] err_key_t;

  // the queue wraps at twice its depth
  ptr_t head_ptr;
  ptr_t tail_ptr;
  ptr_t release_ptr;
  ptr_t queue_fill;

  assign head_ptr = seq_head_ptr_i[QueuePtrW-1:0];
  assign tail_ptr = seq_tail_ptr_i[QueuePtrW-1:0];
  assign release_ptr = seq_release_ptr_i[QueuePtrW-1:0];
  assign queue_fill = tail_ptr - head_ptr;

  // entry ages and visibility
  entry_t [QueueDepth-1:0] entry_age;
  logic   [QueueDepth-1:0] entry_visible;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_age
    assign entry_age[entry] = entry_t'(entry) - head_ptr[QueueIdxW-1:0];
    assign entry_visible[entry] = ({1'b0, entry_age[entry]} < queue_fill);
  end

  // walkers
  logic [NumPorts-1:0][QueueDepth-1:0] walker_done;
  err_key_t [NumPorts-1:0][QueueDepth-1:0] walker_err_key;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  ptr_t [NumPorts-1:0] walker_aw_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPorts-1:0] walker_stall;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    mpim_wb_walker #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth),
      .Port      (port)
    ) u_walker (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .seq_cmd_table_i            (seq_cmd_table_i),
      .seq_head_ptr_i             (head_ptr),
      .seq_tail_ptr_i             (tail_ptr),
      .seq_release_ptr_i          (release_ptr),
      .wb_entry_age_i             (entry_age),
      .walker_done_o              (walker_done[port]),
      .walker_err_key_o           (walker_err_key[port]),
      .walker_aw_ptr_o            (walker_aw_ptr[port]),
      .wb_opbuf_lookup_valid_o    (wb_opbuf_lookup_valid_o[port]),
      .wb_opbuf_lookup_o          (wb_opbuf_lookup_o[port]),
      .opbuf_wb_lookup_ready_i    (opbuf_wb_lookup_ready_i[port]),
      .opbuf_wb_lookup_rsp_valid_i(opbuf_wb_lookup_rsp_valid_i[port]),
      .opbuf_wb_lookup_rsp_i      (opbuf_wb_lookup_rsp_i[port]),
      .wb_opbuf_rd_valid_o        (wb_opbuf_rd_valid_o[port]),
      .wb_opbuf_rd_o              (wb_opbuf_rd_o[port]),
      .opbuf_wb_rd_ready_i        (opbuf_wb_rd_ready_i[port]),
      .opbuf_wb_rd_valid_i        (opbuf_wb_rd_valid_i[port]),
      .opbuf_wb_rd_data_i         (opbuf_wb_rd_data_i[port]),
      .wb_vp_aw_valid_o           (wb_vp_aw_valid_o[port]),
      .wb_vp_aw_o                 (wb_vp_aw_o[port]),
      .vp_wb_aw_ready_i           (vp_wb_aw_ready_i[port]),
      .wb_vp_w_valid_o            (wb_vp_w_valid_o[port]),
      .wb_vp_w_o                  (wb_vp_w_o[port]),
      .vp_wb_w_ready_i            (vp_wb_w_ready_i[port]),
      .vp_wb_b_valid_i            (vp_wb_b_valid_i[port]),
      .vp_wb_b_err_i              (vp_wb_b_err_i[port]),
      .walker_stall_o             (walker_stall[port])
    );
  end

  // per-entry reduction over ports
  logic [QueueDepth-1:0] entry_done;
  err_key_t [QueueDepth-1:0] entry_err_key;
  logic [QueueDepth-1:0] visible_settled;

  mpim_entry_reduce #(
    .NumPorts  (NumPorts),
    .QueueDepth(QueueDepth),
    .KeyW      (WriteErrKeyW)
  ) u_reduce (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .entry_visible_i(entry_visible),
    .port_done_i    (walker_done),
    .port_key_i     (walker_err_key),
    .entry_done_o   (entry_done),
    .entry_key_o    (entry_err_key),
    .entry_settled_o(visible_settled)
  );

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_out
    assign wb_seq_write_done_o[entry] = visible_settled[entry] && entry_done[entry];
    assign wb_seq_write_err_o[entry] = '{
            err: visible_settled[entry] && !entry_err_key[entry][WriteErrKeyW-1],
            sector: entry_err_key[entry][SectorIdxW-1:0]
        };
  end

  // stalls
  logic stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= |walker_stall;
    end
  end

  assign wb_regs_stall_o = stall_q;

endmodule
