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

  // operand buffer
  output logic             wb_opbuf_lookup_valid_o,
  output slot_lookup_t     wb_opbuf_lookup_o,
  input  logic             opbuf_wb_lookup_ready_i,
  input  logic             opbuf_wb_lookup_rsp_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the read slot and its readiness serve the lanes
  input  slot_lookup_rsp_t opbuf_wb_lookup_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned WindowDepth = 4;
  localparam int unsigned WindowIdxW = $clog2(WindowDepth);
  localparam int unsigned SectorQueue = 4;
  localparam int unsigned WriteTrack = 32;
  localparam int unsigned LastBeat = BeatsPerSector - 1;

  // AW waits until all eight buffer reads of its sector are granted, so W
  // never waits for a beat. The buffer holds two sectors, so the next
  // sector's reads can all be granted while the current burst still holds
  // every beat, even when reads lose their sub-bank to fills and lane
  // accesses. A read latency past eight cycles delays AW, and grows the
  // buffer, by the excess.
  localparam int unsigned GrantDelay = (BufReadLatency > BeatsPerSector)
                                       ? BufReadLatency - BeatsPerSector : 0;
  localparam int unsigned BufferBeats = 2 * BeatsPerSector + GrantDelay;
  localparam int unsigned CreditW = $clog2(BufferBeats + 1);
  localparam int unsigned SectorCountW = $clog2(SectorQueue + 1);
  localparam int unsigned FullBeatsW = BeatIdxW + 1;

  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [WindowIdxW-1:0] window_idx_t;
  typedef logic [WindowIdxW:0] window_ptr_t;
  typedef logic [SectorCountW-1:0] sector_count_t;

  typedef struct packed {
    entry_t entry;
    round_t round;
    sector_idx_t sector;
    port_idx_t bank;
    operand_e operand;
    sector_addr_t addr;
    logic last;
    logic [SectorOffW:0] last_bytes;
  } item_t;

  typedef struct packed {
    sector_addr_t addr;
    entry_t entry;
    sector_idx_t sector;
  } aw_info_t;

  typedef struct packed {
    logic last;
    logic [SectorOffW:0] last_bytes;
  } w_info_t;

  typedef struct packed {
    entry_t entry;
    sector_idx_t sector;
  } write_track_t;

  // look-ahead window
  item_t window_q[WindowDepth];
  logic [WindowDepth-1:0] ready_q;
  logic [WindowDepth-1:0] busy_q;
  slot_idx_t [WindowDepth-1:0] slot_q;
  window_ptr_t push_ptr_q;
  window_ptr_t pop_ptr_q;
  window_ptr_t window_count;
  window_idx_t push_idx;
  window_idx_t pop_idx;
  logic item_push;
  logic window_pop;

  assign window_count = push_ptr_q - pop_ptr_q;
  assign push_idx = push_ptr_q[WindowIdxW-1:0];
  assign pop_idx = pop_ptr_q[WindowIdxW-1:0];
  assign item_ready_o = (window_count != window_ptr_t'(WindowDepth));
  assign item_push = item_valid_i && item_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ptr_q <= '0;
      pop_ptr_q  <= '0;
    end else begin
      if (item_push) begin
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (window_pop) begin
        pop_ptr_q <= pop_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_push) begin
      window_q[push_idx] <= '{
          entry: item_entry_i,
          round: item_round_i,
          sector: item_sector_i,
          bank: item_bank_i,
          operand: item_operand_i,
          addr: item_addr_i,
          last: item_last_i,
          last_bytes: item_last_bytes_i
      };
    end
  end

  // lookups, oldest waiting item first, repeated until the result is ready
  logic [WindowDepth-1:0] occupied;
  logic [WindowDepth-1:0] lookup_wanted;
  logic lookup_any;
  window_idx_t lookup_idx;
  logic lookup_valid_q;
  slot_lookup_t lookup_q;
  window_idx_t lookup_item_q;
  logic lookup_load;
  logic lookup_fire;
  logic answer_valid;
  window_idx_t answer_idx;
  logic answer_ready;

  for (genvar item = 0; item < WindowDepth; item++) begin : g_occupied
    window_idx_t age;

    assign age = window_idx_t'(item) - pop_idx;
    assign occupied[item] = ({1'b0, age} < window_count);
    assign lookup_wanted[item] = occupied[item] && !ready_q[item] && !busy_q[item];
  end

  always_comb begin
    lookup_any = 1'b0;
    lookup_idx = pop_idx;
    for (int age = WindowDepth - 1; age >= 0; age--) begin
      if (lookup_wanted[pop_idx+window_idx_t'(age)]) begin
        lookup_any = 1'b1;
        lookup_idx = pop_idx + window_idx_t'(age);
      end
    end
  end

  assign lookup_fire = lookup_valid_q && opbuf_wb_lookup_ready_i;
  assign lookup_load = lookup_any && (!lookup_valid_q || lookup_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_load) begin
      lookup_valid_q <= 1'b1;
    end else if (lookup_fire) begin
      lookup_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_load) begin
      lookup_q <= '{
          bank: window_q[lookup_idx].bank,
          cmd: cmd_idx_t'(window_q[lookup_idx].entry),
          operand: window_q[lookup_idx].operand,
          round: window_q[lookup_idx].round
      };
      lookup_item_q <= lookup_idx;
    end
  end

  assign wb_opbuf_lookup_valid_o = lookup_valid_q;
  assign wb_opbuf_lookup_o = lookup_q;

  mpim_fifo #(
    .data_t(window_idx_t),
    .Depth (WindowDepth)
  ) u_answer_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(lookup_fire),
    .push_data_i (lookup_item_q),
    /* verilator lint_off PINCONNECTEMPTY */  // one lookup in flight per busy item at most
    .push_ready_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .pop_valid_o (answer_valid),
    .pop_data_o  (answer_idx),
    .pop_ready_i (opbuf_wb_lookup_rsp_valid_i),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign answer_ready = opbuf_wb_lookup_rsp_valid_i && answer_valid && opbuf_wb_lookup_rsp_i.hit
                        && (opbuf_wb_lookup_rsp_i.state == SlotResultReady);

  for (genvar item = 0; item < WindowDepth; item++) begin : g_item_state
    logic answered;

    assign answered = opbuf_wb_lookup_rsp_valid_i && answer_valid
                      && (answer_idx == window_idx_t'(item));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[item] <= 1'b0;
        busy_q[item]  <= 1'b0;
      end else begin
        if (item_push && (push_idx == window_idx_t'(item))) begin
          ready_q[item] <= 1'b0;
        end else if (answered && answer_ready) begin
          ready_q[item] <= 1'b1;
        end
        if (lookup_load && (lookup_idx == window_idx_t'(item))) begin
          busy_q[item] <= 1'b1;
        end else if (answered) begin
          busy_q[item] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (answered && answer_ready) begin
        slot_q[item] <= opbuf_wb_lookup_rsp_i.slot;
      end
    end
  end

  // oldest item, read once released or dropped once its command stopped
  /* verilator lint_off UNUSEDSIGNAL */  // round and operand only serve the lookup
  item_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_valid;
  logic head_released;
  logic head_run;
  logic read_free;
  logic read_start;
  logic head_drop;
  logic aw_info_ready;
  logic w_info_ready;

  assign head = window_q[pop_idx];
  assign head_valid = (window_count != '0);
  assign head_released = entry_released_i[head.entry];
  assign head_run = entry_run_i[head.entry];
  assign head_drop = head_valid && !head_run && !busy_q[pop_idx];
  assign read_start = head_valid && head_run && head_released && ready_q[pop_idx] && read_free
                      && aw_info_ready && w_info_ready;
  assign window_pop = read_start || head_drop;

  assign drop_valid_o = head_drop;
  assign drop_entry_o = head.entry;

  // buffer reads under credits for the w buffer
  logic read_active_q;
  port_idx_t read_bank_q;
  slot_idx_t read_slot_q;
  beat_idx_t read_beat_q;
  logic [CreditW-1:0] credit_q;
  logic read_fire;
  logic read_last_fire;
  logic w_fire;

  assign wb_opbuf_rd_valid_o = read_active_q && (credit_q != '0);
  assign wb_opbuf_rd_o = '{
          bank: read_bank_q,
          slot: read_slot_q,
          beat: read_beat_q,
          release_use: (read_beat_q == beat_idx_t'(LastBeat))
      };
  assign read_fire = wb_opbuf_rd_valid_o && opbuf_wb_rd_ready_i;
  assign read_last_fire = read_fire && (read_beat_q == beat_idx_t'(LastBeat));
  assign read_free = !read_active_q || read_last_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_beat_q   <= '0;
    end else begin
      if (read_start) begin
        read_active_q <= 1'b1;
      end else if (read_last_fire) begin
        read_active_q <= 1'b0;
      end
      if (read_fire) begin
        read_beat_q <= read_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_start) begin
      read_bank_q <= head.bank;
      read_slot_q <= slot_q[pop_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(BufferBeats);
    end else if (read_fire != w_fire) begin
      credit_q <= read_fire ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  // sectors between the first read and the last w beat
  logic aw_info_valid;
  logic w_info_valid;
  aw_info_t aw_info;
  w_info_t w_info;
  logic aw_fire;
  logic w_last_fire;

  mpim_fifo #(
    .data_t(aw_info_t),
    .Depth (SectorQueue)
  ) u_aw_info (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(read_start),
    .push_data_i ('{addr: head.addr, entry: head.entry, sector: head.sector}),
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
    .push_data_i ('{last: head.last, last_bytes: head.last_bytes}),
    .push_ready_o(w_info_ready),
    .pop_valid_o (w_info_valid),
    .pop_data_o  (w_info),
    .pop_ready_i (w_last_fire),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // sectors whose reads are all granted
  logic granted_event;
  sector_count_t granted_q;

  if (GrantDelay == 0) begin : g_no_delay
    assign granted_event = read_last_fire;
  end else begin : g_delay
    logic [GrantDelay-1:0] granted_delay_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_delay_q <= '0;
      end else begin
        granted_delay_q <= {granted_delay_q[GrantDelay-2:0], read_last_fire};
      end
    end

    assign granted_event = granted_delay_q[GrantDelay-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else if (granted_event != aw_fire) begin
      granted_q <= granted_event ? granted_q + 1'b1 : granted_q - 1'b1;
    end
  end

  // w buffer
  /* verilator lint_off UNUSEDSIGNAL */  // always high, the read credits hold the space
  logic beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_valid;
  beat_data_t beat_data;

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

  // aw and w
  logic track_ready;
  logic track_valid;
  write_track_t track_head;
  logic [1:0] w_open_q;
  beat_idx_t w_beat_q;
  logic [FullBeatsW-1:0] full_beats;
  beat_strb_t w_strb;

  assign wb_vp_aw_valid_o = aw_info_valid && (granted_q != '0) && track_ready;
  assign wb_vp_aw_o = aw_info.addr;
  assign aw_fire = wb_vp_aw_valid_o && vp_wb_aw_ready_i;

  assign wb_vp_w_valid_o = (w_open_q != '0) && beat_valid && w_info_valid;
  assign full_beats = w_info.last ? w_info.last_bytes[SectorOffW:5] : FullBeatsW'(BeatsPerSector);

  always_comb begin
    if ({1'b0, w_beat_q} < full_beats) begin
      w_strb = '1;
    end else if ({1'b0, w_beat_q} == full_beats) begin
      w_strb = ~({VaultStrbW{1'b1}} << w_info.last_bytes[4:0]);
    end else begin
      w_strb = '0;
    end
  end

  assign wb_vp_w_o = '{data: beat_data, strb: w_strb, last: (w_beat_q == beat_idx_t'(LastBeat))};
  assign w_fire = wb_vp_w_valid_o && vp_wb_w_ready_i;
  assign w_last_fire = w_fire && wb_vp_w_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_open_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (aw_fire != w_last_fire) begin
        w_open_q <= aw_fire ? w_open_q + 1'b1 : w_open_q - 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  // responses come back in write order
  mpim_fifo #(
    .data_t(write_track_t),
    .Depth (WriteTrack)
  ) u_track (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(aw_fire),
    .push_data_i ('{entry: aw_info.entry, sector: aw_info.sector}),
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

  assign aw_entry_o = aw_info.entry;
  assign w_open_o = (w_open_q != '0);

  // data ready but held by the release frontier or the vault
  logic stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= (head_valid && ready_q[pop_idx] && head_run && !head_released)
                 || (wb_vp_aw_valid_o && !vp_wb_aw_ready_i)
                 || (wb_vp_w_valid_o && !vp_wb_w_ready_i);
    end
  end

  assign stall_o = stall_q;

endmodule
