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
  input  logic          [QueueDepth-1:0]      seq_src_wait_i,
  input  src_producer_t [QueueDepth-1:0][1:0] seq_src_producer_i,

  // links to an older command's result
  output logic       [NumPorts-1:0] fetch_opbuf_link_valid_o,
  output slot_link_t [NumPorts-1:0] fetch_opbuf_link_o,
  input  logic       [NumPorts-1:0] opbuf_fetch_link_done_i,
  input  logic       [NumPorts-1:0] opbuf_fetch_link_ok_i
);

  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned QueuePtrW = QueueIdxW + 1;
  localparam int unsigned PortSelW = $clog2(NumPorts);
  localparam int unsigned ReadErrKeyW = SectorIdxW + 2;
  localparam int unsigned WalkerKeyW = 1 + 2 * QueueIdxW;
  localparam int unsigned TagCountW = $clog2(VaultReadTags + 1);

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [PortSelW-1:0] port_sel_t;
  typedef logic [ReadErrKeyW-1:0] err_key_t;
  typedef logic [WalkerKeyW-1:0] walker_key_t;
  typedef logic [TagCountW-1:0] tag_count_t;

  // the queue wraps at twice its depth
  ptr_t head_ptr;
  ptr_t tail_ptr;
  ptr_t queue_fill;

  assign head_ptr   = seq_head_ptr_i[QueuePtrW-1:0];
  assign tail_ptr   = seq_tail_ptr_i[QueuePtrW-1:0];
  assign queue_fill = tail_ptr - head_ptr;

  // visibility, registered for the walkers
  logic [QueueDepth-1:0] entry_visible;
  logic [QueueDepth-1:0] visible_q;
  logic [QueueDepth-1:0] from_head_q;
  entry_t head_index_q;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_visible
    entry_t age;

    assign age = entry_t'(entry) - head_ptr[QueueIdxW-1:0];
    assign entry_visible[entry] = ({1'b0, age} < queue_fill);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visible_q <= '0;
      from_head_q <= '1;
      head_index_q <= '0;
    end else begin
      visible_q <= entry_visible;
      head_index_q <= head_ptr[QueueIdxW-1:0];
      for (int entry = 0; entry < QueueDepth; entry++) begin
        from_head_q[entry] <= (entry_t'(entry) >= head_ptr[QueueIdxW-1:0]);
      end
    end
  end

  // tag limit, registered
  tag_count_t tag_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_limit_q <= tag_count_t'(EngineReadTags);
    end else begin
      tag_limit_q <= tag_count_t'(regs_fetch_tag_limit_i);
    end
  end

  typedef struct packed {
    logic fill;
    logic copy;
    logic two;
    logic wide;
  } entry_class_t;

  // fields shared by every walker, decoded once per entry
  logic [QueueDepth-1:0] entry_run;
  entry_class_t [QueueDepth-1:0] entry_class;
  entry_class_t [QueueDepth-1:0] entry_class_q;
  logic [QueueDepth-1:0] entry_fill;
  logic [QueueDepth-1:0] entry_two;
  logic [QueueDepth-1:0] entry_ready_on_fill;
  logic [QueueDepth-1:0] entry_wide;
  logic [QueueDepth-1:0][SectorCntW-1:0] entry_sectors;
  sector_addr_t [QueueDepth-1:0] entry_first_base;
  sector_addr_t [QueueDepth-1:0] entry_second_base;
  logic [QueueDepth-1:0][63:0] entry_scalar;
  logic [NumPorts-1:0][QueueDepth-1:0] entry_work;
  logic [NumPorts-1:0][QueueDepth-1:0] entry_work_q;
  src_producer_t [QueueDepth-1:0] entry_a_producer;
  src_producer_t [QueueDepth-1:0] entry_b_producer;

  function automatic logic [NumPorts-1:0] rotate_ports(logic [NumPorts-1:0] ports, port_sel_t first);
    /* verilator lint_off UNUSEDSIGNAL */  // the low half is the rotated-out copy
    logic [2*NumPorts-1:0] doubled;
    /* verilator lint_on UNUSEDSIGNAL */
    doubled = {ports, ports} << first;
    return doubled[2*NumPorts-1:NumPorts];
  endfunction

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    opcode_e opcode;
    logic [NumPorts-1:0] span;
    logic [NumPorts-1:0] first_ports;
    logic [NumPorts-1:0] second_ports;
    port_sel_t first_port;

    assign opcode = seq_cmd_table_i[entry].opcode;
    assign entry_class[entry] = '{
            fill: (opcode == OpFill),
            copy: (opcode == OpCopy),
            two: op_reads_b_vector(opcode, seq_cmd_table_i[entry].b_scalar),
            wide: type_is_wide(seq_cmd_table_i[entry].etype)
        };
    assign first_port = entry_class[entry].fill ? seq_cmd_table_i[entry].dst[PortSelW-1:0]
                                                : seq_cmd_table_i[entry].src_a[PortSelW-1:0];

    assign entry_run[entry] = seq_cmd_table_i[entry].run;
    assign entry_fill[entry] = entry_class_q[entry].fill;
    assign entry_two[entry] = entry_class_q[entry].two;
    assign entry_ready_on_fill[entry] = entry_class_q[entry].fill || entry_class_q[entry].copy;
    assign entry_wide[entry] = entry_class_q[entry].wide;
    assign entry_sectors[entry] = seq_cmd_table_i[entry].num_sectors;
    assign entry_first_base[entry] = entry_class_q[entry].fill ? seq_cmd_table_i[entry].dst
                                                              : seq_cmd_table_i[entry].src_a;
    assign entry_second_base[entry] = seq_cmd_table_i[entry].src_b;
    assign entry_scalar[entry] = seq_cmd_table_i[entry].scalar;

    assign entry_a_producer[entry] = seq_src_producer_i[entry][0];

    assign entry_b_producer[entry] = seq_src_producer_i[entry][1];

    // ports with a sector of the operand, the span rotated to its first port
    for (genvar port = 0; port < NumPorts; port++) begin : g_span
      assign span[port] = (SectorCntW'(port) < entry_sectors[entry]);
    end

    assign first_ports = rotate_ports(span, first_port);
    assign second_ports = entry_class[entry].two
                        ? rotate_ports(span, seq_cmd_table_i[entry].src_b[PortSelW-1:0]) : '0;

    for (genvar port = 0; port < NumPorts; port++) begin : g_work
      assign entry_work[port][entry] = first_ports[port] || second_ports[port];
    end
  end

  // The class and the work masks are registered to keep the opcode decode off the walkers'
  // pick path. They stay in step with visible_q because the sequencer writes an entry in the
  // cycle its tail passes it, and the fields they come from hold while the entry is visible.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_class_q <= '0;
      entry_work_q <= '0;
    end else begin
      entry_class_q <= entry_class;
      entry_work_q <= entry_work;
    end
  end

  // walkers
  walker_key_t [NumPorts-1:0] walker_key;
  walker_key_t oldest_key;
  logic [NumPorts-1:0][QueueDepth-1:0] walker_done;
  err_key_t [NumPorts-1:0][QueueDepth-1:0] walker_err_key;
  /* verilator lint_off UNUSEDSIGNAL */  // tag use is observed by the bound checker
  tag_count_t [NumPorts-1:0] walker_tags_held;
  logic [NumPorts-1:0] walker_tag_claim;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPorts-1:0] walker_tag_stall;
  logic [NumPorts-1:0] walker_slot_stall;
  logic oldest_valid;
  entry_t oldest_entry;

  assign oldest_valid = !oldest_key[WalkerKeyW-1];
  assign oldest_entry = oldest_key[QueueIdxW-1:0];

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    mpim_fetch_walker #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth),
      .Port      (port)
    ) u_walker (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .fetch_entry_visible_i      (visible_q),
      .fetch_entry_from_head_i    (from_head_q),
      .fetch_head_index_i         (head_index_q),
      .fetch_entry_work_i         (entry_work_q[port]),
      .fetch_entry_run_i          (entry_run),
      .fetch_entry_fill_i         (entry_fill),
      .fetch_entry_two_i          (entry_two),
      .fetch_entry_ready_on_fill_i(entry_ready_on_fill),
      .fetch_entry_sectors_i      (entry_sectors),
      .fetch_entry_first_base_i   (entry_first_base),
      .fetch_entry_second_base_i  (entry_second_base),
      .fetch_entry_wide_i         (entry_wide),
      .fetch_entry_scalar_i       (entry_scalar),
      .seq_src_wait_i             (seq_src_wait_i),
      .fetch_entry_a_producer_i   (entry_a_producer),
      .fetch_entry_b_producer_i   (entry_b_producer),
      .fetch_tag_limit_i          (tag_limit_q),
      .walker_key_o               (walker_key[port]),
      .fetch_oldest_valid_i       (oldest_valid),
      .fetch_oldest_entry_i       (oldest_entry),
      .walker_done_o              (walker_done[port]),
      .walker_err_key_o           (walker_err_key[port]),
      .fetch_vp_ar_valid_o        (fetch_vp_ar_valid_o[port]),
      .fetch_vp_ar_o              (fetch_vp_ar_o[port]),
      .vp_fetch_ar_ready_i        (vp_fetch_ar_ready_i[port]),
      .vp_fetch_r_valid_i         (vp_fetch_r_valid_i[port]),
      .vp_fetch_r_i               (vp_fetch_r_i[port]),
      .fetch_vp_r_ready_o         (fetch_vp_r_ready_o[port]),
      .fetch_opbuf_alloc_valid_o  (fetch_opbuf_alloc_valid_o[port]),
      .fetch_opbuf_alloc_o        (fetch_opbuf_alloc_o[port]),
      .opbuf_fetch_alloc_ready_i  (opbuf_fetch_alloc_ready_i[port]),
      .opbuf_fetch_alloc_slot_i   (opbuf_fetch_alloc_slot_i[port]),
      .fetch_opbuf_fill_valid_o   (fetch_opbuf_fill_valid_o[port]),
      .fetch_opbuf_fill_o         (fetch_opbuf_fill_o[port]),
      .opbuf_fetch_fill_ready_i   (opbuf_fetch_fill_ready_i[port]),
      .fetch_opbuf_link_valid_o   (fetch_opbuf_link_valid_o[port]),
      .fetch_opbuf_link_o         (fetch_opbuf_link_o[port]),
      .opbuf_fetch_link_done_i    (opbuf_fetch_link_done_i[port]),
      .opbuf_fetch_link_ok_i      (opbuf_fetch_link_ok_i[port]),
      .walker_tags_held_o         (walker_tags_held[port]),
      .walker_tag_claim_o         (walker_tag_claim[port]),
      .walker_tag_stall_o         (walker_tag_stall[port]),
      .walker_slot_stall_o        (walker_slot_stall[port])
    );
  end

  // oldest command still allocating. A late minimum is never younger than
  // the true one, because walkers only move to younger entries, so at worst
  // no walker takes the reserve for a few cycles.
  mpim_min_tree #(
    .NumIn(NumPorts),
    .KeyW (WalkerKeyW)
  ) u_oldest_tree (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .key_i (walker_key),
    .key_o (oldest_key)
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

endmodule
