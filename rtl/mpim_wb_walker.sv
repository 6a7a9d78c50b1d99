module mpim_wb_walker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned Port = 0,
  localparam int unsigned QueueIdxW = $clog2(QueueDepth),
  localparam int unsigned QueuePtrW = QueueIdxW + 1,
  localparam int unsigned WriteErrKeyW = SectorIdxW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // command table and release frontier
  input cmd_info_t [QueueDepth-1:0]                seq_cmd_table_i,
  input logic      [ QueuePtrW-1:0]                seq_head_ptr_i,
  input logic      [ QueuePtrW-1:0]                seq_tail_ptr_i,
  input logic      [ QueuePtrW-1:0]                seq_release_ptr_i,
  input logic      [QueueDepth-1:0][QueueIdxW-1:0] wb_entry_age_i,

  // per-entry progress of this port
  output logic [QueueDepth-1:0]                   walker_done_o,
  output logic [QueueDepth-1:0][WriteErrKeyW-1:0] walker_err_key_o,
  output logic [ QueuePtrW-1:0]                   walker_aw_ptr_o,

  // operand buffer
  output logic             wb_opbuf_lookup_valid_o,
  output slot_lookup_t     wb_opbuf_lookup_o,
  input  logic             opbuf_wb_lookup_ready_i,
  input  logic             opbuf_wb_lookup_rsp_valid_i,
  input  slot_lookup_rsp_t opbuf_wb_lookup_rsp_i,
  output logic             wb_opbuf_rd_valid_o,
  output buf_rreq_t        wb_opbuf_rd_o,
  input  logic             opbuf_wb_rd_ready_i,
  input  logic             opbuf_wb_rd_valid_i,
  input  beat_data_t       opbuf_wb_rd_data_i,

  // sector writes
  output logic         wb_vp_aw_valid_o,
  output sector_addr_t wb_vp_aw_o,
  input  logic         vp_wb_aw_ready_i,
  output logic         wb_vp_w_valid_o,
  output vault_w_t     wb_vp_w_o,
  input  logic         vp_wb_w_ready_i,
  input  logic         vp_wb_b_valid_i,
  input  logic         vp_wb_b_err_i,

  output logic walker_stall_o
);

  localparam int unsigned PortSelW = $clog2(NumPorts);
  localparam int unsigned RoundBits = SectorIdxW - PortSelW;
  localparam int unsigned Rounds = MaxSectors / NumPorts;
  localparam int unsigned CountW = $clog2(Rounds + 1);
  localparam int unsigned BufferBeats = 2 * BeatsPerSector;
  localparam int unsigned CreditW = $clog2(BufferBeats + 1);
  localparam int unsigned SectorQueue = 4;
  localparam int unsigned WriteTrack = 16;
  localparam int unsigned FullBeatsW = BeatIdxW + 1;
  localparam logic [FullBeatsW-1:0] SectorBeats = FullBeatsW'(BeatsPerSector);

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [PortSelW-1:0] port_sel_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [WriteErrKeyW-1:0] err_key_t;

  typedef enum logic [1:0] {
    WalkSeek,
    WalkPrep,
    WalkVisit
  } walk_state_e;

  typedef enum logic [1:0] {
    LookupIdle,
    LookupWait,
    LookupHit
  } lookup_state_e;

  typedef struct packed {
    logic run;
    logic fill;
    logic [SectorCntW-1:0] num_sectors;
    logic [SectorOffW:0] last_bytes;
    port_sel_t src_a_port;
    sector_addr_t dst;
  } walk_cmd_t;

  typedef struct packed {
    entry_t entry;
    sector_idx_t sector;
    port_idx_t bank;
    operand_e operand;
    sector_addr_t addr;
    logic [FullBeatsW-1:0] full_beats;
    beat_strb_t partial_strb;
  } visit_t;

  typedef struct packed {
    sector_addr_t addr;
    ptr_t ptr;
    sector_idx_t sector;
  } aw_info_t;

  typedef struct packed {
    logic [FullBeatsW-1:0] full_beats;
    beat_strb_t partial_strb;
  } w_info_t;

  typedef struct packed {
    entry_t entry;
    sector_idx_t sector;
  } write_track_t;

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
  logic released_q;
  port_sel_t dst_offset_q;

  assign walk_entry = walk_ptr_q[QueueIdxW-1:0];
  assign walk_has_work = (walk_ptr_q != seq_tail_ptr_i);
  assign walk_age = walk_ptr_q - seq_head_ptr_i;
  assign queue_fill = seq_tail_ptr_i - seq_head_ptr_i;

  // an entry that did not run can be freed before every walker has skipped
  // it, so a walker behind the head skips ahead without reading the table
  assign walk_behind = (walk_age > queue_fill);
  assign entry_live = run_live_q && !walk_behind;

  // visit sequence
  logic [RoundBits:0] round_q;
  logic [SectorCntW-1:0] current_index;
  logic current_in_range;
  logic current_last;
  logic visit_valid_q;
  visit_t visit_q;
  logic visit_done;
  logic visit_free;
  logic walk_start;
  logic walk_advance;
  lookup_state_e lookup_state_q;
  logic lookup_idle;

  assign current_index = {round_q, dst_offset_q};
  assign current_in_range = (current_index < cmd_q.num_sectors);
  assign current_last = (current_index == (cmd_q.num_sectors - 1'b1));
  assign visit_free = !visit_valid_q || visit_done;
  assign walk_start = (state_q == WalkSeek) && walk_has_work && !walk_behind;
  assign lookup_idle = (lookup_state_q != LookupWait);

  always_comb begin
    walk_advance = 1'b0;
    if (state_q == WalkSeek) begin
      walk_advance = walk_behind;
    end else if (state_q == WalkPrep) begin
      walk_advance = walk_behind || !cmd_q.run || (cmd_q.num_sectors == '0);
    end else if (state_q == WalkVisit) begin
      walk_advance = (!entry_live && lookup_idle) || (visit_free && !current_in_range);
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

  // run falls only for a faulting or cancelled command, which is never released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_live_q <= 1'b0;
      released_q <= 1'b0;
    end else begin
      run_live_q <= seq_cmd_table_i[walk_entry].run;
      released_q <= ((walk_ptr_q - seq_head_ptr_i) < (seq_release_ptr_i - seq_head_ptr_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_start) begin
      cmd_q <= '{
          run: seq_cmd_table_i[walk_entry].run,
          fill: (seq_cmd_table_i[walk_entry].opcode == OpFill),
          num_sectors: seq_cmd_table_i[walk_entry].num_sectors,
          last_bytes: seq_cmd_table_i[walk_entry].last_bytes,
          src_a_port: seq_cmd_table_i[walk_entry].src_a[PortSelW-1:0],
          dst: seq_cmd_table_i[walk_entry].dst
      };
      dst_offset_q <= port_sel_t'(Port) - seq_cmd_table_i[walk_entry].dst[PortSelW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
    end else if (state_q == WalkPrep) begin
      round_q <= '0;
    end else if ((state_q == WalkVisit) && entry_live && visit_free && current_in_range) begin
      round_q <= round_q + 1'b1;
    end
  end

  // d sector i takes its data from the slot of a sector i, or from this bank for a fill
  port_sel_t current_a_port;
  visit_t current_visit;

  assign current_a_port = cmd_q.src_a_port + port_sel_t'(current_index);
  assign current_visit = '{
          entry: walk_entry,
          sector: sector_idx_t'(current_index),
          bank: cmd_q.fill ? port_idx_t'(Port) : port_idx_t'(current_a_port),
          operand: cmd_q.fill ? OperandD : OperandA,
          addr: cmd_q.dst + sector_addr_t'(current_index),
          full_beats: current_last ? cmd_q.last_bytes[SectorOffW:5] : SectorBeats,
          partial_strb: ~({VaultStrbW{1'b1}} << cmd_q.last_bytes[4:0])
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_valid_q <= 1'b0;
    end else if ((state_q == WalkVisit) && !entry_live) begin
      if (lookup_idle) begin
        visit_valid_q <= 1'b0;
      end
    end else if (visit_free) begin
      visit_valid_q <= (state_q == WalkVisit) && current_in_range;
    end
  end

  always_ff @(posedge clk_i) begin
    if (visit_free && (state_q == WalkVisit) && current_in_range) begin
      visit_q <= current_visit;
    end
  end

  // slot lookup, repeated until the result is ready
  slot_idx_t hit_slot_q;
  logic lookup_fire;
  logic lookup_ready;
  logic read_start;
  logic read_active_q;
  logic sector_room;

  assign wb_opbuf_lookup_valid_o = visit_valid_q && entry_live && (lookup_state_q == LookupIdle);
  assign wb_opbuf_lookup_o = '{
          bank: visit_q.bank,
          cmd: cmd_idx_t'(visit_q.entry),
          operand: visit_q.operand,
          round: round_t'(visit_q.sector[SectorIdxW-1:PortSelW])
      };
  assign lookup_fire = wb_opbuf_lookup_valid_o && opbuf_wb_lookup_ready_i;
  assign lookup_ready = opbuf_wb_lookup_rsp_valid_i && opbuf_wb_lookup_rsp_i.hit
                        && (opbuf_wb_lookup_rsp_i.state == SlotResultReady);
  assign read_start = (lookup_state_q == LookupHit) && released_q && entry_live
                      && !read_active_q && sector_room;
  assign visit_done = read_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_state_q <= LookupIdle;
    end else begin
      unique case (lookup_state_q)
        LookupIdle: begin
          if (lookup_fire) begin
            lookup_state_q <= LookupWait;
          end
        end
        LookupWait: begin
          if (opbuf_wb_lookup_rsp_valid_i) begin
            lookup_state_q <= lookup_ready ? LookupHit : LookupIdle;
          end
        end
        LookupHit: begin
          if (read_start || !entry_live) begin
            lookup_state_q <= LookupIdle;
          end
        end
        default: begin
          lookup_state_q <= LookupIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((lookup_state_q == LookupWait) && lookup_ready) begin
      hit_slot_q <= opbuf_wb_lookup_rsp_i.slot;
    end
  end

  // buffer reads under credits for the w buffer
  port_idx_t read_bank_q;
  slot_idx_t read_slot_q;
  beat_idx_t read_beat_q;
  logic [CreditW-1:0] credit_q;
  logic read_fire;
  logic w_fire;

  assign wb_opbuf_rd_valid_o = read_active_q && (credit_q != '0);
  assign wb_opbuf_rd_o = '{
          bank: read_bank_q,
          slot: read_slot_q,
          beat: read_beat_q,
          release_use: (read_beat_q == beat_idx_t'(BeatsPerSector - 1))
      };
  assign read_fire = wb_opbuf_rd_valid_o && opbuf_wb_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_beat_q   <= '0;
    end else if (read_start) begin
      read_active_q <= 1'b1;
      read_beat_q   <= '0;
    end else if (read_fire) begin
      read_active_q <= (read_beat_q != beat_idx_t'(BeatsPerSector - 1));
      read_beat_q   <= read_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_start) begin
      read_bank_q <= visit_q.bank;
      read_slot_q <= hit_slot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(BufferBeats);
    end else if (read_fire != w_fire) begin
      credit_q <= read_fire ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  // sector queues toward the vault
  logic aw_info_ready;
  logic w_info_ready;
  logic aw_info_valid;
  logic w_info_valid;
  aw_info_t aw_info;
  w_info_t w_info;
  logic aw_fire;
  logic w_last_fire;

  assign sector_room = aw_info_ready && w_info_ready;

  mpim_fifo #(
    .data_t(aw_info_t),
    .Depth (SectorQueue)
  ) u_aw_info (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(read_start),
    .push_data_i ('{addr: visit_q.addr, ptr: walk_ptr_q, sector: visit_q.sector}),
    .push_ready_o(aw_info_ready),
    .pop_valid_o (aw_info_valid),
    .pop_data_o  (aw_info),
    .pop_ready_i (aw_fire),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  mpim_fifo #(
    .data_t(w_info_t),
    .Depth (SectorQueue)
  ) u_w_info (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(read_start),
    .push_data_i ('{full_beats: visit_q.full_beats, partial_strb: visit_q.partial_strb}),
    .push_ready_o(w_info_ready),
    .pop_valid_o (w_info_valid),
    .pop_data_o  (w_info),
    .pop_ready_i (w_last_fire),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // w buffer
  /* verilator lint_off UNUSEDSIGNAL */  // always high, the read credits hold the space
  logic beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_valid;
  beat_data_t beat_data;
  beat_idx_t arrive_beat_q;
  logic sector_arrived;

  assign sector_arrived = opbuf_wb_rd_valid_i && (arrive_beat_q == beat_idx_t'(BeatsPerSector - 1));

  mpim_fifo #(
    .data_t(beat_data_t),
    .Depth (BufferBeats)
  ) u_w_buffer (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(opbuf_wb_rd_valid_i),
    .push_data_i (opbuf_wb_rd_data_i),
    .push_ready_o(beat_push_ready),
    .pop_valid_o (beat_valid),
    .pop_data_o  (beat_data),
    .pop_ready_i (w_fire),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_beat_q <= '0;
    end else if (opbuf_wb_rd_valid_i) begin
      arrive_beat_q <= arrive_beat_q + 1'b1;
    end
  end

  // aw once the whole sector is buffered, so the w burst has no gap
  logic [1:0] sectors_ready_q;
  logic [1:0] sectors_awaiting_w_q;
  beat_idx_t w_beat_q;
  logic b_fire;
  write_track_t track_head;
  logic track_valid;
  logic track_ready;

  assign wb_vp_aw_valid_o = aw_info_valid && (sectors_ready_q != '0) && track_ready;
  assign wb_vp_aw_o = aw_info.addr;
  assign aw_fire = wb_vp_aw_valid_o && vp_wb_aw_ready_i;
  assign walker_aw_ptr_o = aw_info.ptr;

  assign wb_vp_w_valid_o = (sectors_awaiting_w_q != '0) && beat_valid && w_info_valid;
  beat_strb_t w_strb;

  always_comb begin
    if ({1'b0, w_beat_q} < w_info.full_beats) begin
      w_strb = '1;
    end else if ({1'b0, w_beat_q} == w_info.full_beats) begin
      w_strb = w_info.partial_strb;
    end else begin
      w_strb = '0;
    end
  end

  assign wb_vp_w_o = '{
          data: beat_data,
          strb: w_strb,
          last: (w_beat_q == beat_idx_t'(BeatsPerSector - 1))
      };
  assign w_fire = wb_vp_w_valid_o && vp_wb_w_ready_i;
  assign w_last_fire = w_fire && wb_vp_w_o.last;
  assign b_fire = vp_wb_b_valid_i && track_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sectors_ready_q <= '0;
      sectors_awaiting_w_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (sector_arrived != aw_fire) begin
        sectors_ready_q <= sector_arrived ? sectors_ready_q + 1'b1 : sectors_ready_q - 1'b1;
      end
      if (aw_fire != w_last_fire) begin
        sectors_awaiting_w_q <= aw_fire ? sectors_awaiting_w_q + 1'b1 : sectors_awaiting_w_q - 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  // responses in write order

  mpim_fifo #(
    .data_t(write_track_t),
    .Depth (WriteTrack)
  ) u_track (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(aw_fire),
    .push_data_i ('{entry: aw_info.ptr[QueueIdxW-1:0], sector: aw_info.sector}),
    .push_ready_o(track_ready),
    .pop_valid_o (track_valid),
    .pop_data_o  (track_head),
    .pop_ready_i (b_fire),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // per-entry open writes and first write error
  count_t [QueueDepth-1:0] pending_q;
  logic [QueueDepth-1:0] err_valid_q;
  err_key_t [QueueDepth-1:0] err_key_q;
  err_key_t b_err_key;

  assign b_err_key = {1'b0, track_head.sector};

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic clear;
    logic inc;
    logic dec;
    logic err;

    assign clear = walk_start && (walk_entry == entry_t'(entry));
    assign inc   = read_start && (visit_q.entry == entry_t'(entry));
    assign dec   = b_fire && (track_head.entry == entry_t'(entry));
    assign err   = dec && vp_wb_b_err_i && (!err_valid_q[entry] || (b_err_key < err_key_q[entry]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[entry]   <= '0;
        err_valid_q[entry] <= 1'b0;
        err_key_q[entry]   <= '1;
      end else if (clear) begin
        pending_q[entry]   <= '0;
        err_valid_q[entry] <= 1'b0;
        err_key_q[entry]   <= '1;
      end else begin
        if (inc != dec) begin
          pending_q[entry] <= inc ? pending_q[entry] + 1'b1 : pending_q[entry] - 1'b1;
        end
        if (err) begin
          err_valid_q[entry] <= 1'b1;
          err_key_q[entry]   <= b_err_key;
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
    assign passed[entry] = ({1'b0, wb_entry_age_i[entry]} < walk_progress);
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

  // data ready but held by the release frontier or the vault
  logic stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= ((lookup_state_q == LookupHit) && !released_q)
                 || (wb_vp_aw_valid_o && !vp_wb_aw_ready_i)
                 || (wb_vp_w_valid_o && !vp_wb_w_ready_i);
    end
  end

  assign walker_stall_o = stall_q;

endmodule
