module mpim_writeback
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts   = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth
) (
  input logic clk_i,
  input logic rst_ni,

  // command table and release frontier
  /* verilator lint_off UNUSEDSIGNAL */  // operand b, type and scalar belong to the lanes
  input  cmd_info_t  [QueueDepth-1:0] seq_cmd_table_i,
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // upper pointer bits stay zero below the largest depth
  input  cmd_ptr_t                    seq_head_ptr_i,
  input  cmd_ptr_t                    seq_tail_ptr_i,
  input  cmd_ptr_t                    seq_release_ptr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic       [QueueDepth-1:0] wb_seq_write_done_o,
  output write_err_t [QueueDepth-1:0] wb_seq_write_err_o,
  output logic       [QueueDepth-1:0] wb_seq_read_busy_o,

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
  localparam int unsigned PortSelW = $clog2(NumPorts);
  localparam int unsigned WriteErrKeyW = SectorIdxW + 1;

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [PortSelW-1:0] port_sel_t;
  typedef logic [WriteErrKeyW-1:0] err_key_t;

  // the queue wraps at twice its depth
  ptr_t head_ptr;
  ptr_t tail_ptr;
  ptr_t release_ptr;
  ptr_t queue_fill;
  ptr_t release_fill;
  ptr_t tail_seen_q;
  ptr_t arrive_count;

  assign head_ptr = seq_head_ptr_i[QueuePtrW-1:0];
  assign tail_ptr = seq_tail_ptr_i[QueuePtrW-1:0];
  assign release_ptr = seq_release_ptr_i[QueuePtrW-1:0];
  assign queue_fill = tail_ptr - head_ptr;
  assign release_fill = release_ptr - head_ptr;
  assign arrive_count = tail_ptr - tail_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_seen_q <= '0;
    end else begin
      tail_seen_q <= tail_ptr;
    end
  end

  // visibility, arrival and release of every entry
  logic [QueueDepth-1:0] entry_visible;
  logic [QueueDepth-1:0] entry_arrive;
  logic [QueueDepth-1:0] entry_released;
  logic [QueueDepth-1:0] arrive_q;
  logic [QueueDepth-1:0] known_q;
  logic [QueueDepth-1:0] released_q;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_age
    entry_t age;
    entry_t arrive_age;

    assign age = entry_t'(entry) - head_ptr[QueueIdxW-1:0];
    assign arrive_age = entry_t'(entry) - tail_seen_q[QueueIdxW-1:0];
    assign entry_visible[entry] = ({1'b0, age} < queue_fill);
    assign entry_arrive[entry] = ({1'b0, arrive_age} < arrive_count);
    assign entry_released[entry] = ({1'b0, age} < release_fill);
  end

  // an entry is known to the walkers from the cycle their pending bits hold it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q   <= '0;
      known_q    <= '0;
      released_q <= '0;
    end else begin
      arrive_q   <= entry_arrive;
      known_q    <= entry_visible & (known_q | arrive_q);
      released_q <= entry_visible & entry_released;
    end
  end

  // fields of each entry that the walkers use, computed once per entry
  logic [QueueDepth-1:0] entry_run;
  logic [QueueDepth-1:0] entry_fill;
  sector_addr_t [QueueDepth-1:0] entry_dst;
  logic [QueueDepth-1:0][SectorCntW-1:0] entry_sectors;
  logic [QueueDepth-1:0][SectorOffW:0] entry_last_bytes;
  port_sel_t [QueueDepth-1:0] entry_bank_delta;
  logic [NumPorts-1:0][QueueDepth-1:0] port_work;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic [SectorCntW-1:0] sectors;
    port_sel_t dst_port;
    port_sel_t partial_ports;
    logic [NumPorts-1:0] partial_mask;
    /* verilator lint_off UNUSEDSIGNAL */  // the lower copy only feeds the rotation
    logic [2*NumPorts-1:0] partial_rotated;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NumPorts-1:0] work;

    assign sectors = seq_cmd_table_i[entry].num_sectors;
    assign dst_port = seq_cmd_table_i[entry].dst[PortSelW-1:0];
    assign partial_ports = sectors[PortSelW-1:0];

    assign entry_run[entry] = seq_cmd_table_i[entry].run;
    assign entry_fill[entry] = (seq_cmd_table_i[entry].opcode == OpFill);
    assign entry_dst[entry] = seq_cmd_table_i[entry].dst;
    assign entry_sectors[entry] = sectors;
    assign entry_last_bytes[entry] = seq_cmd_table_i[entry].last_bytes;
    assign entry_bank_delta[entry] = seq_cmd_table_i[entry].src_a[PortSelW-1:0] - dst_port;

    // ports with a sector in the last, incomplete round, counted from the
    // destination's first port
    assign partial_mask = ~({NumPorts{1'b1}} << partial_ports);
    assign partial_rotated = {partial_mask, partial_mask} << dst_port;
    assign work = partial_rotated[2*NumPorts-1:NumPorts]
                  | {NumPorts{(sectors >> PortSelW) != '0}};

    for (genvar port = 0; port < NumPorts; port++) begin : g_work
      assign port_work[port][entry] = work[port];
    end
  end

  // one walker and one sender per port
  logic [NumPorts-1:0][QueueDepth-1:0] walker_done;
  err_key_t [NumPorts-1:0][QueueDepth-1:0] walker_err_key;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  entry_t [NumPorts-1:0] sender_aw_entry;
  logic [NumPorts-1:0] sender_w_open;
  logic [NumPorts-1:0] sender_b_valid;
  entry_t [NumPorts-1:0] sender_b_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPorts-1:0] sender_stall;
  logic [NumPorts-1:0] sender_release_valid;
  entry_t [NumPorts-1:0] sender_release_entry;
  logic [NumPorts-1:0] sender_engine_busy;
  entry_t [NumPorts-1:0] sender_engine_entry;
  logic [NumPorts-1:0] sender_request_busy;
  entry_t [NumPorts-1:0] sender_request_entry;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic item_valid;
    logic item_ready;
    entry_t item_entry;
    round_t item_round;
    sector_idx_t item_sector;
    port_idx_t item_bank;
    operand_e item_operand;
    sector_addr_t item_addr;
    logic item_last;
    logic [SectorOffW:0] item_last_bytes;
    logic drop_valid;
    entry_t drop_entry;
    sector_idx_t b_sector;
    logic b_err;

    mpim_wb_walker #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth),
      .Port      (port)
    ) u_walker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_entry_i      (head_ptr[QueueIdxW-1:0]),
      .entry_visible_i   (entry_visible),
      .entry_arrive_i    (arrive_q),
      .entry_known_i     (known_q),
      .entry_run_i       (entry_run),
      .entry_work_i      (port_work[port]),
      .entry_fill_i      (entry_fill),
      .entry_dst_i       (entry_dst),
      .entry_sectors_i   (entry_sectors),
      .entry_last_bytes_i(entry_last_bytes),
      .entry_bank_delta_i(entry_bank_delta),
      .item_valid_o      (item_valid),
      .item_ready_i      (item_ready),
      .item_entry_o      (item_entry),
      .item_round_o      (item_round),
      .item_sector_o     (item_sector),
      .item_bank_o       (item_bank),
      .item_operand_o    (item_operand),
      .item_addr_o       (item_addr),
      .item_last_o       (item_last),
      .item_last_bytes_o (item_last_bytes),
      .drop_valid_i      (drop_valid),
      .drop_entry_i      (drop_entry),
      .release_valid_i   (sender_release_valid[port]),
      .release_entry_i   (sender_release_entry[port]),
      .b_valid_i         (sender_b_valid[port]),
      .b_entry_i         (sender_b_entry[port]),
      .b_sector_i        (b_sector),
      .b_err_i           (b_err),
      .walker_done_o     (walker_done[port]),
      .walker_err_key_o  (walker_err_key[port])
    );

    mpim_wb_sender #(
      .QueueDepth(QueueDepth)
    ) u_sender (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .item_valid_i               (item_valid),
      .item_ready_o               (item_ready),
      .item_entry_i               (item_entry),
      .item_round_i               (item_round),
      .item_sector_i              (item_sector),
      .item_bank_i                (item_bank),
      .item_operand_i             (item_operand),
      .item_addr_i                (item_addr),
      .item_last_i                (item_last),
      .item_last_bytes_i          (item_last_bytes),
      .entry_released_i           (released_q),
      .entry_run_i                (entry_run),
      .drop_valid_o               (drop_valid),
      .drop_entry_o               (drop_entry),
      .release_valid_o            (sender_release_valid[port]),
      .release_entry_o            (sender_release_entry[port]),
      .engine_busy_o              (sender_engine_busy[port]),
      .engine_entry_o             (sender_engine_entry[port]),
      .request_busy_o             (sender_request_busy[port]),
      .request_entry_o            (sender_request_entry[port]),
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
      .b_valid_o                  (sender_b_valid[port]),
      .b_entry_o                  (sender_b_entry[port]),
      .b_sector_o                 (b_sector),
      .b_err_o                    (b_err),
      .aw_entry_o                 (sender_aw_entry[port]),
      .w_open_o                   (sender_w_open[port]),
      .stall_o                    (sender_stall[port])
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

  // Entries with a buffer read that is not yet granted, or that a sender is
  // about to request. The slot flush of a stopped command waits for them,
  // because such a read may not be withdrawn and must not meet a freed slot.
  logic [QueueDepth-1:0] read_busy;
  logic [QueueDepth-1:0] read_busy_q;

  always_comb begin
    read_busy = '0;
    for (int port = 0; port < NumPorts; port++) begin
      read_busy[sender_engine_entry[port]] |= sender_engine_busy[port];
      read_busy[sender_request_entry[port]] |= sender_request_busy[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= '0;
    end else begin
      read_busy_q <= read_busy;
    end
  end

  assign wb_seq_read_busy_o = read_busy_q;

  // stalls
  logic stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= |sender_stall;
    end
  end

  assign wb_regs_stall_o = stall_q;

endmodule
