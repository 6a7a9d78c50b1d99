module mpim_lanes_dispatch
  import mpim_pkg::*;
#(
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter bit FpEnable = 1'b1,
  // cycles from a beat's operand read to its result write, both at the sub-bank
  parameter int unsigned WriteDistance = 15
) (
  input logic clk_i,
  input logic rst_ni,

  // command table
  input cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
  input cmd_ptr_t                   seq_tail_ptr_i,

  // source-valid sectors of a and b
  input  logic      lookup_a_dispatch_valid_i,
  input  slot_ref_t lookup_a_dispatch_ref_i,
  output logic      dispatch_lookup_a_pop_o,
  input  logic      lookup_b_dispatch_valid_i,
  input  slot_ref_t lookup_b_dispatch_ref_i,
  output logic      dispatch_lookup_b_pop_o,

  // restart of both lookup walks
  output logic     dispatch_lookup_flush_o,
  output cmd_ptr_t dispatch_lookup_flush_ptr_o,

  // sector into slice 0
  output logic                     dispatch_slice_valid_o,
  output opcode_e                  dispatch_slice_opcode_o,
  output etype_e                   dispatch_slice_etype_o,
  output cond_e                    dispatch_slice_cond_o,
  output logic                     dispatch_slice_b_vector_o,
  output logic                     dispatch_slice_shared_o,
  output logic                     dispatch_slice_ghost_o,
  output logic                     dispatch_slice_b_late_o,
  output logic      [        63:0] dispatch_slice_scalar_o,
  output slot_ref_t                dispatch_slice_a_ref_o,
  output slot_ref_t                dispatch_slice_b_ref_o,
  output cmd_idx_t                 dispatch_slice_cmd_o,
  output cmd_ptr_t                 dispatch_slice_ptr_o,
  output logic                     dispatch_slice_first_o,
  output logic                     dispatch_slice_last_o,
  output logic      [SectorOffW:0] dispatch_slice_bytes_o,

  output logic dispatch_regs_operand_wait_o,

  // walk position, every older entry has been dispatched or skipped
  output cmd_ptr_t dispatch_walk_ptr_o
);

  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned HistoryDepth = WriteDistance + 6;

  function automatic cmd_ptr_t next_ptr(cmd_ptr_t ptr);
    return (ptr == cmd_ptr_t'(2 * QueueDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // current command
  cmd_ptr_t cmd_ptr_q;
  sector_idx_t sector_q;
  logic [QueueIdxW-1:0] cmd_idx;
  logic cmd_run;
  opcode_e cmd_opcode;
  logic [SectorCntW-1:0] cmd_num_sectors;
  logic visible;
  logic lane_op;
  logic b_vector;
  logic last_sector;

  assign cmd_idx = cmd_ptr_q[QueueIdxW-1:0];
  assign cmd_run = seq_cmd_table_i[cmd_idx].run;
  assign cmd_opcode = seq_cmd_table_i[cmd_idx].opcode;
  assign cmd_num_sectors = seq_cmd_table_i[cmd_idx].num_sectors;
  assign visible = (cmd_ptr_q != seq_tail_ptr_i);
  assign lane_op = (op_is_int(
      cmd_opcode
  ) || (FpEnable && op_is_fp(
      cmd_opcode
  ))) && (cmd_num_sectors != '0);
  assign b_vector = !seq_cmd_table_i[cmd_idx].b_scalar;
  assign last_sector = ({1'b0, sector_q} == cmd_num_sectors - 1'b1);

  // A and b banks of the next sector, a and b naming one slot read once
  port_idx_t a_bank;
  port_idx_t b_bank;
  logic shared;
  logic b_read;
  logic b_crossed;

  assign a_bank = lookup_a_dispatch_ref_i.bank;
  assign b_bank = lookup_b_dispatch_ref_i.bank;
  assign shared = b_vector && (a_bank == b_bank)
               && (lookup_a_dispatch_ref_i.read_slot == lookup_b_dispatch_ref_i.read_slot);
  assign b_read = b_vector && !shared;
  assign b_crossed = !lookup_b_dispatch_ref_i.read_shift;

  // Banks of the sectors issued in the last HistoryDepth cycles. Slice k
  // reads beat k of a sector k cycles after slice 0. An a slot keeps beat b
  // in sub-bank b mod 4 and a b slot in (b + 2) mod 4, and the result
  // overwrites the a slot WriteDistance cycles after its read. A b read
  // always leaves through the output register of (b + 2) mod 4, so a linked
  // source b, which reads an a slot, is crossed: its ram access lies in
  // b mod 4 and its output in (b + 2) mod 4. Two accesses of one kind
  // (ram or output) j cycles apart meet on a shared bank when their
  // sub-bank offsets are equal and j = 4, or differ by two and j = 2 or 6.
  // A read meets a result write WriteDistance + {-4, 0, 4} cycles after it
  // with equal offsets, and WriteDistance + {-6, -2, 2, 6} with offsets two
  // apart.
  typedef struct packed {
    logic a;
    port_idx_t a_bank;
    logic b;
    logic b_crossed;
    port_idx_t b_bank;
  } history_t;

  history_t [HistoryDepth:1] history_q;
  logic clash_a_now;
  logic clash_a_next;
  logic clash_b;
  logic clash;

  // offset is the sub-bank offset, 0 or 2, as one bit
  function automatic logic meets(logic valid, port_idx_t bank, logic offset, port_idx_t other,
                                 logic other_offset, logic apart);
    return valid && (bank == other) && ((offset ^ other_offset) == apart);
  endfunction

  // A reads and result writes of the next sector, issued now or one cycle later
  function automatic logic a_meets(history_t [HistoryDepth:1] history, int unsigned shift,
                                   port_idx_t bank);
    logic found;
    found = 1'b0;
    for (int unsigned distance = 2; distance <= 6; distance += 2) begin
      history_t earlier;
      logic apart;
      earlier = history[distance-shift];
      apart = (distance != 4);
      found |= meets(earlier.a, earlier.a_bank, 1'b0, bank, 1'b0, apart)
            || meets(earlier.b, earlier.b_bank, !earlier.b_crossed, bank, 1'b0, apart)
            || meets(earlier.b, earlier.b_bank, 1'b1, bank, 1'b0, apart);
    end
    for (int unsigned distance = WriteDistance - 6; distance <= WriteDistance + 6;
         distance += 2) begin
      found |= meets(history[distance-shift].a, history[distance-shift].a_bank, 1'b0, bank, 1'b0,
                     ((distance - WriteDistance) % 4) != 0);
    end
    return found;
  endfunction

  always_comb begin
    clash_a_now = a_meets(history_q, 0, a_bank);
    clash_a_next = a_meets(history_q, 1, a_bank);
    clash_b = 1'b0;
    for (int unsigned distance = 2; distance <= 6; distance += 2) begin
      history_t earlier;
      logic apart;
      earlier = history_q[distance];
      apart = (distance != 4);

      // ram access, then output register
      clash_b |= meets(earlier.a, earlier.a_bank, 1'b0, b_bank, !b_crossed, apart)
              || meets(earlier.b, earlier.b_bank, !earlier.b_crossed, b_bank, !b_crossed, apart)
              || meets(earlier.a, earlier.a_bank, 1'b0, b_bank, 1'b1, apart)
              || meets(earlier.b, earlier.b_bank, 1'b1, b_bank, 1'b1, apart);
    end
    for (int unsigned distance = WriteDistance - 6; distance <= WriteDistance + 6;
         distance += 2) begin
      clash_b |= meets(history_q[distance].a, history_q[distance].a_bank, 1'b0, b_bank,
                       !b_crossed, ((distance - WriteDistance) % 4) != 0);
    end
  end

  // A crossed b read in the bank of the a read would meet it on one sub-bank. Such a sector is
  // split: a first entry makes only the b reads, and the second, one cycle later, makes the a
  // reads and takes b from a one-cycle delay in the slices. One cycle apart, the two entries
  // never meet on a sub-bank or an output register.
  logic split;
  logic late_q;
  slot_ref_t a_ref_q;

  assign split = b_read && b_crossed && (a_bank == b_bank);
  assign clash = (b_read && clash_b) || (split ? clash_a_next : clash_a_now);

  // dispatch decision
  logic operands_ready;
  logic dispatch;
  logic skip;
  logic cancelled;

  assign operands_ready = lookup_a_dispatch_valid_i && (!b_vector || lookup_b_dispatch_valid_i);
  assign dispatch = visible && lane_op && cmd_run && operands_ready && !clash && !late_q;
  assign skip = visible && !(lane_op && cmd_run);

  // a cancelled command may have left lookups of its own behind, so both walks restart
  assign cancelled = visible && lane_op && !cmd_run;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q[1].a <= (dispatch && !split) || late_q;
      history_q[1].a_bank <= late_q ? a_ref_q.bank : a_bank;
      history_q[1].b <= dispatch && b_read;
      history_q[1].b_crossed <= b_crossed;
      history_q[1].b_bank <= b_bank;
      for (int unsigned distance = 2; distance <= HistoryDepth; distance++) begin
        history_q[distance] <= history_q[distance-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ptr_q <= '0;
      sector_q  <= '0;
    end else if (skip || (dispatch && last_sector)) begin
      cmd_ptr_q <= next_ptr(cmd_ptr_q);
      sector_q  <= '0;
    end else if (dispatch) begin
      sector_q <= sector_q + 1'b1;
    end
  end

  assign dispatch_lookup_a_pop_o = dispatch;
  assign dispatch_lookup_b_pop_o = dispatch && b_vector;
  assign dispatch_lookup_flush_o = cancelled;
  assign dispatch_lookup_flush_ptr_o = next_ptr(cmd_ptr_q);

  // sector register, the input of slice 0
  logic valid_q;
  logic b_late_q;
  opcode_e opcode_q;
  etype_e etype_q;
  cond_e cond_q;
  logic b_vector_q;
  logic shared_q;
  logic [63:0] scalar_q;
  slot_ref_t b_ref_q;
  cmd_idx_t cmd_idx_q;
  cmd_ptr_t cmd_ptr_sent_q;
  logic first_q;
  logic last_q;
  logic operand_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      b_late_q <= 1'b0;
      late_q <= 1'b0;
      operand_wait_q <= 1'b0;
    end else begin
      valid_q <= dispatch || late_q;
      b_late_q <= late_q;
      late_q <= dispatch && split;
      operand_wait_q <= visible && lane_op && cmd_run && !operands_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      opcode_q <= cmd_opcode;
      etype_q <= seq_cmd_table_i[cmd_idx].etype;
      cond_q <= seq_cmd_table_i[cmd_idx].cond;
      b_vector_q <= b_vector;
      shared_q <= shared;
      scalar_q <= seq_cmd_table_i[cmd_idx].scalar;
      a_ref_q <= lookup_a_dispatch_ref_i;
      b_ref_q <= lookup_b_dispatch_ref_i;
      cmd_idx_q <= cmd_idx_t'(cmd_idx);
      cmd_ptr_sent_q <= cmd_ptr_q;
      first_q <= (sector_q == '0);
      last_q <= last_sector;
    end
  end

  assign dispatch_slice_valid_o = valid_q;
  assign dispatch_slice_opcode_o = opcode_q;
  assign dispatch_slice_etype_o = etype_q;
  assign dispatch_slice_cond_o = cond_q;
  assign dispatch_slice_b_vector_o = b_vector_q;
  assign dispatch_slice_shared_o = shared_q;
  assign dispatch_slice_ghost_o = late_q;
  assign dispatch_slice_b_late_o = b_late_q;
  assign dispatch_slice_scalar_o = scalar_q;
  assign dispatch_slice_a_ref_o = a_ref_q;
  assign dispatch_slice_b_ref_o = b_ref_q;
  assign dispatch_slice_cmd_o = cmd_idx_q;
  assign dispatch_slice_ptr_o = cmd_ptr_sent_q;
  assign dispatch_walk_ptr_o = cmd_ptr_q;
  assign dispatch_slice_first_o = first_q;
  assign dispatch_slice_last_o = last_q;
  assign dispatch_regs_operand_wait_o = operand_wait_q;

  // bytes of the sector within the length, for the fp flags
  if (FpEnable) begin : g_bytes
    logic [SectorOffW:0] bytes_q;

    always_ff @(posedge clk_i) begin
      if (dispatch) begin
        bytes_q <= last_sector ? seq_cmd_table_i[cmd_idx].last_bytes :
            (SectorOffW + 1)'(SectorBytes);
      end
    end

    assign dispatch_slice_bytes_o = bytes_q;
  end else begin : g_no_bytes
    assign dispatch_slice_bytes_o = '0;
  end

endmodule
