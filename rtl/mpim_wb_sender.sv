module mpim_wb_sender
  import mpim_pkg::*;
#(
  parameter int unsigned QueueDepth = DefQueueDepth,
  localparam int unsigned QueueIdxW = $clog2(QueueDepth)
) (
  input logic clk_i,
  input logic rst_ni,

  // d sectors in command order
  input  logic                 item_valid_i,
  output logic                 item_ready_o,
  input  logic [QueueIdxW-1:0] item_entry_i,
  input  round_t               item_round_i,
  input  sector_idx_t          item_sector_i,
  input  port_idx_t            item_bank_i,
  input  operand_e             item_operand_i,
  input  sector_addr_t         item_addr_i,
  input  logic                 item_last_i,
  input  logic [ SectorOffW:0] item_last_bytes_i,

  input logic [QueueDepth-1:0] entry_released_i,
  input logic [QueueDepth-1:0] entry_run_i,

  output logic                 drop_valid_o,
  output logic [QueueIdxW-1:0] drop_entry_o,
  output logic                 release_valid_o,
  output logic [QueueIdxW-1:0] release_entry_o,

  // buffer reads of commands that may still stop, for the slot flush
  output logic                 engine_busy_o,
  output logic [QueueIdxW-1:0] engine_entry_o,
  output logic                 request_busy_o,
  output logic [QueueIdxW-1:0] request_entry_o,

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

  // write responses in write order
  output logic                 b_valid_o,
  output logic [QueueIdxW-1:0] b_entry_o,
  output sector_idx_t          b_sector_o,
  output logic                 b_err_o,

  output logic [QueueIdxW-1:0] aw_entry_o,
  output logic                 w_open_o,
  output logic                 stall_o
);

  localparam int unsigned SectorQueue = 4;
  localparam int unsigned SectorPosW = $clog2(SectorQueue);
  localparam int unsigned WriteTrack = 32;
  localparam int unsigned LastBeat = BeatsPerSector - 1;

  // AW waits until all eight buffer reads of its sector are granted, so W
  // never waits for a beat. A read latency past eight cycles delays AW, and
  // grows the buffer, by the excess.
  localparam int unsigned GrantDelay = (BufReadLatency > BeatsPerSector)
                                       ? BufReadLatency - BeatsPerSector : 0;

  // The w buffer holds two sectors. One is read while the other is sent, and
  // two sectors read ahead can wait there for their release.
  localparam int unsigned BufferBeats = 2 * BeatsPerSector + GrantDelay;
  localparam int unsigned CreditW = $clog2(BufferBeats + 1);
  localparam int unsigned FullBeatsW = BeatIdxW + 1;

  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [SectorPosW-1:0] sector_pos_t;
  typedef logic [SectorPosW:0] sector_ptr_t;
  typedef logic [FullBeatsW-1:0] beat_count_t;

  typedef struct packed {
    sector_addr_t addr;
    entry_t entry;
    sector_idx_t sector;
    port_idx_t bank;
    slot_idx_t slot;
    logic last;
    logic [SectorOffW:0] last_bytes;
  } sector_t;

  typedef struct packed {
    entry_t entry;
    sector_idx_t sector;
  } write_track_t;

  // look-ahead window with slot lookups
  logic head_valid;
  entry_t head_entry;
  sector_idx_t head_sector;
  port_idx_t head_bank;
  sector_addr_t head_addr;
  logic head_last;
  logic [SectorOffW:0] head_last_bytes;
  logic head_ready;
  slot_idx_t head_slot;
  logic head_busy;
  logic head_pop;

  mpim_wb_window #(
    .QueueDepth(QueueDepth)
  ) u_window (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .item_valid_i               (item_valid_i),
    .item_ready_o               (item_ready_o),
    .item_entry_i               (item_entry_i),
    .item_round_i               (item_round_i),
    .item_sector_i              (item_sector_i),
    .item_bank_i                (item_bank_i),
    .item_operand_i             (item_operand_i),
    .item_addr_i                (item_addr_i),
    .item_last_i                (item_last_i),
    .item_last_bytes_i          (item_last_bytes_i),
    .wb_opbuf_lookup_valid_o    (wb_opbuf_lookup_valid_o),
    .wb_opbuf_lookup_o          (wb_opbuf_lookup_o),
    .opbuf_wb_lookup_ready_i    (opbuf_wb_lookup_ready_i),
    .opbuf_wb_lookup_rsp_valid_i(opbuf_wb_lookup_rsp_valid_i),
    .opbuf_wb_lookup_rsp_i      (opbuf_wb_lookup_rsp_i),
    .head_valid_o               (head_valid),
    .head_entry_o               (head_entry),
    .head_sector_o              (head_sector),
    .head_bank_o                (head_bank),
    .head_addr_o                (head_addr),
    .head_last_o                (head_last),
    .head_last_bytes_o          (head_last_bytes),
    .head_ready_o               (head_ready),
    .head_slot_o                (head_slot),
    .head_busy_o                (head_busy),
    .head_pop_i                 (head_pop)
  );

  // oldest item, read once its slot is result-ready, or dropped once its command stopped
  logic head_run;
  logic head_drop;
  logic sector_room;
  logic engine_free;
  logic read_start;
  logic skip_drop;

  assign head_run = entry_run_i[head_entry];
  assign head_drop = head_valid && !head_run && !head_busy && !skip_drop;
  assign read_start = head_valid && head_run && head_ready && engine_free && sector_room;
  assign head_pop = read_start || head_drop;

  // sectors from their first buffer read to their last w beat and their slot release
  sector_t sector_q[SectorQueue];
  logic [SectorQueue-1:0] stopped_q;
  logic [SectorQueue-1:0] owes_release_q;
  logic [SectorQueue-1:0] skip_q;
  beat_count_t [SectorQueue-1:0] beats_q;
  sector_ptr_t start_ptr_q;
  sector_ptr_t done_ptr_q;
  sector_ptr_t granted_ptr_q;
  sector_ptr_t aw_ptr_q;
  sector_ptr_t release_ptr_q;
  sector_ptr_t w_ptr_q;
  sector_pos_t done_pos;
  sector_pos_t aw_pos;
  sector_pos_t release_pos;
  sector_pos_t w_pos;

  assign done_pos = done_ptr_q[SectorPosW-1:0];
  assign aw_pos = aw_ptr_q[SectorPosW-1:0];
  assign release_pos = release_ptr_q[SectorPosW-1:0];
  assign w_pos = w_ptr_q[SectorPosW-1:0];
  assign sector_room = (sector_ptr_t'(start_ptr_q - w_ptr_q) != sector_ptr_t'(SectorQueue))
                       && (sector_ptr_t'(start_ptr_q - release_ptr_q) != sector_ptr_t'(SectorQueue));

  // Buffer reads run ahead of the release frontier. A read of the last beat
  // carries the slot release only if the command is already released,
  // because a command that stops before its release has its slots freed by
  // the flush. Otherwise a second read of the last beat, whose data is
  // dropped, gives the release back once the command is released.
  logic request_valid_q;
  buf_rreq_t request_q;
  entry_t request_entry_q;
  logic request_keep_q;
  logic request_last_q;
  logic request_fire;
  logic request_free;

  assign wb_opbuf_rd_valid_o = request_valid_q;
  assign wb_opbuf_rd_o = request_q;
  assign request_fire = request_valid_q && opbuf_wb_rd_ready_i;
  assign request_free = !request_valid_q || request_fire;

  // Release reads, in sector order once the reads of a sector are done. A
  // stopped command's sectors owe nothing, because the flush frees its slots.
  logic release_pending;
  entry_t release_entry;
  logic release_stopped;
  logic release_owed;
  logic release_load;
  logic release_pass;

  assign release_pending = (release_ptr_q != done_ptr_q);
  assign release_entry = sector_q[release_pos].entry;
  assign release_stopped = stopped_q[release_pos] || !entry_run_i[release_entry];
  assign release_owed = owes_release_q[release_pos] && !release_stopped;
  assign release_load = release_pending && release_owed && entry_released_i[release_entry]
                        && request_free;
  assign release_pass = release_pending && !release_owed;

  // reads of the sector being read, under the credits of the w buffer
  logic engine_active_q;
  beat_idx_t engine_beat_q;
  entry_t engine_entry_q;
  port_idx_t engine_bank_q;
  slot_idx_t engine_slot_q;
  logic [CreditW-1:0] credit_q;
  logic engine_run;
  logic engine_last;
  logic engine_load;
  logic engine_stop;
  logic engine_release;
  logic beat_pop;

  assign engine_run = entry_run_i[engine_entry_q];
  assign engine_last = (engine_beat_q == beat_idx_t'(LastBeat));
  assign engine_release = engine_last && entry_released_i[engine_entry_q];
  assign engine_load = engine_active_q && engine_run && request_free && !release_load
                       && (credit_q != '0);

  // a stopped command's sector ends once none of its reads waits for a grant
  assign engine_stop = engine_active_q && !engine_run && !request_valid_q;
  assign engine_free = !engine_active_q || (engine_load && engine_last) || engine_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_active_q <= 1'b0;
      engine_beat_q   <= '0;
    end else begin
      if (read_start) begin
        engine_active_q <= 1'b1;
      end else if (engine_free) begin
        engine_active_q <= 1'b0;
      end

      if (read_start) begin
        engine_beat_q <= '0;
      end else if (engine_load) begin
        engine_beat_q <= engine_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_start) begin
      engine_entry_q <= head_entry;
      engine_bank_q  <= head_bank;
      engine_slot_q  <= head_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(BufferBeats);
    end else if (engine_load != beat_pop) begin
      credit_q <= engine_load ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  // one registered request, held until granted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (request_free) begin
      request_valid_q <= release_load || engine_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_load) begin
      request_q <= '{
          bank: sector_q[release_pos].bank,
          slot: sector_q[release_pos].slot,
          beat: beat_idx_t'(LastBeat),
          release_use: 1'b1
      };
      request_entry_q <= release_entry;
      request_keep_q  <= 1'b0;
      request_last_q  <= 1'b0;
    end else if (engine_load) begin
      request_q <= '{
          bank: engine_bank_q,
          slot: engine_slot_q,
          beat: engine_beat_q,
          release_use: engine_release
      };
      request_entry_q <= engine_entry_q;
      request_keep_q  <= 1'b1;
      request_last_q  <= engine_last;
    end
  end

  assign release_valid_o = request_fire && request_q.release_use;
  assign release_entry_o = request_entry_q;

  assign engine_busy_o = engine_active_q;
  assign engine_entry_o = engine_entry_q;
  assign request_busy_o = request_valid_q && !request_q.release_use;
  assign request_entry_o = request_entry_q;

  // A sector is done when its last read is granted, or when it stops. Reads
  // end in sector order, one sector at a time.
  logic done_event;
  logic granted_event;

  assign done_event = (request_fire && request_last_q) || engine_stop;

  if (GrantDelay == 0) begin : g_no_delay
    assign granted_event = done_event;
  end else begin : g_delay
    logic [GrantDelay-1:0] granted_delay_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_delay_q <= '0;
      end else begin
        granted_delay_q <= {granted_delay_q[GrantDelay-2:0], done_event};
      end
    end

    assign granted_event = granted_delay_q[GrantDelay-1];
  end

  // aw once released, or the sector skipped once its command stopped
  logic aw_pending;
  entry_t aw_entry;
  logic aw_stopped;
  logic aw_released;
  logic aw_skip;
  logic aw_fire;
  logic track_ready;
  logic [SectorPosW:0] skips_open_q;

  assign aw_pending = (aw_ptr_q != granted_ptr_q);
  assign aw_entry = sector_q[aw_pos].entry;
  assign aw_stopped = stopped_q[aw_pos] || !entry_run_i[aw_entry];
  assign aw_released = entry_released_i[aw_entry];
  assign aw_skip = aw_pending && aw_stopped;

  // an AW behind a skipped sector waits until that sector has left the buffer,
  // so that its burst is sent without a gap
  assign wb_vp_aw_valid_o = aw_pending && !aw_stopped && aw_released && track_ready
                            && (skips_open_q == '0);
  assign wb_vp_aw_o = sector_q[aw_pos].addr;
  assign aw_fire = wb_vp_aw_valid_o && vp_wb_aw_ready_i;

  assign skip_drop = aw_skip;
  assign drop_valid_o = aw_skip || head_drop;
  assign drop_entry_o = aw_skip ? aw_entry : head_entry;

  // w, or the beats of a skipped sector dropped
  logic w_pending;
  logic w_skip;
  beat_count_t w_beat_q;
  logic w_last;
  logic w_fire;
  logic w_done;
  logic discard_done;
  logic discard_pop;
  logic beat_valid;
  beat_data_t beat_data;
  beat_count_t full_beats;
  beat_strb_t w_strb;

  assign w_pending = (w_ptr_q != aw_ptr_q);
  assign w_skip = skip_q[w_pos];
  assign w_last = (w_beat_q == beat_count_t'(LastBeat));

  assign wb_vp_w_valid_o = w_pending && !w_skip && beat_valid;
  assign full_beats = sector_q[w_pos].last ? sector_q[w_pos].last_bytes[SectorOffW:5]
                                           : beat_count_t'(BeatsPerSector);

  always_comb begin
    if (w_beat_q < full_beats) begin
      w_strb = '1;
    end else if (w_beat_q == full_beats) begin
      w_strb = ~({VaultStrbW{1'b1}} << sector_q[w_pos].last_bytes[4:0]);
    end else begin
      w_strb = '0;
    end
  end

  assign wb_vp_w_o = '{data: beat_data, strb: w_strb, last: w_last};
  assign w_fire = wb_vp_w_valid_o && vp_wb_w_ready_i;

  assign discard_done = w_pending && w_skip && (w_beat_q == beats_q[w_pos]);
  assign discard_pop = w_pending && w_skip && !discard_done && beat_valid;
  assign w_done = (w_fire && w_last) || discard_done;
  assign beat_pop = w_fire || discard_pop;

  // sector pointers and state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ptr_q <= '0;
      done_ptr_q <= '0;
      granted_ptr_q <= '0;
      aw_ptr_q <= '0;
      release_ptr_q <= '0;
      w_ptr_q <= '0;
      w_beat_q <= '0;
      skips_open_q <= '0;
    end else begin
      if (read_start) begin
        start_ptr_q <= start_ptr_q + 1'b1;
      end
      if (done_event) begin
        done_ptr_q <= done_ptr_q + 1'b1;
      end
      if (granted_event) begin
        granted_ptr_q <= granted_ptr_q + 1'b1;
      end
      if (aw_fire || aw_skip) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (release_load || release_pass) begin
        release_ptr_q <= release_ptr_q + 1'b1;
      end
      if (w_done) begin
        w_ptr_q <= w_ptr_q + 1'b1;
      end

      if (w_done) begin
        w_beat_q <= '0;
      end else if (beat_pop) begin
        w_beat_q <= w_beat_q + 1'b1;
      end

      if (aw_skip != discard_done) begin
        skips_open_q <= aw_skip ? skips_open_q + 1'b1 : skips_open_q - 1'b1;
      end
    end
  end

  // A stopped mark holds, so that a queue entry taken by a later command
  // cannot revive the sector.
  for (genvar sector = 0; sector < SectorQueue; sector++) begin : g_sector
    logic push_here;
    logic done_here;
    logic aw_here;

    assign push_here = read_start && (start_ptr_q[SectorPosW-1:0] == sector_pos_t'(sector));
    assign done_here = done_event && (done_pos == sector_pos_t'(sector));
    assign aw_here = (aw_fire || aw_skip) && (aw_pos == sector_pos_t'(sector));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stopped_q[sector] <= 1'b0;
        owes_release_q[sector] <= 1'b0;
        skip_q[sector] <= 1'b0;
        beats_q[sector] <= '0;
      end else begin
        if (push_here) begin
          stopped_q[sector] <= 1'b0;
        end else if (!entry_run_i[sector_q[sector].entry]) begin
          stopped_q[sector] <= 1'b1;
        end

        if (done_here) begin
          owes_release_q[sector] <= request_fire && request_last_q && !request_q.release_use;
          beats_q[sector] <= engine_stop ? beat_count_t'(engine_beat_q)
                                         : beat_count_t'(BeatsPerSector);
        end

        if (aw_here) begin
          skip_q[sector] <= aw_skip;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_here) begin
        sector_q[sector] <= '{
            addr: head_addr,
            entry: head_entry,
            sector: head_sector,
            bank: head_bank,
            slot: head_slot,
            last: head_last,
            last_bytes: head_last_bytes
        };
      end
    end
  end

  // read data of the engine enters the w buffer, release reads return nothing of use
  logic [BufReadLatency-1:0] keep_q;
  /* verilator lint_off UNUSEDSIGNAL */  // always high, the read credits hold the space
  logic beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_q <= '0;
    end else begin
      keep_q <= {keep_q[BufReadLatency-2:0], request_fire && request_keep_q};
    end
  end

  mpim_fifo #(
    .data_t(beat_data_t),
    .Depth (BufferBeats)
  ) u_w_buffer (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(opbuf_wb_rd_valid_i && keep_q[BufReadLatency-1]),
    .push_data_i (opbuf_wb_rd_data_i),
    .push_ready_o(beat_push_ready),
    .pop_valid_o (beat_valid),
    .pop_data_o  (beat_data),
    .pop_ready_i (beat_pop),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // responses come back in write order
  logic track_valid;
  write_track_t track_head;

  mpim_fifo #(
    .data_t(write_track_t),
    .Depth (WriteTrack)
  ) u_track (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(aw_fire),
    .push_data_i ('{entry: aw_entry, sector: sector_q[aw_pos].sector}),
    .push_ready_o(track_ready),
    .pop_valid_o (track_valid),
    .pop_data_o  (track_head),
    .pop_ready_i (vp_wb_b_valid_i),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign b_valid_o = vp_wb_b_valid_i && track_valid;
  assign b_entry_o = track_head.entry;
  assign b_sector_o = track_head.sector;
  assign b_err_o = vp_wb_b_err_i;

  assign aw_entry_o = aw_entry;
  assign w_open_o = w_pending && !w_skip;

  // data read but held by the release frontier or the vault
  logic stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= (aw_pending && !aw_stopped && !aw_released)
                 || (wb_vp_aw_valid_o && !vp_wb_aw_ready_i)
                 || (wb_vp_w_valid_o && !vp_wb_w_ready_i);
    end
  end

  assign stall_o = stall_q;

endmodule
