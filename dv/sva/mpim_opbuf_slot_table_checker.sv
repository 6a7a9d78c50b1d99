module mpim_opbuf_slot_table_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned SlotReserve = DefSlotReserve,
  localparam int unsigned NumSubBanks = 4,
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank),
  localparam int unsigned FreeCountW = $clog2(SlotsPerBank + 1),
  localparam int unsigned NumRounds = MaxSectors / NumPorts,
  localparam int unsigned BankRoundW = $clog2(NumRounds),
  localparam int unsigned QueueIdxW = $clog2(QueueDepth),
  localparam int unsigned MapDepth = QueueDepth * NumRounds,
  localparam int unsigned MapIdxW = QueueIdxW + BankRoundW,
  localparam int unsigned KeyW = $bits(operand_e) + MapIdxW,
  localparam int unsigned NumMapOperands = 3,
  localparam int unsigned UseCountW = 3,
  localparam int unsigned NumEvents = NumSubBanks + 2 * NumRounds + 1,
  localparam int unsigned ReleaseCountW = $clog2(NumEvents + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                                  alloc_fire,
  input logic                                  take_fire,
  input logic                                  result_fire,
  input slot_alloc_t                           alloc_i,
  input logic                                  alloc_key_valid,
  input logic [  BankSlotW-1:0]                alloc_slot_o,
  input logic                                  fill_valid_i,
  input logic [  BankSlotW-1:0]                fill_slot_i,
  input logic [NumSubBanks-1:0]                access_valid_i,
  input logic [NumSubBanks-1:0]                access_write_i,
  input logic [NumSubBanks-1:0]                access_release_i,
  input logic [NumSubBanks-1:0][BankSlotW-1:0] access_slot_i,
  input logic                                  flush_valid_i,
  input cmd_idx_t                              flush_cmd_i,
  input logic                                  result_ready_valid_q,
  input logic [  BankSlotW-1:0]                result_ready_slot_q,

  input slot_state_e [SlotsPerBank-1:0]                    state_q,
  input logic        [SlotsPerBank-1:0][    UseCountW-1:0] use_q,
  input logic        [SlotsPerBank-1:0][ReleaseCountW-1:0] slot_release_count,
  input logic        [SlotsPerBank-1:0][         KeyW-1:0] key_q,
  input logic        [SlotsPerBank-1:0]                    free_q,
  input logic        [  FreeCountW-1:0]                    free_count_q,

  input logic [NumMapOperands-1:0][MapDepth-1:0] map_valid_q,
  input logic [NumMapOperands-1:0][MapDepth-1:0] map_linked_q,
  input logic [BankSlotW-1:0] map_slot_q[NumMapOperands][MapDepth],

  // links
  input logic                    link_fire,
  input logic [   BankSlotW-1:0] link_slot_q,
  input logic [        KeyW-1:0] link_producer_key,
  input slot_link_t              link_i,
  input logic [  QueueDepth-1:0] data_complete_i,
  input logic [SlotsPerBank-1:0] linked_q,
  input logic [SlotsPerBank-1:0] flush_hit,

  // result slots of linked lane sources
  input logic [SlotsPerBank-1:0]                sourced_q,
  input logic [SlotsPerBank-1:0][BankSlotW-1:0] source_q
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // allocation and fills
  assert property (take_fire |-> (state_q[alloc_slot_o] == SlotFree) && free_q[alloc_slot_o])
  else $error("allocated a slot that is not free");

  assert property (!(alloc_fire && result_fire))
  else $error("allocation and result slot of a link in one cycle");

  assert property (alloc_fire |-> alloc_key_valid)
  else $error("allocation key out of range");

  assert property (fill_valid_i |-> (state_q[fill_slot_i] == SlotFilling))
  else $error("fill of a slot that is not filling");

  assert property (result_ready_valid_q |-> (state_q[result_ready_slot_q] == SlotSourceValid))
  else $error("result ready for a slot that is not source-valid");

  // accesses
  for (genvar sub = 0; sub < NumSubBanks; sub++) begin : g_sub
    assert property (access_valid_i[sub] && !access_write_i[sub]
                     |-> (state_q[access_slot_i[sub]] != SlotFree))
    else $error("read of a free slot");

    assert property (access_valid_i[sub] && access_write_i[sub]
                     |-> (state_q[access_slot_i[sub]] == SlotSourceValid) && !access_release_i[sub])
    else $error("result write to a slot that is not source-valid");

    // freeing a filling slot would let its remaining beats land in the next owner
    assert property (access_valid_i[sub] && access_release_i[sub]
                     |-> (state_q[access_slot_i[sub]] != SlotFilling))
    else $error("release of a filling slot");
  end

  // flushes, the owner allocates nothing in the flush cycle and holds no slot after it
  assert property (flush_valid_i
                   |-> !(alloc_fire && (alloc_i.cmd[QueueIdxW-1:0] == flush_cmd_i[QueueIdxW-1:0])))
  else $error("allocation for the command being flushed");

  // use counts and the free list
  for (genvar slot = 0; slot < SlotsPerBank; slot++) begin : g_slot
    assert property ((state_q[slot] == SlotFree) |=> (state_q[slot] == SlotFree)
                     || $past(take_fire && (alloc_slot_o == BankSlotW'(slot))))
    else $error("use added to free slot %0d without an allocation", slot);

    assert property ($past(flush_valid_i, 2) |-> (state_q[slot] == SlotFree)
                     || (key_q[slot][BankRoundW+:QueueIdxW] != $past(flush_cmd_i[QueueIdxW-1:0], 2))
                     || (key_q[slot][MapIdxW+:$bits(operand_e)] == OperandNone)
                     || $past(take_fire && (alloc_slot_o == BankSlotW'(slot))))
    else $error("slot %0d still held by a flushed command", slot);

    assert property (UseCountW'(slot_release_count[slot]) <= use_q[slot])
    else $error("use count underflow on slot %0d", slot);

    assert property (free_q[slot] |-> (state_q[slot] == SlotFree))
    else $error("slot %0d on the free list but not free", slot);

    assert property ((state_q[slot] != SlotFree) |-> (use_q[slot] != '0))
    else $error("slot %0d held without a use", slot);
  end

  assert property (free_count_q == FreeCountW'($countones(free_q)))
  else $error("free count does not match the free list");

  // every valid map entry of an owner names a slot that carries its key, so entries are unique
  for (genvar operand = 0; operand < NumMapOperands; operand++) begin : g_operand
    for (genvar index = 0; index < MapDepth; index++) begin : g_index
      assert property (map_valid_q[operand][index] && !map_linked_q[operand][index]
                       |-> (key_q[map_slot_q[operand][index]] == {operand_e'(operand), MapIdxW'(index)}))
      else $error("map entry %0d of operand %0d does not match its slot", index, operand);
    end
  end

  // a link lands on the producer's own allocated slot, and the producer was not data-complete
  // in the cycle before
  logic [QueueDepth-1:0] complete_before_q;

  always_ff @(posedge clk_i) begin
    complete_before_q <= data_complete_i;
  end

  assert property (link_fire |-> (state_q[link_slot_q] != SlotFree)
                                 && (key_q[link_slot_q] == link_producer_key)
                                 && !complete_before_q[link_i.producer[QueueIdxW-1:0]])
  else $error("link to a slot that is free or not the producer's");

  assert property (link_fire |-> (slot_release_count[link_slot_q] == '0) && !flush_hit[link_slot_q])
  else $error("link to a slot released or flushed in the same cycle");

  // link cap, the same free-slot test as an allocation without the reserve
  assert property (link_fire |-> (free_count_q > FreeCountW'(SlotReserve)))
  else $error("link granted with %0d free slots against a reserve of %0d", free_count_q,
              SlotReserve);

  // every linked slot was held before its first link, while the reserve was still free
  assert property ($countones(linked_q) < int'(SlotsPerBank - SlotReserve))
  else $error("%0d linked slots against a reserve of %0d", $countones(linked_q), SlotReserve);

  logic link_fired_q;
  logic [BankSlotW-1:0] link_slot_seen_q;
  logic [UseCountW-1:0] link_use_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_fired_q <= 1'b0;
      link_slot_seen_q <= '0;
      link_use_before_q <= '0;
    end else begin
      link_fired_q <= link_fire;
      link_slot_seen_q <= link_slot_q;
      link_use_before_q <= use_q[link_slot_q];
    end
  end

  assert property (link_fired_q |-> (state_q[link_slot_seen_q] != SlotFree)
                                    && (use_q[link_slot_seen_q] == link_use_before_q + 1'b1))
  else $error("link use not added");

  // a flushed owner of a linked slot leaves the link uses in place
  for (genvar slot = 0; slot < SlotsPerBank; slot++) begin : g_linked
    assert property (flush_hit[slot] && linked_q[slot]
                     && (use_q[slot] > UseCountW'(slot_release_count[slot]) + 1'b1)
                     |=> (state_q[slot] != SlotFree))
    else $error("flush freed slot %0d under a link", slot);

    assert property (linked_q[slot] |-> (state_q[slot] != SlotFree))
    else $error("slot %0d marked linked while free", slot);

    // a result slot waits for its result, and its source slot stays held for it
    assert property (sourced_q[slot] |-> (state_q[slot] == SlotSourceValid)
                                         && (state_q[source_q[slot]] != SlotFree)
                                         && (use_q[source_q[slot]] != '0)
                                         && (source_q[slot] != BankSlotW'(slot)))
    else $error("result slot %0d without its source slot", slot);
  end

endmodule

bind mpim_opbuf_slot_table mpim_opbuf_slot_table_checker #(
  .NumPorts(NumPorts),
  .QueueDepth(QueueDepth),
  .SlotsPerBank(SlotsPerBank),
  .SlotReserve(SlotReserve)
) u_checker (.*);
