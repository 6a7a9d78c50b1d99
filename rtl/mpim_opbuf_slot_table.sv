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

  // links, answered in the cycle after the request, which is held until then
  input  logic                  link_valid_i,
  input  slot_link_t            link_i,
  output logic                  link_done_o,
  output logic                  link_ok_o,
  input  logic [QueueDepth-1:0] data_complete_i,

  // fills and accesses, one cycle after their grant
  input logic                                  fill_valid_i,
  input logic [  BankSlotW-1:0]                fill_slot_i,
  input logic                                  fill_last_i,
  input logic [NumSubBanks-1:0]                access_valid_i,
  input logic [NumSubBanks-1:0]                access_write_i,
  input logic [NumSubBanks-1:0]                access_release_i,
  input logic [NumSubBanks-1:0][BankSlotW-1:0] access_slot_i,

  // the source b entry whose use a lane read with release_use gives back
  input logic     lane_release_valid_i,
  input cmd_idx_t lane_release_cmd_i,
  input round_t   lane_release_round_i,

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
  localparam int unsigned NumLinkOperands = 2;
  localparam int unsigned NumFlushLinks = NumLinkOperands * NumRounds;
  localparam int unsigned NumEvents = NumSubBanks + NumFlushLinks + 1;
  localparam int unsigned ReleaseCountW = $clog2(NumEvents + 1);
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
  logic [SlotsPerBank-1:0] sourced_q;
  logic [SlotsPerBank-1:0][BankSlotW-1:0] source_q;
  logic [FreeCountW-1:0] free_count_q;

  // slot map, one array per operand, held in the map
  logic [NumMapOperands-1:0][MapDepth-1:0] map_valid_q;
  logic [BankSlotW-1:0] map_slot_q[NumMapOperands][MapDepth];
  logic [NumMapOperands-1:0][MapDepth-1:0] map_linked_q;

  // slots that carry a link use, and the link check
  logic [SlotsPerBank-1:0] linked_q;
  logic link_stage_q;
  logic link_hit_q;
  logic [BankSlotW-1:0] link_slot_q;

  // release bookkeeping between the two update stages
  logic [SlotsPerBank-1:0] freed_q;
  logic [NumEvents-1:0] clear_valid_q;
  map_key_t [NumEvents-1:0] clear_key_q;

  logic result_ready_valid_q;
  logic [BankSlotW-1:0] result_ready_slot_q;
  logic result_release_q;
  logic [BankSlotW-1:0] result_release_slot_q;

  // allocation, by the walker or by a link that needs a result slot
  logic [SlotsPerBank-1:0] alloc_onehot;
  logic alloc_fire;
  logic alloc_key_valid;
  map_key_t alloc_key;
  logic result_fire;
  logic take_fire;
  map_key_t take_key;
  map_key_t link_reader_key;

  assign alloc_onehot = lowest_set(free_q);
  assign alloc_ready_o = (free_count_q > FreeCountW'(SlotReserve))
                      || ((free_count_q != '0) && alloc_i.use_reserve);
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign alloc_key.operand = alloc_i.operand;
  assign alloc_key.index = {alloc_i.cmd[QueueIdxW-1:0], alloc_i.round[BankRoundW-1:0]};
  assign alloc_key_valid = key_in_range(alloc_i.cmd, alloc_i.operand, alloc_i.round);
  assign take_fire = alloc_fire || result_fire;
  assign take_key = result_fire ? link_reader_key : alloc_key;

  always_comb begin
    alloc_slot_o = '0;
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      alloc_slot_o |= alloc_onehot[slot] ? BankSlotW'(slot) : '0;
    end
  end

  // Releases are counted per slot and per event. A flushed reader's links are read from the
  // map as the flush clears it, and their uses are given back one cycle later.
  logic flush_valid_q;
  logic [QueueIdxW-1:0] flush_cmd_q;
  logic [NumFlushLinks-1:0] flush_link_valid_q;
  logic [NumFlushLinks-1:0][BankSlotW-1:0] flush_link_slot_q;
  logic [NumEvents-1:0] release_valid;
  logic [NumEvents-1:0][BankSlotW-1:0] release_slot;
  logic [SlotsPerBank-1:0][ReleaseCountW-1:0] slot_release_count;
  logic [NumEvents-1:0] event_frees;
  map_key_t [NumEvents-1:0] event_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_link_valid_q <= '0;
      flush_link_slot_q <= '0;
    end else begin
      for (int unsigned operand = 0; operand < NumLinkOperands; operand++) begin
        for (int unsigned round = 0; round < NumRounds; round++) begin
          map_idx_t index;
          int unsigned link;
          index = map_idx_t'({flush_cmd_q, BankRoundW'(round)});
          link = operand * NumRounds + round;
          flush_link_valid_q[link] <= flush_valid_q && map_valid_q[operand][index]
                                   && (map_linked_q[operand][index]
                                       || sourced_q[map_slot_q[operand][index]]);
          flush_link_slot_q[link] <= map_linked_q[operand][index]
                                   ? map_slot_q[operand][index]
                                   : source_q[map_slot_q[operand][index]];
        end
      end
    end
  end

  always_comb begin
    release_valid = {
      result_release_q, flush_link_valid_q, access_valid_i & ~access_write_i & access_release_i
    };
    release_slot = {result_release_slot_q, flush_link_slot_q, access_slot_i};
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      slot_release_count[slot] = '0;
      for (int unsigned event_index = 0; event_index < NumEvents; event_index++) begin
        if (release_valid[event_index] && (release_slot[event_index] == BankSlotW'(slot))) begin
          slot_release_count[slot] += 1'b1;
        end
      end
    end
  end

  // the first event of a slot frees it, so each freed slot is counted once
  always_comb begin
    for (int unsigned event_index = 0; event_index < NumEvents; event_index++) begin
      logic [ReleaseCountW-1:0] same_count;
      logic first;
      same_count = '0;
      first = 1'b1;
      for (int unsigned other = 0; other < NumEvents; other++) begin
        if (release_valid[other] && (release_slot[other] == release_slot[event_index])) begin
          same_count += 1'b1;
          if (other < event_index) begin
            first = 1'b0;
          end
        end
      end
      event_frees[event_index] = release_valid[event_index] && first
          && (use_q[release_slot[event_index]] == UseCountW'(same_count));
      event_key[event_index] = key_q[release_slot[event_index]];
    end
  end

  // Buffered fills of a flushed slot are dropped in the flush cycle. The
  // slots and map entries follow one cycle later, so a lookup granted in the
  // flush cycle, whose state read comes two cycles later, already misses.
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

  // a slot whose owner has left holds no key
  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      flush_kill_o[slot] = flush_valid_i && (state_q[slot] != SlotFree)
                        && (key_q[slot].operand != OperandNone)
                        && (key_q[slot].index[CmdLsb+:QueueIdxW] == flush_cmd_i[QueueIdxW-1:0]);
      flush_hit[slot] = flush_valid_q && (state_q[slot] != SlotFree)
                     && (key_q[slot].operand != OperandNone)
                     && (key_q[slot].index[CmdLsb+:QueueIdxW] == flush_cmd_q);
    end
  end

  // Link check. The producer's map entry is read in the request cycle and its slot checked
  // in the next, where the use is taken. A slot released, flushed or left by its owner in
  // that cycle, a data-complete producer and a bank at its link cap refuse the link.
  map_key_t link_producer_key;
  logic link_keys_valid;
  logic link_map_hit;
  logic [BankSlotW-1:0] link_map_slot;
  logic [SlotsPerBank-1:0] slot_busy;
  logic [SlotsPerBank-1:0] owner_left;
  logic link_cap_ok;
  logic link_fire;

  // The request is held until answered, so the check reads the copy registered with the map
  // read, which keeps the request inputs off the map and state updates.
  map_key_t request_producer_key;
  map_key_t link_reader_key_q;
  logic link_keys_valid_q;
  logic link_result_q;
  logic [QueueIdxW-1:0] link_producer_q;

  assign request_producer_key.operand = link_i.producer_operand;
  assign request_producer_key.index = {link_i.producer[QueueIdxW-1:0],
                                       link_i.producer_round[BankRoundW-1:0]};
  assign link_keys_valid = key_in_range(link_i.cmd, link_i.operand, link_i.round)
                        && key_in_range(link_i.producer, link_i.producer_operand,
                                        link_i.producer_round)
                        && (link_i.operand != OperandD);

  always_comb begin
    link_map_hit  = 1'b0;
    link_map_slot = '0;
    for (int unsigned operand = 0; operand < NumMapOperands; operand++) begin
      if (request_producer_key.operand == operand_e'(operand)) begin
        link_map_hit  = map_valid_q[operand][request_producer_key.index];
        link_map_slot = map_slot_q[operand][request_producer_key.index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_valid_i && !link_stage_q) begin
      link_producer_key <= request_producer_key;
      link_reader_key_q.operand <= link_i.operand;
      link_reader_key_q.index <= {link_i.cmd[QueueIdxW-1:0], link_i.round[BankRoundW-1:0]};
      link_keys_valid_q <= link_keys_valid;
      link_result_q <= link_i.result;
      link_producer_q <= link_i.producer[QueueIdxW-1:0];
    end
  end

  assign link_reader_key = link_reader_key_q;

  // The grant sees data-complete one cycle late, which keeps the answer off the sequencer's
  // data-complete path. A link granted in the cycle its owner leaves is safe, because a linked
  // slot keeps the result until its last link use ends, as for a link taken one cycle earlier.
  logic [QueueDepth-1:0] link_complete_q;
  logic [SlotsPerBank-1:0] link_owner_left;
  logic [SlotsPerBank-1:0] linked_owned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_complete_q <= '0;
    end else begin
      link_complete_q <= data_complete_i;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      linked_owned[slot] = linked_q[slot] && (state_q[slot] != SlotFree)
                        && (key_q[slot].operand != OperandNone);
      owner_left[slot] = linked_owned[slot]
                      && data_complete_i[key_q[slot].index[CmdLsb+:QueueIdxW]];
      link_owner_left[slot] = linked_owned[slot]
                           && link_complete_q[key_q[slot].index[CmdLsb+:QueueIdxW]];
      slot_busy[slot] = (slot_release_count[slot] != '0) || flush_hit[slot]
                     || link_owner_left[slot];
    end
  end

  // A link is granted only while more than SlotReserve slots are free, as for a younger
  // command's allocation, so slots held for commands younger than the oldest one still
  // allocating never exceed SlotsPerBank - SlotReserve. A copy's link takes no free slot, and a
  // lane operation's takes its result slot under the same test. The result slot comes from the
  // free list, which the walker leaves alone while it links.
  assign link_cap_ok = free_count_q > FreeCountW'(SlotReserve);
  assign link_done_o = link_valid_i && link_stage_q;
  assign link_ok_o = link_hit_q && link_keys_valid_q && link_cap_ok
                  && (state_q[link_slot_q] != SlotFree)
                  && (key_q[link_slot_q] == link_producer_key)
                  && !slot_busy[link_slot_q]
                  && (use_q[link_slot_q] != '1)
                  && !link_complete_q[link_producer_q]
                  && !(link_result_q && alloc_valid_i);
  assign link_fire = link_done_o && link_ok_o;
  assign result_fire = link_fire && link_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_stage_q <= 1'b0;
      link_hit_q <= 1'b0;
      link_slot_q <= '0;
    end else begin
      link_stage_q <= link_valid_i && !link_stage_q;
      if (link_valid_i && !link_stage_q) begin
        link_hit_q <= link_map_hit;
        link_slot_q <= link_map_slot;
      end
    end
  end

  assign shift_o = shift_q;

  // A result slot holds a use of its source slot until the lanes have written the result, and
  // gives it back one cycle later. A flush in that cycle gives it back through the map instead.
  logic result_release_d;

  assign result_release_d = result_ready_valid_q && sourced_q[result_ready_slot_q]
                         && (state_q[result_ready_slot_q] == SlotSourceValid)
                         && !flush_hit[result_ready_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_release_q <= 1'b0;
      result_release_slot_q <= '0;
    end else begin
      result_release_q <= result_release_d;
      if (result_release_d) begin
        result_release_slot_q <= source_q[result_ready_slot_q];
      end
    end
  end

  // slot state updates
  logic [SlotsPerBank-1:0] fill_done;
  logic [SlotsPerBank-1:0] result_done;
  logic [SlotsPerBank-1:0] slot_update;
  logic [SlotsPerBank-1:0] slot_freed;
  logic [SlotsPerBank-1:0] owner_drop;
  logic [SlotsPerBank-1:0] slot_kill;
  logic [SlotsPerBank-1:0] link_add;
  slot_state_e [SlotsPerBank-1:0] state_d;
  use_count_t [SlotsPerBank-1:0] use_d;

  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      fill_done[slot] = fill_valid_i && fill_last_i && (fill_slot_i == BankSlotW'(slot))
                     && (state_q[slot] == SlotFilling);
      result_done[slot] = result_ready_valid_q && (result_ready_slot_q == BankSlotW'(slot))
                       && (state_q[slot] == SlotSourceValid);

      // a flushed owner of a linked slot gives back only its own use
      owner_drop[slot] = flush_hit[slot] && linked_q[slot];
      slot_kill[slot] = flush_hit[slot] && !linked_q[slot];
      link_add[slot] = link_fire && (link_slot_q == BankSlotW'(slot));
      use_d[slot] = use_q[slot] - UseCountW'(slot_release_count[slot])
                  - UseCountW'(owner_drop[slot]) + UseCountW'(link_add[slot]);
      slot_freed[slot] = ((slot_release_count[slot] != '0) || owner_drop[slot])
                      && (use_d[slot] == '0);
      slot_update[slot] = (alloc_onehot[slot] && take_fire) || (slot_release_count[slot] != '0)
                       || fill_done[slot] || result_done[slot] || flush_hit[slot] || link_add[slot];

      state_d[slot] = state_q[slot];
      if (slot_kill[slot]) begin
        state_d[slot] = SlotFree;
        use_d[slot]   = '0;
      end else if (alloc_onehot[slot] && take_fire) begin
        state_d[slot] = result_fire ? SlotSourceValid : SlotFilling;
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
        if (alloc_onehot[slot] && take_fire) begin
          ready_on_fill_q[slot] <= alloc_fire && alloc_i.ready_on_fill;
          shift_q[slot] <= alloc_fire && (alloc_i.operand == OperandB);
          key_q[slot] <= take_key;
        end else if (owner_drop[slot] || owner_left[slot]) begin
          key_q[slot].operand <= OperandNone;
        end
      end
    end
  end

  // a slot carries a link from its first link use until it is freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
        if ((alloc_onehot[slot] && take_fire) || slot_freed[slot] || slot_kill[slot]) begin
          linked_q[slot] <= 1'b0;
        end else if (link_add[slot]) begin
          linked_q[slot] <= 1'b1;
        end
      end
    end
  end

  // a result slot's source, from its link until the result is written or its owner is flushed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sourced_q <= '0;
      source_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
        if (alloc_onehot[slot] && take_fire) begin
          sourced_q[slot] <= result_fire;
          source_q[slot]  <= link_slot_q;
        end else if (result_done[slot] || flush_hit[slot]) begin
          sourced_q[slot] <= 1'b0;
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
  logic [  NumEvents-1:0] clear_valid_d;

  always_comb begin
    freed_count = '0;
    for (int unsigned slot = 0; slot < SlotsPerBank; slot++) begin
      freed_count += FreeCountW'(freed_q[slot]);
    end
  end

  // A key allocated again before its old entry is cleared keeps the new
  // entry, so a clear that matches the allocation of its cycle is dropped.
  always_comb begin
    for (int unsigned event_index = 0; event_index < NumEvents; event_index++) begin
      clear_valid_d[event_index] = event_frees[event_index]
                                && !(take_fire && (take_key == event_key[event_index]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
      clear_valid_q <= '0;
      clear_key_q <= '0;
    end else begin
      freed_q <= slot_freed | slot_kill;
      clear_valid_q <= clear_valid_d;
      for (int unsigned event_index = 0; event_index < NumEvents; event_index++) begin
        if (clear_valid_d[event_index]) begin
          clear_key_q[event_index] <= event_key[event_index];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      free_count_q <= FreeCountW'(SlotsPerBank);
    end else if (take_fire || (freed_q != '0)) begin
      free_q <= (free_q & ~(take_fire ? alloc_onehot : '0)) | freed_q;
      free_count_q <= free_count_q - FreeCountW'(take_fire) + freed_count;
    end
  end

  // slot map and lookups
  logic map_write_valid;
  logic map_link_valid;
  operand_e [NumEvents-1:0] clear_operand;
  map_idx_t [NumEvents-1:0] clear_index;

  assign map_write_valid = (alloc_fire && alloc_key_valid) || result_fire;
  assign map_link_valid = link_fire && !link_result_q;

  // The lanes' release names its source b entry, which is cleared with the other map clears, so
  // a later flush of the reader finds only the links whose uses it still holds. As there, the
  // clear is dropped when the key is allocated again in the same cycle.
  logic use_clear_valid_q;
  map_idx_t use_clear_index_q;
  map_key_t use_clear_key;

  assign use_clear_key.operand = OperandB;
  assign use_clear_key.index = {lane_release_cmd_i[QueueIdxW-1:0],
                                lane_release_round_i[BankRoundW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_clear_valid_q <= 1'b0;
    end else begin
      use_clear_valid_q <= lane_release_valid_i
                        && key_in_range(lane_release_cmd_i, OperandB, lane_release_round_i)
                        && !(take_fire && (take_key == use_clear_key));
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_release_valid_i) begin
      use_clear_index_q <= use_clear_key.index;
    end
  end

  always_comb begin
    for (int unsigned event_index = 0; event_index < NumEvents; event_index++) begin
      clear_operand[event_index] = clear_key_q[event_index].operand;
      clear_index[event_index] = clear_key_q[event_index].index;
    end
  end

  mpim_opbuf_slot_map #(
    .NumPorts    (NumPorts),
    .QueueDepth  (QueueDepth),
    .SlotsPerBank(SlotsPerBank),
    .NumLookups  (NumLookups),
    .NumEvents   (NumEvents)
  ) u_map (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .write_valid_i   (map_write_valid),
    .write_operand_i (take_key.operand),
    .write_index_i   (take_key.index),
    .write_slot_i    (alloc_slot_o),
    .link_valid_i    (map_link_valid),
    .link_operand_i  (link_reader_key.operand),
    .link_index_i    (link_reader_key.index),
    .link_slot_i     (link_slot_q),
    .clear_valid_i   (clear_valid_q),
    .clear_operand_i (clear_operand),
    .clear_index_i   (clear_index),
    .flush_valid_i   (flush_valid_q),
    .flush_cmd_i     (flush_cmd_q),
    .data_complete_i (data_complete_i),
    .use_clear_valid_i(use_clear_valid_q),
    .use_clear_index_i(use_clear_index_q),
    .slot_state_i    (state_q),
    .slot_sourced_i  (sourced_q),
    .slot_source_i   (source_q),
    .slot_shift_i    (shift_q),
    .lookup_valid_i  (lookup_valid_i),
    .lookup_cmd_i    (lookup_cmd_i),
    .lookup_operand_i(lookup_operand_i),
    .lookup_round_i  (lookup_round_i),
    .lookup_rsp_o    (lookup_rsp_o),
    .map_valid_o     (map_valid_q),
    .map_linked_o    (map_linked_q),
    .map_slot_o      (map_slot_q)
  );

endmodule
