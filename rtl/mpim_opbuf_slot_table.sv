module mpim_opbuf_slot_table
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned SlotReserve = DefSlotReserve,
  parameter int unsigned NumLookups = 3,
  localparam int unsigned NumSubBanks = 4,
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank)
) (
  input logic clk_i,
  input logic rst_ni,

  // allocation, answered from registered state
  input  logic                        alloc_valid_i,
  input  slot_alloc_t                 alloc_i,
  output logic                        alloc_ready_o,
  output logic        [BankSlotW-1:0] alloc_slot_o,

  // fills and accesses, one cycle after their grant
  input logic                                  fill_valid_i,
  input logic [  BankSlotW-1:0]                fill_slot_i,
  input logic                                  fill_last_i,
  input logic [NumSubBanks-1:0]                access_valid_i,
  input logic [NumSubBanks-1:0]                access_write_i,
  input logic [NumSubBanks-1:0]                access_release_i,
  input logic [NumSubBanks-1:0][BankSlotW-1:0] access_slot_i,

  input logic                 result_ready_valid_i,
  input logic [BankSlotW-1:0] result_ready_slot_i,

  // flush of one command, and the beat mapping of every slot
  input  logic                        flush_valid_i,
  input  cmd_idx_t                    flush_cmd_i,
  output logic     [SlotsPerBank-1:0] flush_kill_o,
  output logic     [SlotsPerBank-1:0] shift_o,

  // lookups, key one cycle after the grant, answer one cycle later
  input  logic             [NumLookups-1:0] lookup_valid_i,
  input  cmd_idx_t         [NumLookups-1:0] lookup_cmd_i,
  input  operand_e         [NumLookups-1:0] lookup_operand_i,
  input  round_t           [NumLookups-1:0] lookup_round_i,
  output slot_lookup_rsp_t [NumLookups-1:0] lookup_rsp_o
);

  localparam int unsigned FreeCountW = $clog2(SlotsPerBank + 1);
  localparam int unsigned NumRounds = MaxSectors / NumPorts;
  localparam int unsigned BankRoundW = $clog2(NumRounds);
  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned MapDepth = QueueDepth * NumRounds;
  localparam int unsigned MapIdxW = QueueIdxW + BankRoundW;
  localparam int unsigned NumMapOperands = 3;
  localparam int unsigned UseCountW = 3;
  localparam int unsigned ReleaseCountW = $clog2(NumSubBanks + 1);
  localparam int unsigned CmdLsb = BankRoundW;

  typedef logic [MapIdxW-1:0] map_idx_t;
  typedef logic [UseCountW-1:0] use_count_t;

  typedef struct packed {
    operand_e operand;
    map_idx_t index;
  } map_key_t;

  // keys past the queue depth or the round count never hit
  function automatic logic key_in_range(cmd_idx_t cmd, operand_e operand, round_t round);
    return (32'(cmd) < QueueDepth) && (32'(round) < NumRounds) && (operand != OperandNone);
  endfunction

  function automatic logic [SlotsPerBank-1:0] lowest_set(logic [SlotsPerBank-1:0] bits);
    logic [SlotsPerBank-1:0] below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < SlotsPerBank; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  // slot state
  slot_state_e [SlotsPerBank-1:0] state_q;
  use_count_t [SlotsPerBank-1:0] use_q;
  logic [SlotsPerBank-1:0] ready_on_fill_q;
  logic [SlotsPerBank-1:0] shift_q;
  map_key_t [SlotsPerBank-1:0] key_q;
  logic [SlotsPerBank-1:0] free_q;
  logic [FreeCountW-1:0] free_count_q;

  // slot map, one array per operand
  logic [NumMapOperands-1:0][MapDepth-1:0] map_valid_q;
  logic [BankSlotW-1:0] map_slot_q[NumMapOperands][MapDepth];

  // release bookkeeping between the two update stages
  logic [SlotsPerBank-1:0] freed_q;
  logic [NumSubBanks-1:0] clear_valid_q;
  map_key_t [NumSubBanks-1:0] clear_key_q;

  logic result_ready_valid_q;
  logic [BankSlotW-1:0] result_ready_slot_q;

  logic [NumLookups-1:0] lookup_hit_q;
  logic [NumLookups-1:0][BankSlotW-1:0] lookup_slot_q;

  // allocation
  logic [SlotsPerBank-1:0] alloc_onehot;
  logic alloc_fire;
  logic alloc_key_valid;
  map_key_t alloc_key;

  assign alloc_onehot = lowest_set(free_q);
  assign alloc_ready_o = (free_count_q > FreeCountW'(SlotReserve))
                      || ((free_count_q != '0) && alloc_i.use_reserve);
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign alloc_key.operand = alloc_i.operand;
  assign alloc_key.index = {alloc_i.cmd[QueueIdxW-1:0], alloc_i.round[BankRoundW-1:0]};
  assign alloc_key_valid = key_in_range(alloc_i.cmd, alloc_i.operand, alloc_i.round);

  always_comb begin
    alloc_slot_o = '0;
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      alloc_slot_o |= alloc_onehot[slot] ? BankSlotW'(slot) : '0;
    end
  end

  // releases, counted per slot and per event
  logic [NumSubBanks-1:0] release_valid;
  logic [SlotsPerBank-1:0][ReleaseCountW-1:0] slot_release_count;
  logic [SlotsPerBank-1:0] slot_freed;
  logic [NumSubBanks-1:0] event_frees;
  map_key_t [NumSubBanks-1:0] event_key;

  assign release_valid = access_valid_i & ~access_write_i & access_release_i;

  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      slot_release_count[slot] = '0;
      for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
        if (release_valid[sub] && (access_slot_i[sub] == BankSlotW'(slot))) begin
          slot_release_count[slot] += 1'b1;
        end
      end
      slot_freed[slot] = (slot_release_count[slot] != '0)
                      && (use_q[slot] == UseCountW'(slot_release_count[slot]));
    end
  end

  // the first event of a slot frees it, so each freed slot is counted once
  always_comb begin
    for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
      logic [ReleaseCountW-1:0] same_count;
      logic first;
      same_count = '0;
      first = 1'b1;
      for (int unsigned other = 0; other < NumSubBanks; other++) begin
        if (release_valid[other] && (access_slot_i[other] == access_slot_i[sub])) begin
          same_count += 1'b1;
          if (other < sub) begin
            first = 1'b0;
          end
        end
      end
      event_frees[sub] = release_valid[sub] && first
                      && (use_q[access_slot_i[sub]] == UseCountW'(same_count));
      event_key[sub] = key_q[access_slot_i[sub]];
    end
  end

  // Buffered fills of a flushed slot are dropped in the flush cycle. The
  // slots and map entries follow one cycle later, so a lookup granted in the
  // flush cycle, whose state read comes two cycles later, already misses.
  logic flush_valid_q;
  logic [QueueIdxW-1:0] flush_cmd_q;
  logic [SlotsPerBank-1:0] flush_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid_q <= 1'b0;
      flush_cmd_q <= '0;
    end else begin
      flush_valid_q <= flush_valid_i;
      if (flush_valid_i) begin
        flush_cmd_q <= flush_cmd_i[QueueIdxW-1:0];
      end
    end
  end

  // command bits above the queue depth are zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flush_cmd;
  assign unused_flush_cmd = ^flush_cmd_i;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      flush_kill_o[slot] = flush_valid_i && (state_q[slot] != SlotFree)
                        && (key_q[slot].index[CmdLsb+:QueueIdxW] == flush_cmd_i[QueueIdxW-1:0]);
      flush_hit[slot] = flush_valid_q && (state_q[slot] != SlotFree)
                     && (key_q[slot].index[CmdLsb+:QueueIdxW] == flush_cmd_q);
    end
  end

  assign shift_o = shift_q;

  // slot state updates
  logic [SlotsPerBank-1:0] fill_done;
  logic [SlotsPerBank-1:0] result_done;
  logic [SlotsPerBank-1:0] slot_update;
  slot_state_e [SlotsPerBank-1:0] state_d;
  use_count_t [SlotsPerBank-1:0] use_d;

  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      fill_done[slot] = fill_valid_i && fill_last_i && (fill_slot_i == BankSlotW'(slot))
                     && (state_q[slot] == SlotFilling);
      result_done[slot] = result_ready_valid_q && (result_ready_slot_q == BankSlotW'(slot))
                       && (state_q[slot] == SlotSourceValid);
      slot_update[slot] = (alloc_onehot[slot] && alloc_fire) || (slot_release_count[slot] != '0)
                       || fill_done[slot] || result_done[slot] || flush_hit[slot];

      state_d[slot] = state_q[slot];
      use_d[slot] = use_q[slot] - UseCountW'(slot_release_count[slot]);
      if (flush_hit[slot]) begin
        state_d[slot] = SlotFree;
        use_d[slot]   = '0;
      end else if (alloc_onehot[slot] && alloc_fire) begin
        state_d[slot] = SlotFilling;
        use_d[slot]   = UseCountW'(1);
      end else if (slot_freed[slot]) begin
        state_d[slot] = SlotFree;
      end else if (fill_done[slot]) begin
        state_d[slot] = ready_on_fill_q[slot] ? SlotResultReady : SlotSourceValid;
      end else if (result_done[slot]) begin
        state_d[slot] = SlotResultReady;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {SlotsPerBank{SlotFree}};
      use_q   <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
        if (slot_update[slot]) begin
          state_q[slot] <= state_d[slot];
          use_q[slot]   <= use_d[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_on_fill_q <= '0;
      shift_q <= '0;
      key_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
        if (alloc_onehot[slot] && alloc_fire) begin
          ready_on_fill_q[slot] <= alloc_i.ready_on_fill;
          shift_q[slot] <= (alloc_i.operand == OperandB);
          key_q[slot] <= alloc_key;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_ready_valid_q <= 1'b0;
    end else begin
      result_ready_valid_q <= result_ready_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_ready_valid_i) begin
      result_ready_slot_q <= result_ready_slot_i;
    end
  end

  // free list and map clears, one cycle behind the state
  logic [ FreeCountW-1:0] freed_count;
  logic [NumSubBanks-1:0] clear_valid_d;

  always_comb begin
    freed_count = '0;
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      freed_count += FreeCountW'(freed_q[slot]);
    end
  end

  // A key allocated again before its old entry is cleared keeps the new
  // entry, so a clear that matches the allocation of its cycle is dropped.
  always_comb begin
    for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
      clear_valid_d[sub] = event_frees[sub] && !(alloc_fire && (alloc_key == event_key[sub]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
      clear_valid_q <= '0;
      clear_key_q <= '0;
    end else begin
      freed_q <= slot_freed | flush_hit;
      clear_valid_q <= clear_valid_d;
      for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
        if (clear_valid_d[sub]) begin
          clear_key_q[sub] <= event_key[sub];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      free_count_q <= FreeCountW'(SlotsPerBank);
    end else if (alloc_fire || (freed_q != '0)) begin
      free_q <= (free_q & ~(alloc_fire ? alloc_onehot : '0)) | freed_q;
      free_count_q <= free_count_q - FreeCountW'(alloc_fire) + freed_count;
    end
  end

  // slot map
  logic [NumMapOperands-1:0][MapDepth-1:0] map_write;
  logic [NumMapOperands-1:0][MapDepth-1:0] map_clear;

  always_comb begin
    for (int unsigned operand = 0; operand < NumMapOperands; operand++) begin
      for (int unsigned index = 0; index < MapDepth; index++) begin
        map_write[operand][index] = alloc_fire && alloc_key_valid
                                 && (alloc_key.operand == operand_e'(operand))
                                 && (alloc_key.index == map_idx_t'(index));
        map_clear[operand][index] = flush_valid_q && ((index >> CmdLsb) == 32'(flush_cmd_q));
        for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
          map_clear[operand][index] |= clear_valid_q[sub]
                                    && (clear_key_q[sub].operand == operand_e'(operand))
                                    && (clear_key_q[sub].index == map_idx_t'(index));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= '0;
    end else begin
      for (int unsigned operand = 0; operand < NumMapOperands; operand++) begin
        for (int unsigned index = 0; index < MapDepth; index++) begin
          if (map_write[operand][index] || map_clear[operand][index]) begin
            map_valid_q[operand][index] <= map_write[operand][index];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned operand = 0; operand < NumMapOperands; operand++) begin
      for (int unsigned index = 0; index < MapDepth; index++) begin
        if (map_write[operand][index]) begin
          map_slot_q[operand][index] <= alloc_slot_o;
        end
      end
    end
  end

  // lookups, map read then state read
  for (genvar port = 0; port < NumLookups; port++) begin : g_lookup
    logic entry_valid;
    logic [BankSlotW-1:0] entry_slot;
    map_idx_t index;
    slot_state_e state;

    assign index = {lookup_cmd_i[port][QueueIdxW-1:0], lookup_round_i[port][BankRoundW-1:0]};

    always_comb begin
      entry_valid = 1'b0;
      entry_slot  = '0;
      for (int unsigned operand = 0; operand < NumMapOperands; operand++) begin
        if (lookup_operand_i[port] == operand_e'(operand)) begin
          entry_valid = map_valid_q[operand][index] &&
            key_in_range(lookup_cmd_i[port], lookup_operand_i[port], lookup_round_i[port]);
          entry_slot = map_slot_q[operand][index];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookup_hit_q[port]  <= 1'b0;
        lookup_slot_q[port] <= '0;
      end else if (lookup_valid_i[port]) begin
        lookup_hit_q[port]  <= entry_valid;
        lookup_slot_q[port] <= entry_slot;
      end
    end

    // a slot freed after its map entry was read answers as a miss
    assign state = state_q[lookup_slot_q[port]];
    assign lookup_rsp_o[port].hit = lookup_hit_q[port] && (state != SlotFree);
    assign lookup_rsp_o[port].slot = slot_idx_t'(lookup_slot_q[port]);
    assign lookup_rsp_o[port].state = lookup_rsp_o[port].hit ? state : SlotFree;
  end

endmodule
