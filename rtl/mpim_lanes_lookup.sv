module mpim_lanes_lookup
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter bit FpEnable = 1'b1,
  parameter operand_e Operand = OperandA,
  parameter int unsigned FoundDepth = 8
) (
  input logic clk_i,
  input logic rst_ni,

  // command table
  input cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
  input cmd_ptr_t                   seq_tail_ptr_i,

  // restart from the dispatcher
  input logic     dispatch_lookup_flush_i,
  input cmd_ptr_t dispatch_lookup_flush_ptr_i,

  // operand buffer lookup port
  output logic             lookup_opbuf_valid_o,
  output slot_lookup_t     lookup_opbuf_req_o,
  input  logic             opbuf_lookup_ready_i,
  input  logic             opbuf_lookup_rsp_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the slot state serves the writeback
  input  slot_lookup_rsp_t opbuf_lookup_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // sectors whose operand is source-valid, in walk order
  output logic        lookup_dispatch_valid_o,
  output cmd_ptr_t    lookup_dispatch_ptr_o,
  output sector_idx_t lookup_dispatch_sector_o,
  output slot_ref_t   lookup_dispatch_ref_o,
  input  logic        dispatch_lookup_pop_i,

  // request waiting for the operand buffer, possibly squashed
  output logic     lookup_req_valid_o,
  output cmd_ptr_t lookup_req_ptr_o
);

  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned FoundPtrW = $clog2(FoundDepth);
  localparam int unsigned FoundCntW = $clog2(FoundDepth + 1);
  localparam int unsigned OccupancyW = FoundCntW + 1;
  localparam int unsigned LastPending = LookupLatency - 1;

  typedef struct packed {
    cmd_ptr_t    ptr;
    sector_idx_t sector;
    port_idx_t   bank;
  } lookup_tag_t;

  // the fields of an entry that the walk needs, reduced before the selection
  typedef struct packed {
    logic wanted;
    sector_idx_t last;
    logic [PortW-1:0] base;
  } walk_entry_t;

  function automatic cmd_ptr_t next_ptr(cmd_ptr_t ptr);
    return (ptr == cmd_ptr_t'(2 * QueueDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // walk position
  cmd_ptr_t walk_ptr_q;
  sector_idx_t walk_sector_q;
  logic [QueueIdxW-1:0] walk_idx;
  walk_entry_t [QueueDepth-1:0] walk_entries;
  walk_entry_t walk_entry;
  logic [PortW-1:0] walk_base;
  logic walk_visible;
  logic walk_wanted;
  logic walk_last;
  lookup_tag_t walk_tag;
  slot_lookup_t walk_req;

  // a command has at most 64 sectors, so the last index fits a sector index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QueueDepth-1:0][SectorCntW-1:0] last_sector;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      logic lane_op;
      lane_op = op_is_int(seq_cmd_table_i[entry].opcode)
             || (FpEnable && op_is_fp(seq_cmd_table_i[entry].opcode));
      last_sector[entry] = seq_cmd_table_i[entry].num_sectors - 1'b1;
      walk_entries[entry].wanted = seq_cmd_table_i[entry].run && lane_op
                                && (seq_cmd_table_i[entry].num_sectors != '0)
                                && ((Operand == OperandA) || !seq_cmd_table_i[entry].b_scalar);
      walk_entries[entry].last = last_sector[entry][SectorIdxW-1:0];
      walk_entries[entry].base = (Operand == OperandA) ? seq_cmd_table_i[entry].src_a[PortW-1:0]
                                                       : seq_cmd_table_i[entry].src_b[PortW-1:0];
    end
  end

  assign walk_idx = walk_ptr_q[QueueIdxW-1:0];
  assign walk_entry = walk_entries[walk_idx];
  assign walk_base = walk_entry.base;
  assign walk_visible = (walk_ptr_q != seq_tail_ptr_i);
  assign walk_wanted = walk_entry.wanted;
  assign walk_last = (walk_sector_q == walk_entry.last);

  always_comb begin
    walk_tag.ptr = walk_ptr_q;
    walk_tag.sector = walk_sector_q;
    walk_tag.bank = '0;
    walk_tag.bank[PortW-1:0] = walk_base + walk_sector_q[PortW-1:0];
    walk_req.bank = walk_tag.bank;
    walk_req.cmd = cmd_idx_t'(walk_idx);
    walk_req.operand = Operand;
    walk_req.round = round_t'(walk_sector_q >> PortW);
  end

  // request register and lookups in flight
  logic req_valid_q;
  logic req_stale_q;
  slot_lookup_t req_q;
  lookup_tag_t req_tag_q;
  logic [LookupLatency-1:0] pending_valid_q;
  lookup_tag_t [LookupLatency-1:0] pending_tag_q;

  // found queue
  lookup_tag_t [FoundDepth-1:0] found_tag_q;
  slot_idx_t [FoundDepth-1:0] found_slot_q;
  slot_idx_t [FoundDepth-1:0] found_read_slot_q;
  logic [FoundDepth-1:0] found_read_shift_q;
  logic [FoundPtrW-1:0] found_write_ptr_q;
  logic [FoundPtrW-1:0] found_read_ptr_q;
  logic [FoundCntW-1:0] found_count_q;

  logic grant;
  logic rsp_expected;
  logic rsp_usable;
  logic replay;
  logic squash;
  logic found_push;
  logic found_pop;
  logic [OccupancyW-1:0] occupancy;
  logic load;
  logic skip;

  assign grant = req_valid_q && opbuf_lookup_ready_i;
  assign rsp_expected = pending_valid_q[LastPending];
  assign rsp_usable = opbuf_lookup_rsp_valid_i && opbuf_lookup_rsp_i.hit
                   && opbuf_lookup_rsp_i.read_ready;

  // a miss sends the walk back to that sector and drops every younger lookup
  assign replay = rsp_expected && !rsp_usable;
  assign squash = dispatch_lookup_flush_i || replay;
  assign found_push = rsp_expected && rsp_usable && !dispatch_lookup_flush_i;
  assign found_pop = dispatch_lookup_pop_i && (found_count_q != '0);

  always_comb begin
    occupancy = OccupancyW'(found_count_q) + OccupancyW'(req_valid_q);
    for (int unsigned stage = 0; stage < LookupLatency; stage++) begin
      occupancy = occupancy + OccupancyW'(pending_valid_q[stage]);
    end
  end

  assign load = walk_visible && walk_wanted && !squash && (!req_valid_q || grant) &&
      (occupancy < OccupancyW'(FoundDepth));
  assign skip = walk_visible && !walk_wanted && !squash;

  // walk pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_ptr_q <= '0;
      walk_sector_q <= '0;
    end else if (dispatch_lookup_flush_i) begin
      walk_ptr_q <= dispatch_lookup_flush_ptr_i;
      walk_sector_q <= '0;
    end else if (replay) begin
      walk_ptr_q <= pending_tag_q[LastPending].ptr;
      walk_sector_q <= pending_tag_q[LastPending].sector;
    end else if (skip || (load && walk_last)) begin
      walk_ptr_q <= next_ptr(walk_ptr_q);
      walk_sector_q <= '0;
    end else if (load) begin
      walk_sector_q <= walk_sector_q + 1'b1;
    end
  end

  // request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_stale_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
      req_stale_q <= 1'b0;
    end else if (grant) begin
      req_valid_q <= 1'b0;
      req_stale_q <= 1'b0;
    end else if (squash && req_valid_q) begin
      req_stale_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_q <= walk_req;
      req_tag_q <= walk_tag;
    end
  end

  // lookups in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= '0;
    end else begin
      pending_valid_q[0] <= grant && !req_stale_q && !squash;
      for (int unsigned stage = 1; stage < LookupLatency; stage++) begin
        pending_valid_q[stage] <= pending_valid_q[stage-1] && !squash;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      pending_tag_q[0] <= req_tag_q;
    end
    for (int unsigned stage = 1; stage < LookupLatency; stage++) begin
      if (pending_valid_q[stage-1]) begin
        pending_tag_q[stage] <= pending_tag_q[stage-1];
      end
    end
  end

  // found queue, emptied on a flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_write_ptr_q <= '0;
      found_read_ptr_q <= '0;
      found_count_q <= '0;
    end else if (dispatch_lookup_flush_i) begin
      found_write_ptr_q <= '0;
      found_read_ptr_q <= '0;
      found_count_q <= '0;
    end else begin
      if (found_push) begin
        found_write_ptr_q <= found_write_ptr_q + 1'b1;
      end
      if (found_pop) begin
        found_read_ptr_q <= found_read_ptr_q + 1'b1;
      end
      if (found_push != found_pop) begin
        found_count_q <= found_push ? found_count_q + 1'b1 : found_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (found_push) begin
      found_tag_q[found_write_ptr_q]  <= pending_tag_q[LastPending];
      found_slot_q[found_write_ptr_q] <= opbuf_lookup_rsp_i.slot;
      found_read_slot_q[found_write_ptr_q] <= opbuf_lookup_rsp_i.read_slot;
      found_read_shift_q[found_write_ptr_q] <= opbuf_lookup_rsp_i.read_shift;
    end
  end

  assign lookup_opbuf_valid_o = req_valid_q;
  assign lookup_opbuf_req_o = req_q;
  assign lookup_req_valid_o = req_valid_q;
  assign lookup_req_ptr_o = req_tag_q.ptr;

  assign lookup_dispatch_valid_o = (found_count_q != '0);
  assign lookup_dispatch_ptr_o = found_tag_q[found_read_ptr_q].ptr;
  assign lookup_dispatch_sector_o = found_tag_q[found_read_ptr_q].sector;
  assign lookup_dispatch_ref_o.bank = found_tag_q[found_read_ptr_q].bank;
  assign lookup_dispatch_ref_o.slot = found_slot_q[found_read_ptr_q];
  assign lookup_dispatch_ref_o.read_slot = found_read_slot_q[found_read_ptr_q];
  assign lookup_dispatch_ref_o.read_shift = found_read_shift_q[found_read_ptr_q];

endmodule
