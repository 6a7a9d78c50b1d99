module mpim_opbuf_slot_map
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned NumLookups = 3,
  parameter int unsigned NumEvents = 1,
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank),
  localparam int unsigned NumRounds = MaxSectors / NumPorts,
  localparam int unsigned BankRoundW = $clog2(NumRounds),
  localparam int unsigned QueueIdxW = $clog2(QueueDepth),
  localparam int unsigned MapDepth = QueueDepth * NumRounds,
  localparam int unsigned MapIdxW = QueueIdxW + BankRoundW,
  localparam int unsigned NumMapOperands = 3
) (
  input logic clk_i,
  input logic rst_ni,

  // a slot taken by an allocation or a result, and a reader's link
  input logic                 write_valid_i,
  input operand_e             write_operand_i,
  input logic [  MapIdxW-1:0] write_index_i,
  input logic [BankSlotW-1:0] write_slot_i,
  input logic                 link_valid_i,
  input operand_e             link_operand_i,
  input logic [  MapIdxW-1:0] link_index_i,
  input logic [BankSlotW-1:0] link_slot_i,

  // entries of freed slots, of a flushed command and of data-complete commands
  input logic     [NumEvents-1:0]               clear_valid_i,
  input operand_e [NumEvents-1:0]               clear_operand_i,
  input logic     [NumEvents-1:0][MapIdxW-1:0]  clear_index_i,
  input logic                                   flush_valid_i,
  input logic     [QueueIdxW-1:0]               flush_cmd_i,
  input logic     [QueueDepth-1:0]              data_complete_i,

  // a source b entry whose use the lanes gave back
  input logic               use_clear_valid_i,
  input logic [MapIdxW-1:0] use_clear_index_i,

  // slot state read by the lookups
  input slot_state_e [SlotsPerBank-1:0]                slot_state_i,
  input logic        [SlotsPerBank-1:0]                slot_sourced_i,
  input logic        [SlotsPerBank-1:0][BankSlotW-1:0] slot_source_i,
  input logic        [SlotsPerBank-1:0]                slot_shift_i,

  // lookups, key one cycle after the grant, answer one cycle later
  input  logic             [NumLookups-1:0] lookup_valid_i,
  input  cmd_idx_t         [NumLookups-1:0] lookup_cmd_i,
  input  operand_e         [NumLookups-1:0] lookup_operand_i,
  input  round_t           [NumLookups-1:0] lookup_round_i,
  output slot_lookup_rsp_t [NumLookups-1:0] lookup_rsp_o,

  // the map itself, one array per operand
  output logic [NumMapOperands-1:0][MapDepth-1:0] map_valid_o,
  output logic [NumMapOperands-1:0][MapDepth-1:0] map_linked_o,
  output logic [     BankSlotW-1:0]               map_slot_o    [NumMapOperands][MapDepth]
);

  localparam int unsigned CmdLsb = BankRoundW;

  typedef logic [MapIdxW-1:0] map_idx_t;

  // keys past the queue depth or the round count never hit
  function automatic logic key_in_range(cmd_idx_t cmd, operand_e operand, round_t round);
    return (32'(cmd) < QueueDepth) && (32'(round) < NumRounds) && (operand != OperandNone);
  endfunction

  logic [NumMapOperands-1:0][MapDepth-1:0] map_valid_q;
  logic [NumMapOperands-1:0][MapDepth-1:0] map_linked_q;
  logic [BankSlotW-1:0] map_slot_q[NumMapOperands][MapDepth];

  // The entries of a data-complete command are held clear, which removes the links of a
  // reader and the entries of an owner whose slot outlived it.
  logic [NumMapOperands-1:0][MapDepth-1:0] map_write;
  logic [NumMapOperands-1:0][MapDepth-1:0] map_link;
  logic [NumMapOperands-1:0][MapDepth-1:0] map_clear;

  always_comb begin
    for (int unsigned operand = 0; operand < NumMapOperands; operand++) begin
      map_clear[operand] = '0;
      for (int unsigned event_index = 0; event_index < NumEvents; event_index++) begin
        if (clear_valid_i[event_index] && (clear_operand_i[event_index] == operand_e'(operand))) begin
          map_clear[operand] |= MapDepth'(1) << clear_index_i[event_index];
        end
      end
      for (int unsigned index = 0; index < MapDepth; index++) begin
        map_write[operand][index] = write_valid_i && (write_operand_i == operand_e'(operand))
                                 && (write_index_i == map_idx_t'(index));
        map_link[operand][index] = link_valid_i && (link_operand_i == operand_e'(operand))
                                && (link_index_i == map_idx_t'(index));
        map_clear[operand][index] |= (flush_valid_i && ((index >> CmdLsb) == 32'(flush_cmd_i)))
                                  || data_complete_i[index>>CmdLsb]
                                  || (use_clear_valid_i && (operand_e'(operand) == OperandB)
                                      && (use_clear_index_i == map_idx_t'(index)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q  <= '0;
      map_linked_q <= '0;
    end else begin
      for (int unsigned operand = 0; operand < NumMapOperands; operand++) begin
        for (int unsigned index = 0; index < MapDepth; index++) begin
          if (map_write[operand][index] || map_link[operand][index]
              || map_clear[operand][index]) begin
            map_valid_q[operand][index]  <= map_write[operand][index] || map_link[operand][index];
            map_linked_q[operand][index] <= map_link[operand][index];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned operand = 0; operand < NumMapOperands; operand++) begin
      for (int unsigned index = 0; index < MapDepth; index++) begin
        if (map_write[operand][index]) begin
          map_slot_q[operand][index] <= write_slot_i;
        end else if (map_link[operand][index]) begin
          map_slot_q[operand][index] <= link_slot_i;
        end
      end
    end
  end

  assign map_valid_o  = map_valid_q;
  assign map_linked_o = map_linked_q;
  assign map_slot_o   = map_slot_q;

  // Lookups, map read then state read. A linked entry is read when its producer's result is
  // ready, and a result slot when it is source-valid and its source's result is ready. The
  // source of a slot is read with the map, because it stays while the slot is held.
  logic [NumLookups-1:0] lookup_hit_q;
  logic [NumLookups-1:0][BankSlotW-1:0] lookup_slot_q;
  logic [NumLookups-1:0] lookup_linked_q;
  logic [NumLookups-1:0] lookup_sourced_q;
  logic [NumLookups-1:0][BankSlotW-1:0] lookup_read_slot_q;

  for (genvar port = 0; port < NumLookups; port++) begin : g_lookup
    logic entry_valid;
    logic entry_linked;
    logic [BankSlotW-1:0] entry_slot;
    map_idx_t index;
    slot_state_e state;
    slot_state_e read_state;
    logic read_ready;

    assign index = {lookup_cmd_i[port][QueueIdxW-1:0], lookup_round_i[port][BankRoundW-1:0]};

    always_comb begin
      entry_valid  = 1'b0;
      entry_linked = 1'b0;
      entry_slot   = '0;
      for (int unsigned operand = 0; operand < NumMapOperands; operand++) begin
        if (lookup_operand_i[port] == operand_e'(operand)) begin
          entry_valid = map_valid_q[operand][index] &&
            key_in_range(lookup_cmd_i[port], lookup_operand_i[port], lookup_round_i[port]);
          entry_linked = map_linked_q[operand][index];
          entry_slot = map_slot_q[operand][index];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookup_hit_q[port] <= 1'b0;
        lookup_slot_q[port] <= '0;
        lookup_linked_q[port] <= 1'b0;
        lookup_sourced_q[port] <= 1'b0;
        lookup_read_slot_q[port] <= '0;
      end else if (lookup_valid_i[port]) begin
        lookup_hit_q[port] <= entry_valid;
        lookup_slot_q[port] <= entry_slot;
        lookup_linked_q[port] <= entry_linked;
        lookup_sourced_q[port] <= !entry_linked && slot_sourced_i[entry_slot];
        lookup_read_slot_q[port] <= (!entry_linked && slot_sourced_i[entry_slot])
                                  ? slot_source_i[entry_slot] : entry_slot;
      end
    end

    // a slot freed after its map entry was read answers as a miss
    assign state = slot_state_i[lookup_slot_q[port]];
    assign read_state = slot_state_i[lookup_read_slot_q[port]];

    always_comb begin
      if (lookup_linked_q[port]) begin
        read_ready = (state == SlotResultReady);
      end else if (lookup_sourced_q[port]) begin
        read_ready = (state == SlotSourceValid) && (read_state == SlotResultReady);
      end else begin
        read_ready = (state == SlotSourceValid);
      end
    end

    assign lookup_rsp_o[port].hit = lookup_hit_q[port] && (state != SlotFree);
    assign lookup_rsp_o[port].slot = slot_idx_t'(lookup_slot_q[port]);
    assign lookup_rsp_o[port].state = lookup_rsp_o[port].hit ? state : SlotFree;
    assign lookup_rsp_o[port].read_slot = slot_idx_t'(lookup_read_slot_q[port]);
    assign lookup_rsp_o[port].read_ready = lookup_rsp_o[port].hit && read_ready;
    assign lookup_rsp_o[port].read_shift = slot_shift_i[lookup_read_slot_q[port]];
  end

endmodule
