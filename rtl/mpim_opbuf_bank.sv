module mpim_opbuf_bank
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned SlotReserve = DefSlotReserve,
  localparam int unsigned NumSubBanks = 4,
  localparam int unsigned NumLaneReads = 2 * NumLaneSlices,
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic        alloc_valid_i,
  input  slot_alloc_t alloc_i,
  output logic        alloc_ready_o,
  output slot_idx_t   alloc_slot_o,

  input  logic       fill_valid_i,
  input  slot_fill_t fill_i,
  output logic       fill_ready_o,

  input  logic                  link_valid_i,
  input  slot_link_t            link_i,
  output logic                  link_done_o,
  output logic                  link_ok_o,
  input  logic [QueueDepth-1:0] data_complete_i,

  input logic     flush_valid_i,
  input cmd_idx_t flush_cmd_i,

  // registered lane requests, each flagged when it names this bank
  input logic      [ NumLaneReads-1:0] lane_rd_hit_i,
  input slot_idx_t [ NumLaneReads-1:0] lane_rd_slot_i,
  input logic      [ NumLaneReads-1:0] lane_rd_release_i,
  input lane_read_key_t [NumLaneReads-1:0] lane_rd_key_i,
  input logic      [NumLaneSlices-1:0] lane_wr_hit_i,
  input slot_idx_t [NumLaneSlices-1:0] lane_wr_slot_i,

  // result data of each writer, one cycle behind its request
  input beat_data_t [NumLaneSlices-1:0] lane_wr_data_i,

  input logic                 result_ready_valid_i,
  input logic [BankSlotW-1:0] result_ready_slot_i,

  // writeback reads that name this bank
  input  logic      [NumPorts-1:0] wb_rd_req_i,
  input  buf_rreq_t [NumPorts-1:0] wb_rd_i,
  output logic      [NumPorts-1:0] wb_rd_grant_o,

  // lane lookups one cycle after their request, writeback lookups at their grant
  input  logic             [         1:0] lane_lookup_valid_i,
  input  slot_lookup_t     [         1:0] lane_lookup_i,
  output slot_lookup_rsp_t [         1:0] lane_lookup_rsp_o,
  input  logic             [NumPorts-1:0] wb_lookup_req_i,
  input  slot_lookup_t     [NumPorts-1:0] wb_lookup_i,
  output logic             [NumPorts-1:0] wb_lookup_grant_o,
  output slot_lookup_rsp_t                wb_lookup_rsp_o,

  // lane data per sub-bank and writeback data, three cycles after the request stage
  output beat_data_t [NumSubBanks-1:0] lane_rd_data_o,
  output beat_data_t                   wb_rd_data_o
);

  localparam int unsigned RowW = BankSlotW + 1;
  localparam int unsigned SubBankW = $clog2(NumSubBanks);
  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillPtrW = $clog2(FillDepth);

  typedef logic [RowW-1:0] row_t;
  typedef logic [NumSubBanks-1:0] sub_mask_t;

  function automatic row_t row_of(slot_idx_t slot, beat_idx_t beat);
    return {slot[BankSlotW-1:0], beat[BeatIdxW-1]};
  endfunction

  // a slot allocated for operand b keeps beat b in sub-bank (b + 2) mod 4
  function automatic logic [SubBankW-1:0] sub_of(logic [SubBankW-1:0] beat_low, logic shift);
    return {beat_low[1] ^ shift, beat_low[0]};
  endfunction

  function automatic sub_mask_t sub_mask(logic [SubBankW-1:0] beat_low, logic shift);
    return sub_mask_t'(1) << sub_of(beat_low, shift);
  endfunction

  logic [SlotsPerBank-1:0] shift;
  logic [SlotsPerBank-1:0] flush_kill;

  // Lane requests are placed by the lanes' issue stage, so at most one of
  // them names a sub-bank in a cycle. Reader k reads beat k, of an a slot
  // or of a b slot, and writer k writes beat k of a result slot.
  //
  // A b reader's data leaves through the output register of sub-bank
  // (k + 2) mod 4 even when it reads a slot without the b mapping (a linked
  // source b), which then sits in sub-bank k mod 4. Such a read is marked
  // crossed, and the issue stage keeps both sub-banks clear for it.
  logic [NumSubBanks-1:0] lane_req;
  logic [NumSubBanks-1:0] lane_write;
  logic [NumSubBanks-1:0] lane_read;
  logic [NumSubBanks-1:0] lane_crossed;
  row_t [NumSubBanks-1:0] lane_row;
  logic [NumSubBanks-1:0] lane_release;
  slot_idx_t [NumSubBanks-1:0] lane_slot;
  logic [NumSubBanks-1:0][NumLaneSlices-1:0] lane_writer;

  always_comb begin
    for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
      lane_read[sub] = 1'b0;
      lane_crossed[sub] = 1'b0;
      lane_write[sub] = 1'b0;
      lane_row[sub] = '0;
      lane_release[sub] = 1'b0;
      lane_slot[sub] = '0;
      lane_writer[sub] = '0;
      for (int unsigned reader = 0; reader < NumLaneReads; reader++) begin
        logic b_reader;
        b_reader = (reader >= NumLaneSlices);
        if (lane_rd_hit_i[reader]
            && (sub_of(SubBankW'(reader), b_reader && lane_rd_key_i[reader].shift)
                == SubBankW'(sub))) begin
          lane_read[sub] = 1'b1;
          lane_crossed[sub] |= b_reader && !lane_rd_key_i[reader].shift;
          lane_row[sub] |= row_of(lane_rd_slot_i[reader], beat_idx_t'(reader % NumLaneSlices));
          lane_release[sub] |= lane_rd_release_i[reader];
          lane_slot[sub] |= lane_rd_slot_i[reader];
        end
      end
      for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
        if (lane_wr_hit_i[writer] && (SubBankW'(writer) == SubBankW'(sub))) begin
          lane_write[sub] = 1'b1;
          lane_writer[sub][writer] = 1'b1;
          lane_row[sub] |= row_of(lane_wr_slot_i[writer], beat_idx_t'(writer));
          lane_slot[sub] |= lane_wr_slot_i[writer];
        end
      end
      lane_req[sub] = lane_read[sub] || lane_write[sub];
    end
  end

  // at most one lane read a cycle gives a use back, slice 7's
  logic lane_key_release;
  lane_read_key_t lane_key;

  always_comb begin
    lane_key_release = 1'b0;
    lane_key = '0;
    for (int unsigned reader = 0; reader < NumLaneReads; reader++) begin
      if (lane_rd_hit_i[reader] && lane_rd_release_i[reader]) begin
        lane_key_release = 1'b1;
        lane_key |= lane_rd_key_i[reader];
      end
    end
  end

  // fills after the lanes
  logic fill_head_valid;
  slot_fill_t fill_head;
  logic fill_head_kill;
  logic [FillPtrW-1:0] fill_head_index;
  logic fill_claim;
  logic fill_ok;
  sub_mask_t fill_sub;
  logic [FillPtrW-1:0] fill_index_q;
  beat_data_t fill_data;

  // The writeback gives way to the claim, which leaves out the flush kill of
  // this cycle. The kill comes from the flush input through the slot map and
  // would otherwise reach the writeback ready.
  assign fill_sub = sub_mask(fill_head.beat[SubBankW-1:0], shift[fill_head.slot[BankSlotW-1:0]]);
  assign fill_claim = fill_head_valid && ((fill_sub & lane_req) == '0);
  assign fill_ok = fill_claim && !fill_head_kill;

  mpim_opbuf_fill_skid #(
    .SlotsPerBank(SlotsPerBank),
    .Depth(FillDepth)
  ) u_fill_skid (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(fill_valid_i),
    .push_i(fill_i),
    .push_ready_o(fill_ready_o),
    .kill_i(flush_kill),
    .head_valid_o(fill_head_valid),
    .head_o(fill_head),
    .head_kill_o(fill_head_kill),
    .head_index_o(fill_head_index),
    .pop_i(fill_ok || fill_head_kill),
    .data_index_i(fill_index_q),
    .data_o(fill_data)
  );

  // Writeback ports are reserved one cycle ahead, which keeps the 32-way
  // arbiter off the request-to-ready path. The reservation registers the
  // sub-bank that the read will name (the next beat's when the reserved port
  // is granted now). The read is granted when it still names that sub-bank
  // and neither a lane access nor the fill claims it. Both are known from
  // registered state, so the ready needs no lane input.
  logic [NumPorts-1:0] wb_reserve_q;
  logic [NumPorts-1:0] wb_reserve_d;
  sub_mask_t [NumPorts-1:0] wb_port_sub;
  sub_mask_t [NumPorts-1:0] wb_next_sub;
  sub_mask_t wb_own_q;
  sub_mask_t wb_own_d;
  sub_mask_t wb_free;
  logic [NumPorts-1:0] wb_hit;
  logic wb_ok;
  buf_rreq_t wb_sel;

  mpim_opbuf_arb #(
    .NumReq(NumPorts)
  ) u_wb_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(wb_rd_req_i),
    .advance_i(1'b1),
    .grant_o(wb_reserve_d)
  );

  assign wb_free = wb_own_q & ~lane_req & ~(fill_claim ? fill_sub : '0);

  for (genvar port = 0; port < NumPorts; port++) begin : g_wb_port
    logic [SubBankW-1:0] beat_low;

    assign beat_low = wb_rd_i[port].beat[SubBankW-1:0];
    assign wb_port_sub[port] = sub_mask(beat_low, 1'b0);
    assign wb_next_sub[port] = sub_mask(beat_low + SubBankW'(wb_rd_grant_o[port]), 1'b0);
    assign wb_hit[port] = wb_reserve_q[port] && wb_rd_req_i[port]
                       && ((wb_port_sub[port] & wb_free) != '0);
  end

  always_comb begin
    wb_own_d = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      wb_own_d |= wb_reserve_d[port] ? wb_next_sub[port] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_reserve_q <= '0;
      wb_own_q <= '0;
    end else begin
      wb_reserve_q <= wb_reserve_d;
      wb_own_q <= wb_own_d;
    end
  end

  always_comb begin
    wb_sel = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      wb_sel |= wb_reserve_q[port] ? wb_rd_i[port] : '0;
    end
  end

  assign wb_ok = (wb_hit != '0);
  assign wb_rd_grant_o = wb_hit;

  // request stage, one access per sub-bank
  logic [NumSubBanks-1:0] ram_req_d;
  logic [NumSubBanks-1:0] ram_write_d;
  logic [NumSubBanks-1:0] ram_fill_d;
  row_t [NumSubBanks-1:0] ram_row_d;
  logic [NumSubBanks-1:0] access_valid_d;
  logic [NumSubBanks-1:0] access_release_d;
  slot_idx_t [NumSubBanks-1:0] access_slot_d;

  always_comb begin
    for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
      ram_req_d[sub] = lane_req[sub];
      ram_write_d[sub] = lane_write[sub];
      ram_fill_d[sub] = 1'b0;
      ram_row_d[sub] = lane_row[sub];
      access_valid_d[sub] = lane_req[sub];
      access_release_d[sub] = lane_release[sub];
      access_slot_d[sub] = lane_slot[sub];
      if (fill_ok && fill_sub[sub]) begin
        ram_req_d[sub]   = 1'b1;
        ram_write_d[sub] = 1'b1;
        ram_fill_d[sub]  = 1'b1;
        ram_row_d[sub]   = row_of(fill_head.slot, fill_head.beat);
      end
      if (wb_ok && wb_own_q[sub]) begin
        ram_req_d[sub] = 1'b1;
        ram_row_d[sub] = row_of(wb_sel.slot, wb_sel.beat);
        access_valid_d[sub] = 1'b1;
        access_release_d[sub] = wb_sel.release_use;
        access_slot_d[sub] = wb_sel.slot;
      end
    end
  end

  logic [NumSubBanks-1:0] ram_req_q;
  logic [NumSubBanks-1:0] ram_write_q;
  logic [NumSubBanks-1:0] ram_fill_q;
  row_t [NumSubBanks-1:0] ram_row_q;
  logic [NumSubBanks-1:0] access_valid_q;
  logic [NumSubBanks-1:0] access_write_q;
  logic [NumSubBanks-1:0] access_release_q;
  logic [NumSubBanks-1:0][BankSlotW-1:0] access_slot_q;
  logic [NumSubBanks-1:0][NumLaneSlices-1:0] writer_q;
  logic fill_event_q;
  logic [BankSlotW-1:0] fill_slot_q;
  logic fill_last_q;
  logic key_release_q;
  lane_read_key_t release_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= '0;
      access_valid_q <= '0;
      fill_event_q <= 1'b0;
      key_release_q <= 1'b0;
    end else begin
      ram_req_q <= ram_req_d;
      access_valid_q <= access_valid_d;
      fill_event_q <= fill_ok;
      key_release_q <= lane_key_release;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_key_release) begin
      release_key_q <= lane_key;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
      if (ram_req_d[sub]) begin
        ram_write_q[sub] <= ram_write_d[sub];
        ram_fill_q[sub] <= ram_fill_d[sub];
        ram_row_q[sub] <= ram_row_d[sub];
        access_write_q[sub] <= ram_write_d[sub] && !ram_fill_d[sub];
        access_release_q[sub] <= access_release_d[sub];
        access_slot_q[sub] <= access_slot_d[sub][BankSlotW-1:0];
      end
      if (lane_write[sub]) begin
        writer_q[sub] <= lane_writer[sub];
      end
    end
    if (fill_ok) begin
      fill_index_q <= fill_head_index;
      fill_slot_q  <= fill_head.slot[BankSlotW-1:0];
      fill_last_q  <= fill_head.last;
    end
  end

  // ram access
  beat_data_t [NumSubBanks-1:0] ram_rdata;

  for (genvar sub = 0; sub < NumSubBanks; sub++) begin : g_sub_bank
    beat_data_t writer_data;

    always_comb begin
      writer_data = '0;
      for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
        writer_data |= writer_q[sub][writer] ? lane_wr_data_i[writer] : '0;
      end
    end

    mpim_ram_1rw #(
      .Depth(2 * SlotsPerBank),
      .Width(VaultDataW)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req_q[sub]),
      .write_i(ram_write_q[sub]),
      .addr_i (ram_row_q[sub]),
      .wdata_i(ram_fill_q[sub] ? fill_data : writer_data),
      .rdata_o(ram_rdata[sub])
    );
  end

  // read data, lane reads per sub-bank, the writeback's sub-bank selected
  logic [NumSubBanks-1:0] lane_read_s1_q;
  logic [NumSubBanks-1:0] lane_read_s2_q;
  logic [NumSubBanks-1:0] lane_crossed_s1_q;
  logic [NumSubBanks-1:0] lane_crossed_s2_q;
  logic wb_valid_s1_q;
  logic wb_valid_s2_q;
  logic [SubBankW-1:0] wb_sub_s1_q;
  logic [SubBankW-1:0] wb_sub_s2_q;
  beat_data_t [NumSubBanks-1:0] lane_data_q;
  beat_data_t wb_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_read_s1_q <= '0;
      lane_read_s2_q <= '0;
      lane_crossed_s1_q <= '0;
      lane_crossed_s2_q <= '0;
      wb_valid_s1_q <= 1'b0;
      wb_valid_s2_q <= 1'b0;
    end else begin
      lane_read_s1_q <= lane_read;
      lane_read_s2_q <= lane_read_s1_q;
      lane_crossed_s1_q <= lane_crossed;
      lane_crossed_s2_q <= lane_crossed_s1_q;
      wb_valid_s1_q <= wb_ok;
      wb_valid_s2_q <= wb_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
      if (lane_read_s2_q[sub] && !lane_crossed_s2_q[sub]) begin
        lane_data_q[sub] <= ram_rdata[sub];
      end else if (lane_crossed_s2_q[sub^2]) begin
        lane_data_q[sub] <= ram_rdata[sub^2];
      end
    end
    if (wb_ok) begin
      wb_sub_s1_q <= sub_of(wb_sel.beat[SubBankW-1:0], 1'b0);
    end
    if (wb_valid_s1_q) begin
      wb_sub_s2_q <= wb_sub_s1_q;
    end
    if (wb_valid_s2_q) begin
      wb_data_q <= ram_rdata[wb_sub_s2_q];
    end
  end

  assign lane_rd_data_o = lane_data_q;
  assign wb_rd_data_o = wb_data_q;

  // writeback lookups, reserved like the reads
  logic [NumPorts-1:0] lookup_reserve_q;
  logic [NumPorts-1:0] lookup_reserve_d;
  logic [NumPorts-1:0] lookup_hit;
  slot_lookup_t lookup_sel;
  logic wb_lookup_valid_q;
  slot_lookup_t wb_lookup_q;

  mpim_opbuf_arb #(
    .NumReq(NumPorts)
  ) u_lookup_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(wb_lookup_req_i),
    .advance_i(1'b1),
    .grant_o(lookup_reserve_d)
  );

  always_comb begin
    lookup_sel = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      lookup_sel |= lookup_reserve_q[port] ? wb_lookup_i[port] : '0;
    end
  end

  assign lookup_hit = lookup_reserve_q & wb_lookup_req_i;
  assign wb_lookup_grant_o = lookup_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_reserve_q  <= '0;
      wb_lookup_valid_q <= 1'b0;
    end else begin
      lookup_reserve_q  <= lookup_reserve_d;
      wb_lookup_valid_q <= (lookup_hit != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_hit != '0) begin
      wb_lookup_q <= lookup_sel;
    end
  end

  // slot table
  slot_alloc_t alloc;
  logic [BankSlotW-1:0] alloc_slot;
  slot_lookup_rsp_t [2:0] lookup_rsp;

  assign alloc = alloc_i;
  assign alloc_slot_o = slot_idx_t'(alloc_slot);
  assign lane_lookup_rsp_o = lookup_rsp[1:0];
  assign wb_lookup_rsp_o = lookup_rsp[2];

  mpim_opbuf_slot_table #(
    .NumPorts(NumPorts),
    .QueueDepth(QueueDepth),
    .SlotsPerBank(SlotsPerBank),
    .SlotReserve(SlotReserve),
    .NumLookups(3)
  ) u_slot_table (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .alloc_valid_i(alloc_valid_i),
    .alloc_i(alloc),
    .alloc_ready_o(alloc_ready_o),
    .alloc_slot_o(alloc_slot),
    .fill_valid_i(fill_event_q),
    .fill_slot_i(fill_slot_q),
    .fill_last_i(fill_last_q),
    .access_valid_i(access_valid_q),
    .access_write_i(access_write_q),
    .access_release_i(access_release_q),
    .access_slot_i(access_slot_q),
    .lane_release_valid_i(key_release_q),
    .lane_release_cmd_i(release_key_q.cmd),
    .lane_release_round_i(release_key_q.round),
    .result_ready_valid_i(result_ready_valid_i),
    .result_ready_slot_i(result_ready_slot_i),
    .link_valid_i(link_valid_i),
    .link_i(link_i),
    .link_done_o(link_done_o),
    .link_ok_o(link_ok_o),
    .data_complete_i(data_complete_i),
    .flush_valid_i(flush_valid_i),
    .flush_cmd_i(flush_cmd_i),
    .flush_kill_o(flush_kill),
    .shift_o(shift),
    .lookup_valid_i({wb_lookup_valid_q, lane_lookup_valid_i}),
    .lookup_cmd_i({wb_lookup_q.cmd, lane_lookup_i[1].cmd, lane_lookup_i[0].cmd}),
    .lookup_operand_i({wb_lookup_q.operand, lane_lookup_i[1].operand, lane_lookup_i[0].operand}),
    .lookup_round_i({wb_lookup_q.round, lane_lookup_i[1].round, lane_lookup_i[0].round}),
    .lookup_rsp_o(lookup_rsp)
  );

  // bank fields are decoded outside, fill data is read by index
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = (^wb_sel.bank) ^ (^wb_lookup_q.bank) ^ (^lane_lookup_i[0].bank)
                       ^ (^lane_lookup_i[1].bank) ^ (^fill_head.data) ^ release_key_q.shift;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
