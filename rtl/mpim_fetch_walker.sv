module mpim_fetch_walker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned EngineReadTags = DefEngineReadTags,
  parameter int unsigned Port = 0,
  localparam int unsigned QueueIdxW = $clog2(QueueDepth),
  localparam int unsigned QueuePtrW = QueueIdxW + 1,
  localparam int unsigned ReadErrKeyW = SectorIdxW + 2
) (
  input logic clk_i,
  input logic rst_ni,

  // command table
  input cmd_info_t [QueueDepth-1:0]                seq_cmd_table_i,
  input logic      [ QueuePtrW-1:0]                seq_head_ptr_i,
  input logic      [ QueuePtrW-1:0]                seq_tail_ptr_i,
  input logic      [QueueDepth-1:0][QueueIdxW-1:0] fetch_entry_age_i,

  // oldest current command over all walkers
  output logic [QueuePtrW-1:0] walker_age_o,
  output logic [QueuePtrW-1:0] walker_ptr_o,
  input  logic                 fetch_oldest_valid_i,
  input  logic [QueuePtrW-1:0] fetch_oldest_ptr_i,

  // per-entry progress of this port
  output logic [QueueDepth-1:0]                  walker_done_o,
  output logic [QueueDepth-1:0][ReadErrKeyW-1:0] walker_err_key_o,

  // sector reads
  output logic          fetch_vp_ar_valid_o,
  output engine_rreq_t  fetch_vp_ar_o,
  input  logic          vp_fetch_ar_ready_i,
  input  logic          vp_fetch_r_valid_i,
  input  engine_rdata_t vp_fetch_r_i,

  // slot allocation and fills
  output logic        fetch_opbuf_alloc_valid_o,
  output slot_alloc_t fetch_opbuf_alloc_o,
  input  logic        opbuf_fetch_alloc_ready_i,
  input  slot_idx_t   opbuf_fetch_alloc_slot_i,
  output logic        fetch_opbuf_fill_valid_o,
  output slot_fill_t  fetch_opbuf_fill_o,

  // stalls
  output logic walker_tag_stall_o,
  output logic walker_slot_stall_o
);

  localparam int unsigned PortSelW = $clog2(NumPorts);
  localparam int unsigned RoundBits = SectorIdxW - PortSelW;
  localparam int unsigned Rounds = MaxSectors / NumPorts;
  localparam int unsigned CountW = $clog2(2 * Rounds + 1);
  localparam int unsigned TagW = $clog2(EngineReadTags);
  localparam int unsigned FillJobs = 2;

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [PortSelW-1:0] port_sel_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [ReadErrKeyW-1:0] err_key_t;

  typedef enum logic [1:0] {
    WalkSeek,
    WalkPrep,
    WalkVisit
  } walk_state_e;

  typedef struct packed {
    logic run;
    opcode_e opcode;
    logic wide;
    logic b_scalar;
    logic [SectorCntW-1:0] num_sectors;
    sector_addr_t src_a;
    sector_addr_t src_b;
    sector_addr_t dst;
    logic [63:0] scalar;
  } walk_cmd_t;

  typedef struct packed {
    operand_e operand;
    sector_addr_t base;
    port_sel_t offset;
  } walk_operand_t;

  typedef struct packed {
    entry_t entry;
    operand_e operand;
    sector_idx_t sector;
    sector_addr_t addr;
    logic fill;
    logic ready_on_fill;
  } visit_t;

  typedef struct packed {
    slot_idx_t slot;
    entry_t entry;
    logic operand_b;
    sector_idx_t sector;
    beat_idx_t beat;
    logic err;
  } tag_info_t;

  typedef struct packed {
    slot_idx_t slot;
    entry_t entry;
    logic wide;
    logic [63:0] scalar;
  } fill_job_t;

  // walk pointer and command
  walk_state_e state_q;
  ptr_t walk_ptr_q;
  entry_t walk_entry;
  logic walk_has_work;
  ptr_t walk_age;
  ptr_t queue_fill;
  logic walk_behind;
  logic entry_live;
  walk_cmd_t cmd_q;
  logic run_live_q;

  assign walk_entry = walk_ptr_q[QueueIdxW-1:0];
  assign walk_has_work = (walk_ptr_q != seq_tail_ptr_i);
  assign walk_age = walk_ptr_q - seq_head_ptr_i;
  assign queue_fill = seq_tail_ptr_i - seq_head_ptr_i;

  // an entry that did not run can be freed before every walker has skipped
  // it, so a walker behind the head skips ahead without reading the table
  assign walk_behind = (walk_age > queue_fill);
  assign entry_live = run_live_q && !walk_behind;

  // operand order at this port
  walk_operand_t first_q;
  walk_operand_t second_q;
  logic two_operands_q;
  logic copy_cmd_q;
  logic fill_cmd_q;
  walk_operand_t operand_a;
  walk_operand_t operand_b;
  walk_operand_t operand_d;

  assign operand_a = '{
          operand: OperandA,
          base: cmd_q.src_a,
          offset: port_sel_t'(Port) - cmd_q.src_a[PortSelW-1:0]
      };
  assign operand_b = '{
          operand: OperandB,
          base: cmd_q.src_b,
          offset: port_sel_t'(Port) - cmd_q.src_b[PortSelW-1:0]
      };
  assign operand_d = '{
          operand: OperandD,
          base: cmd_q.dst,
          offset: port_sel_t'(Port) - cmd_q.dst[PortSelW-1:0]
      };

  // visit sequence
  logic [RoundBits:0] round_q;
  logic phase_q;
  walk_operand_t current;
  logic [SectorCntW-1:0] current_index;
  logic current_in_range;
  logic visit_valid_q;
  visit_t visit_q;
  logic visit_free;
  logic walk_start;
  logic walk_advance;
  logic alloc_fire;

  assign current = phase_q ? second_q : first_q;
  assign current_index = {round_q, current.offset};
  assign current_in_range = (current_index < cmd_q.num_sectors);
  assign visit_free = !visit_valid_q || alloc_fire;
  assign walk_start = (state_q == WalkSeek) && walk_has_work && !walk_behind;

  always_comb begin
    walk_advance = 1'b0;
    if (state_q == WalkSeek) begin
      walk_advance = walk_behind;
    end else if (state_q == WalkPrep) begin
      walk_advance = walk_behind || !cmd_q.run || (cmd_q.num_sectors == '0);
    end else if (state_q == WalkVisit) begin
      walk_advance = !entry_live || (visit_free && !current_in_range);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkSeek;
      walk_ptr_q <= '0;
    end else begin
      unique case (state_q)
        WalkSeek: begin
          if (walk_start) begin
            state_q <= WalkPrep;
          end
        end
        WalkPrep: begin
          state_q <= walk_advance ? WalkSeek : WalkVisit;
        end
        WalkVisit: begin
          if (walk_advance) begin
            state_q <= WalkSeek;
          end
        end
        default: begin
          state_q <= WalkSeek;
        end
      endcase
      if (walk_advance) begin
        walk_ptr_q <= walk_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_live_q <= 1'b0;
    end else begin
      run_live_q <= seq_cmd_table_i[walk_entry].run;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_start) begin
      cmd_q <= '{
          run: seq_cmd_table_i[walk_entry].run,
          opcode: seq_cmd_table_i[walk_entry].opcode,
          wide: type_is_wide(seq_cmd_table_i[walk_entry].etype),
          b_scalar: seq_cmd_table_i[walk_entry].b_scalar,
          num_sectors: seq_cmd_table_i[walk_entry].num_sectors,
          src_a: seq_cmd_table_i[walk_entry].src_a,
          src_b: seq_cmd_table_i[walk_entry].src_b,
          dst: seq_cmd_table_i[walk_entry].dst,
          scalar: seq_cmd_table_i[walk_entry].scalar
      };
    end
  end

  // command class
  logic reads_b_vector;

  assign reads_b_vector = op_reads_b_vector(cmd_q.opcode, cmd_q.b_scalar);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_cmd_q <= 1'b0;
      fill_cmd_q <= 1'b0;
      two_operands_q <= 1'b0;
    end else if (state_q == WalkPrep) begin
      copy_cmd_q <= (cmd_q.opcode == OpCopy);
      fill_cmd_q <= (cmd_q.opcode == OpFill);
      two_operands_q <= reads_b_vector;
    end
  end

  // ascending sector order, the lower offset first within a round
  always_ff @(posedge clk_i) begin
    if (state_q == WalkPrep) begin
      second_q <= operand_b;
      if (cmd_q.opcode == OpFill) begin
        first_q <= operand_d;
      end else if (reads_b_vector && (operand_b.offset < operand_a.offset)) begin
        first_q  <= operand_b;
        second_q <= operand_a;
      end else begin
        first_q <= operand_a;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
      phase_q <= 1'b0;
    end else if (state_q == WalkPrep) begin
      round_q <= '0;
      phase_q <= 1'b0;
    end else if ((state_q == WalkVisit) && visit_free && current_in_range) begin
      phase_q <= two_operands_q && !phase_q;
      if (!two_operands_q || phase_q) begin
        round_q <= round_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_valid_q <= 1'b0;
    end else if ((state_q == WalkVisit) && !entry_live) begin
      visit_valid_q <= 1'b0;
    end else if (visit_free) begin
      visit_valid_q <= (state_q == WalkVisit) && current_in_range;
    end
  end

  always_ff @(posedge clk_i) begin
    if (visit_free && (state_q == WalkVisit) && current_in_range) begin
      visit_q <= '{
          entry: walk_entry,
          operand: current.operand,
          sector: sector_idx_t'(current_index),
          addr: current.base + sector_addr_t'(current_index),
          fill: fill_cmd_q,
          ready_on_fill: fill_cmd_q || copy_cmd_q
      };
    end
  end

  // read tags
  logic [EngineReadTags-1:0] tag_busy_q;
  tag_info_t [EngineReadTags-1:0] tag_info_q;
  logic tag_available;
  tag_t tag_next;

  assign tag_available = !(&tag_busy_q);

  always_comb begin
    tag_next = '0;
    for (int tag = EngineReadTags - 1; tag >= 0; tag--) begin
      if (!tag_busy_q[tag]) begin
        tag_next = tag_t'(tag);
      end
    end
  end

  // allocation
  logic ar_push_ready;
  logic fill_job_push_ready;
  logic alloc_resource;

  assign alloc_resource = visit_q.fill ? fill_job_push_ready : (tag_available && ar_push_ready);
  assign fetch_opbuf_alloc_valid_o = visit_valid_q && entry_live && alloc_resource;
  assign alloc_fire = fetch_opbuf_alloc_valid_o && opbuf_fetch_alloc_ready_i;

  // a late minimum is never younger than the true one, because walkers only
  // move forward, so at worst no walker takes the reserve for a few cycles
  assign walker_age_o = (walk_has_work && !walk_behind) ? walk_age : '1;
  assign walker_ptr_o = walk_ptr_q;

  assign fetch_opbuf_alloc_o = '{
          cmd: cmd_idx_t'(visit_q.entry),
          operand: visit_q.operand,
          round: round_t'(visit_q.sector[SectorIdxW-1:PortSelW]),
          use_reserve: fetch_oldest_valid_i && !walk_behind && (walk_ptr_q == fetch_oldest_ptr_i),
          ready_on_fill: visit_q.ready_on_fill
      };

  // ar queue
  logic read_fire;
  engine_rreq_t ar_push;

  assign read_fire = alloc_fire && !visit_q.fill;
  assign ar_push   = '{tag: engine_tag_t'(tag_next), sector: visit_q.addr};

  mpim_fifo #(
    .data_t(engine_rreq_t),
    .Depth (2)
  ) u_ar_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(read_fire),
    .push_data_i (ar_push),
    .push_ready_o(ar_push_ready),
    .pop_valid_o (fetch_vp_ar_valid_o),
    .pop_data_o  (fetch_vp_ar_o),
    .pop_ready_i (vp_fetch_ar_ready_i),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // read data, one register then the tag lookup
  logic r_valid_q;
  engine_rdata_t r_q;
  tag_t r_tag;
  tag_info_t r_info;
  logic r_done;

  assign r_tag  = tag_t'(r_q.tag);
  assign r_info = tag_info_q[r_tag];
  assign r_done = r_valid_q && r_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= vp_fetch_r_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vp_fetch_r_valid_i) begin
      r_q <= vp_fetch_r_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
    end else begin
      for (int tag = 0; tag < EngineReadTags; tag++) begin
        if (read_fire && (tag_next == tag_t'(tag))) begin
          tag_busy_q[tag] <= 1'b1;
        end else if (r_done && (r_tag == tag_t'(tag))) begin
          tag_busy_q[tag] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int tag = 0; tag < EngineReadTags; tag++) begin
      if (read_fire && (tag_next == tag_t'(tag))) begin
        tag_info_q[tag] <= '{
            slot: opbuf_fetch_alloc_slot_i,
            entry: visit_q.entry,
            operand_b: (visit_q.operand == OperandB),
            sector: visit_q.sector,
            beat: '0,
            err: 1'b0
        };
      end else if (r_valid_q && (r_tag == tag_t'(tag))) begin
        tag_info_q[tag].beat <= tag_info_q[tag].beat + 1'b1;
        tag_info_q[tag].err  <= tag_info_q[tag].err || r_q.err;
      end
    end
  end

  // fill pattern jobs
  fill_job_t fill_job_push;
  fill_job_t fill_job;
  logic fill_job_valid;
  logic fill_beat_fire;
  logic fill_done;
  beat_idx_t fill_beat_q;
  beat_data_t fill_pattern;

  assign fill_job_push = '{
          slot: opbuf_fetch_alloc_slot_i,
          entry: visit_q.entry,
          wide: cmd_q.wide,
          scalar: cmd_q.scalar
      };
  assign fill_beat_fire = fill_job_valid && !r_valid_q;
  assign fill_done = fill_beat_fire && (fill_beat_q == beat_idx_t'(BeatsPerSector - 1));
  assign fill_pattern = fill_job.wide ? {(VaultDataW / 64) {fill_job.scalar}}
                                      : {(VaultDataW / 32) {fill_job.scalar[31:0]}};

  mpim_fifo #(
    .data_t(fill_job_t),
    .Depth (FillJobs)
  ) u_fill_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(alloc_fire && visit_q.fill),
    .push_data_i (fill_job_push),
    .push_ready_o(fill_job_push_ready),
    .pop_valid_o (fill_job_valid),
    .pop_data_o  (fill_job),
    .pop_ready_i (fill_done),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_beat_q <= '0;
    end else if (fill_beat_fire) begin
      fill_beat_q <= fill_beat_q + 1'b1;
    end
  end

  // fill port, vault data first
  logic fill_valid_q;
  slot_fill_t fill_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= r_valid_q || fill_job_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      fill_out_q <= '{slot: r_info.slot, beat: r_info.beat, data: r_q.data, last: r_q.last};
    end else if (fill_job_valid) begin
      fill_out_q <= '{
          slot: fill_job.slot,
          beat: fill_beat_q,
          data: fill_pattern,
          last: (fill_beat_q == beat_idx_t'(BeatsPerSector - 1))
      };
    end
  end

  assign fetch_opbuf_fill_valid_o = fill_valid_q;
  assign fetch_opbuf_fill_o = fill_out_q;

  // per-entry outstanding sectors and first read error
  count_t [QueueDepth-1:0] pending_q;
  logic [QueueDepth-1:0] err_valid_q;
  err_key_t [QueueDepth-1:0] err_key_q;
  logic [QueueDepth-1:0] entry_clear;
  logic [QueueDepth-1:0] entry_inc;
  logic [QueueDepth-1:0] entry_dec;
  logic [QueueDepth-1:0] entry_err;
  err_key_t r_err_key;

  assign r_err_key = {1'b0, r_info.sector, r_info.operand_b};

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    assign entry_clear[entry] = walk_start && (walk_entry == entry_t'(entry));
    assign entry_inc[entry] = alloc_fire && (visit_q.entry == entry_t'(entry));
    assign entry_dec[entry] = (r_done && (r_info.entry == entry_t'(entry)))
                              || (fill_done && (fill_job.entry == entry_t'(entry)));
    assign entry_err[entry] = r_done && (r_info.err || r_q.err) && (r_info.entry == entry_t'(entry))
                              && (!err_valid_q[entry] || (r_err_key < err_key_q[entry]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[entry]   <= '0;
        err_valid_q[entry] <= 1'b0;
        err_key_q[entry]   <= '1;
      end else if (entry_clear[entry]) begin
        pending_q[entry]   <= '0;
        err_valid_q[entry] <= 1'b0;
        err_key_q[entry]   <= '1;
      end else begin
        if (entry_inc[entry] != entry_dec[entry]) begin
          pending_q[entry] <= entry_inc[entry] ? pending_q[entry] + 1'b1 : pending_q[entry] - 1'b1;
        end
        if (entry_err[entry]) begin
          err_valid_q[entry] <= 1'b1;
          err_key_q[entry]   <= r_err_key;
        end
      end
    end
  end

  // progress seen from this port, valid for visible entries only
  ptr_t walk_progress;
  logic [QueueDepth-1:0] passed;
  logic [QueueDepth-1:0] reached;
  logic [QueueDepth-1:0] done_q;
  err_key_t [QueueDepth-1:0] err_out_q;

  assign walk_progress = walk_behind ? '0 : walk_age;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_progress
    assign passed[entry] = ({1'b0, fetch_entry_age_i[entry]} < walk_progress);
    assign reached[entry] = passed[entry]
                            || ((state_q != WalkSeek) && !walk_behind && (walk_entry == entry_t'(entry)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_q[entry] <= 1'b0;
        err_out_q[entry] <= '1;
      end else begin
        done_q[entry] <= passed[entry] && (pending_q[entry] == '0);
        err_out_q[entry] <= (reached[entry] && err_valid_q[entry]) ? err_key_q[entry] : '1;
      end
    end
  end

  assign walker_done_o = done_q;
  assign walker_err_key_o = err_out_q;

  // stalls
  assign walker_tag_stall_o = visit_valid_q && entry_live && !visit_q.fill
                              && !(tag_available && ar_push_ready);
  assign walker_slot_stall_o = fetch_opbuf_alloc_valid_o && !opbuf_fetch_alloc_ready_i;

endmodule
