module mpim_fetch
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned EngineReadTags = DefEngineReadTags
) (
  input logic clk_i,
  input logic rst_ni,

  // command table
  input  cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
  /* verilator lint_off UNUSEDSIGNAL */  // upper pointer bits stay zero below the largest depth
  input  cmd_ptr_t                   seq_head_ptr_i,
  input  cmd_ptr_t                   seq_tail_ptr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic      [QueueDepth-1:0] fetch_seq_src_done_o,
  output read_err_t [QueueDepth-1:0] fetch_seq_read_err_o,

  // sector reads
  output logic          [NumPorts-1:0] fetch_vp_ar_valid_o,
  output engine_rreq_t  [NumPorts-1:0] fetch_vp_ar_o,
  input  logic          [NumPorts-1:0] vp_fetch_ar_ready_i,
  input  logic          [NumPorts-1:0] vp_fetch_r_valid_i,
  input  engine_rdata_t [NumPorts-1:0] vp_fetch_r_i,

  // slot allocation and fills
  output logic        [NumPorts-1:0] fetch_opbuf_alloc_valid_o,
  output slot_alloc_t [NumPorts-1:0] fetch_opbuf_alloc_o,
  input  logic        [NumPorts-1:0] opbuf_fetch_alloc_ready_i,
  input  slot_idx_t   [NumPorts-1:0] opbuf_fetch_alloc_slot_i,
  output logic        [NumPorts-1:0] fetch_opbuf_fill_valid_o,
  output slot_fill_t  [NumPorts-1:0] fetch_opbuf_fill_o,

  // stall indications for the counters
  output logic fetch_regs_tag_stall_o,
  output logic fetch_regs_slot_stall_o,

  // fill and read data handshakes, tag limit, source waits
  input  logic       [  NumPorts-1:0] opbuf_fetch_fill_ready_i,
  output logic       [  NumPorts-1:0] fetch_vp_r_ready_o,
  input  tag_limit_t                  regs_fetch_tag_limit_i,
  input  logic       [QueueDepth-1:0] seq_src_wait_i
);

  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned QueuePtrW = QueueIdxW + 1;
  localparam int unsigned ReadErrKeyW = SectorIdxW + 2;

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [ReadErrKeyW-1:0] err_key_t;

  // the queue wraps at twice its depth
  ptr_t head_ptr;
  ptr_t tail_ptr;
  ptr_t queue_fill;

  assign head_ptr   = seq_head_ptr_i[QueuePtrW-1:0];
  assign tail_ptr   = seq_tail_ptr_i[QueuePtrW-1:0];
  assign queue_fill = tail_ptr - head_ptr;

  // entry ages and visibility
  entry_t [QueueDepth-1:0] entry_age;
  logic   [QueueDepth-1:0] entry_visible;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_age
    assign entry_age[entry] = entry_t'(entry) - head_ptr[QueueIdxW-1:0];
    assign entry_visible[entry] = ({1'b0, entry_age[entry]} < queue_fill);
  end

  // walkers
  ptr_t [NumPorts-1:0] walker_age;
  ptr_t [NumPorts-1:0] walker_ptr;
  logic oldest_valid;
  ptr_t oldest_age;
  ptr_t oldest_ptr;
  logic [NumPorts-1:0][QueueDepth-1:0] walker_done;
  err_key_t [NumPorts-1:0][QueueDepth-1:0] walker_err_key;
  logic [NumPorts-1:0] walker_tag_stall;
  logic [NumPorts-1:0] walker_slot_stall;

  assign oldest_valid = (oldest_age != '1);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    mpim_fetch_walker #(
      .NumPorts      (NumPorts),
      .QueueDepth    (QueueDepth),
      .EngineReadTags(EngineReadTags),
      .Port          (port)
    ) u_walker (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .seq_cmd_table_i          (seq_cmd_table_i),
      .seq_head_ptr_i           (head_ptr),
      .seq_tail_ptr_i           (tail_ptr),
      .fetch_entry_age_i        (entry_age),
      .walker_age_o             (walker_age[port]),
      .walker_ptr_o             (walker_ptr[port]),
      .fetch_oldest_valid_i     (oldest_valid),
      .fetch_oldest_ptr_i       (oldest_ptr),
      .walker_done_o            (walker_done[port]),
      .walker_err_key_o         (walker_err_key[port]),
      .fetch_vp_ar_valid_o      (fetch_vp_ar_valid_o[port]),
      .fetch_vp_ar_o            (fetch_vp_ar_o[port]),
      .vp_fetch_ar_ready_i      (vp_fetch_ar_ready_i[port]),
      .vp_fetch_r_valid_i       (vp_fetch_r_valid_i[port]),
      .vp_fetch_r_i             (vp_fetch_r_i[port]),
      .fetch_opbuf_alloc_valid_o(fetch_opbuf_alloc_valid_o[port]),
      .fetch_opbuf_alloc_o      (fetch_opbuf_alloc_o[port]),
      .opbuf_fetch_alloc_ready_i(opbuf_fetch_alloc_ready_i[port]),
      .opbuf_fetch_alloc_slot_i (opbuf_fetch_alloc_slot_i[port]),
      .fetch_opbuf_fill_valid_o (fetch_opbuf_fill_valid_o[port]),
      .fetch_opbuf_fill_o       (fetch_opbuf_fill_o[port]),
      .walker_tag_stall_o       (walker_tag_stall[port]),
      .walker_slot_stall_o      (walker_slot_stall[port])
    );
  end

  // oldest current command
  // walkers of one age share one pointer, so the pointer rides in the key
  logic [NumPorts-1:0][2*QueuePtrW-1:0] walker_key;

  for (genvar port = 0; port < NumPorts; port++) begin : g_key
    assign walker_key[port] = {walker_age[port], walker_ptr[port]};
  end

  mpim_min_tree #(
    .NumIn(NumPorts),
    .KeyW (2 * QueuePtrW)
  ) u_oldest_tree (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .key_i (walker_key),
    .key_o ({oldest_age, oldest_ptr})
  );

  // per-entry reduction over ports
  logic [QueueDepth-1:0] entry_done;
  err_key_t [QueueDepth-1:0] entry_err_key;
  logic [QueueDepth-1:0] visible_settled;

  mpim_entry_reduce #(
    .NumPorts  (NumPorts),
    .QueueDepth(QueueDepth),
    .KeyW      (ReadErrKeyW)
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
    logic err_seen;

    assign err_seen = visible_settled[entry] && !entry_err_key[entry][ReadErrKeyW-1];
    assign fetch_seq_src_done_o[entry] = visible_settled[entry] && entry_done[entry];
    assign fetch_seq_read_err_o[entry] = '{
            err: err_seen,
            operand: entry_err_key[entry][0] ? OperandB : OperandA,
            sector: entry_err_key[entry][SectorIdxW:1]
        };
  end

  // stalls
  logic tag_stall_q;
  logic slot_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_stall_q  <= 1'b0;
      slot_stall_q <= 1'b0;
    end else begin
      tag_stall_q  <= |walker_tag_stall;
      slot_stall_q <= |walker_slot_stall;
    end
  end

  assign fetch_regs_tag_stall_o  = tag_stall_q;
  assign fetch_regs_slot_stall_o = slot_stall_q;

  assign fetch_vp_r_ready_o = '1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = (^opbuf_fetch_fill_ready_i) ^ (^regs_fetch_tag_limit_i) ^ (^seq_src_wait_i);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
