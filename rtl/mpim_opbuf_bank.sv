module mpim_opbuf_bank
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned SlotReserve = DefSlotReserve,
  localparam int unsigned NumSubBanks = 4,
  localparam int unsigned NumLaneReads = 2 * NumLaneSlices,
  localparam int unsigned NumReadKinds = 3,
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

  // lane reads and result writes that name this bank
  input  logic      [ NumLaneReads-1:0] lane_rd_req_i,
  input  buf_rreq_t [ NumLaneReads-1:0] lane_rd_i,
  output logic      [ NumLaneReads-1:0] lane_rd_grant_o,
  input  logic      [NumLaneSlices-1:0] lane_wr_req_i,
  input  slot_idx_t [NumLaneSlices-1:0] lane_wr_slot_i,
  input  beat_idx_t [NumLaneSlices-1:0] lane_wr_beat_i,
  output logic      [NumLaneSlices-1:0] lane_wr_grant_o,

  // result data of each writer, registered at its grant
  input beat_data_t [NumLaneSlices-1:0] lane_wr_data_i,

  input logic                 result_ready_valid_i,
  input logic [BankSlotW-1:0] result_ready_slot_i,

  // writeback reads that name this bank
  input  logic      [NumPorts-1:0] wb_rd_req_i,
  input  buf_rreq_t [NumPorts-1:0] wb_rd_i,
  output logic      [NumPorts-1:0] wb_rd_grant_o,

  // lane lookups one cycle after their grant, writeback lookups at their grant
  input  logic             [         1:0] lane_lookup_valid_i,
  input  slot_lookup_t     [         1:0] lane_lookup_i,
  output slot_lookup_rsp_t [         1:0] lane_lookup_rsp_o,
  input  logic             [NumPorts-1:0] wb_lookup_req_i,
  input  slot_lookup_t     [NumPorts-1:0] wb_lookup_i,
  output logic             [NumPorts-1:0] wb_lookup_grant_o,
  output slot_lookup_rsp_t                wb_lookup_rsp_o,

  // lane a, lane b and writeback data, three cycles after the grant
  output beat_data_t [NumReadKinds-1:0] rd_data_o
);

  localparam int unsigned RowW = BankSlotW + 1;
  localparam int unsigned SubBankW = $clog2(NumSubBanks);
  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillPtrW = $clog2(FillDepth);
  localparam int unsigned NumLanePorts = 3;

  // lane ports in priority order at a sub-bank
  localparam int unsigned PortWrite = 0;
  localparam int unsigned PortA = 1;
  localparam int unsigned PortB = 2;

  // read kinds of the data outputs
  localparam int unsigned KindA = 0;
  localparam int unsigned KindB = 1;
  localparam int unsigned KindWb = 2;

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

  // one request per lane port
  logic [NumLanePorts-1:0] lane_ok;
  logic [NumLanePorts-1:0][NumLaneSlices-1:0] lane_pick;
  slot_idx_t [NumLanePorts-1:0] lane_slot;
  beat_idx_t [NumLanePorts-1:0] lane_beat;
  logic [NumLanePorts-1:0] lane_release;
  sub_mask_t [NumLanePorts-1:0] lane_sub;
  sub_mask_t [NumLanePorts-1:0] lane_wanted;
  sub_mask_t [NumLanePorts-1:0][NumLaneSlices-1:0] lane_req_sub;

  for (genvar port = 0; port < NumLanePorts; port++) begin : g_lane_port
    logic [NumLaneSlices-1:0] req;

    if (port == PortWrite) begin : g_write
      assign req = lane_wr_req_i;
    end else begin : g_read
      assign req = lane_rd_req_i[(port-PortA)*NumLaneSlices+:NumLaneSlices];
    end

    mpim_opbuf_arb #(
      .NumReq(NumLaneSlices)
    ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req),
      .advance_i(lane_ok[port]),
      .grant_o(lane_pick[port])
    );

    // The mapping follows the port, not a lookup of the slot, because a slot
    // lookup would sit on every ready path. A lane B read always names a slot
    // allocated for operand B, and every other lane or writeback access a slot
    // that is not.
    sub_mask_t [NumLaneSlices-1:0] req_sub;

    assign lane_req_sub[port] = req_sub;

    for (genvar slice = 0; slice < NumLaneSlices; slice++) begin : g_req_sub
      if (port == PortWrite) begin : g_write
        assign req_sub[slice] = sub_mask(lane_wr_beat_i[slice][SubBankW-1:0], 1'b0);
      end else begin : g_read
        localparam int unsigned Reader = (port - PortA) * NumLaneSlices + slice;

        assign req_sub[slice] = sub_mask(lane_rd_i[Reader].beat[SubBankW-1:0], port == PortB);
      end
    end

    always_comb begin
      lane_slot[port] = '0;
      lane_beat[port] = '0;
      lane_release[port] = 1'b0;
      lane_sub[port] = '0;
      for (int unsigned slice = 0; slice < NumLaneSlices; slice++) begin
        if (lane_pick[port][slice]) begin
          lane_sub[port] |= req_sub[slice];
          if (port == PortWrite) begin
            lane_slot[port] |= lane_wr_slot_i[slice];
            lane_beat[port] |= lane_wr_beat_i[slice];
          end else begin
            lane_slot[port] |= lane_rd_i[(port-PortA)*NumLaneSlices+slice].slot;
            lane_beat[port] |= lane_rd_i[(port-PortA)*NumLaneSlices+slice].beat;
            lane_release[port] |= lane_rd_i[(port-PortA)*NumLaneSlices+slice].release_use;
          end
        end
      end
    end

    always_comb begin
      lane_wanted[port] = '0;
      for (int unsigned slice = 0; slice < NumLaneSlices; slice++) begin
        lane_wanted[port] |= req[slice] ? req_sub[slice] : '0;
      end
    end
  end

  // Every lane port gives way to the sub-bank reserved for the writeback
  // (wb_own_q). A lane read also gives way to every sub-bank that a
  // higher-priority lane request names, picked or not. The blocking test then runs beside the
  // arbiters instead of after them, which keeps the grant one gate behind
  // the pick. Two writers or two readers of one kind seldom name one bank in
  // the same cycle, so the lost accesses are rare.
  sub_mask_t wb_own_q;
  logic [NumLanePorts-1:0][NumLaneSlices-1:0] lane_block;
  logic [NumLanePorts-1:0][NumLaneSlices-1:0] lane_grant;

  always_comb begin
    for (int unsigned slice = 0; slice < NumLaneSlices; slice++) begin
      lane_block[PortWrite][slice] = (lane_req_sub[PortWrite][slice] & wb_own_q) != '0;
      lane_block[PortA][slice] = (lane_req_sub[PortA][slice]
                                  & (lane_wanted[PortWrite] | wb_own_q)) != '0;
      lane_block[PortB][slice] = (lane_req_sub[PortB][slice]
                                  & (lane_wanted[PortWrite] | lane_wanted[PortA] | wb_own_q)) != '0;
    end
  end

  for (genvar port = 0; port < NumLanePorts; port++) begin : g_lane_grant
    assign lane_grant[port] = lane_pick[port] & ~lane_block[port];
    assign lane_ok[port] = (lane_grant[port] != '0);
  end

  // sub-banks held by granted lane accesses
  sub_mask_t lane_taken;

  always_comb begin
    lane_taken = '0;
    for (int unsigned port = 0; port < NumLanePorts; port++) begin
      lane_taken |= lane_ok[port] ? lane_sub[port] : '0;
    end
  end

  assign lane_wr_grant_o = lane_grant[PortWrite];
  assign lane_rd_grant_o = {lane_grant[PortB], lane_grant[PortA]};

  // fills after the writeback and the lanes
  logic fill_head_valid;
  slot_fill_t fill_head;
  logic fill_head_kill;
  logic [FillPtrW-1:0] fill_head_index;
  logic fill_valid;
  logic fill_ok;
  sub_mask_t fill_sub;
  logic [FillPtrW-1:0] fill_index_q;
  beat_data_t fill_data;

  assign fill_valid = fill_head_valid && !fill_head_kill;
  assign fill_sub = sub_mask(fill_head.beat[SubBankW-1:0], shift[fill_head.slot[BankSlotW-1:0]]);
  assign fill_ok = fill_valid && ((fill_sub & (lane_taken | wb_own_q)) == '0);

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

  // Writeback ports are granted from a reservation made one cycle earlier,
  // which keeps the 32-way arbiters off the request-to-ready paths. The
  // reservation also registers the sub-bank that the read will name (the
  // next beat's when the reserved port is granted now), and the read owns
  // that sub-bank ahead of the lanes and the fill. Its ready then needs no
  // lane input. It holds one sub-bank for one cycle and moves on with its
  // beats, so a lane access loses single cycles. A request that is withdrawn
  // or names another sub-bank in the grant cycle is not granted, and the
  // reserved sub-bank idles for that cycle.
  logic [NumPorts-1:0] wb_reserve_q;
  logic [NumPorts-1:0] wb_reserve_d;
  sub_mask_t [NumPorts-1:0] wb_port_sub;
  sub_mask_t [NumPorts-1:0] wb_next_sub;
  sub_mask_t wb_own_d;
  logic [NumPorts-1:0] wb_hit;
  logic wb_ok;
  buf_rreq_t wb_sel;
  sub_mask_t wb_sub;

  mpim_opbuf_arb #(
    .NumReq(NumPorts)
  ) u_wb_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(wb_rd_req_i),
    .advance_i(1'b1),
    .grant_o(wb_reserve_d)
  );

  for (genvar port = 0; port < NumPorts; port++) begin : g_wb_port
    logic [SubBankW-1:0] beat_low;

    assign beat_low = wb_rd_i[port].beat[SubBankW-1:0];
    assign wb_port_sub[port] = sub_mask(beat_low, 1'b0);
    assign wb_next_sub[port] = sub_mask(beat_low + SubBankW'(wb_rd_grant_o[port]), 1'b0);
    assign wb_hit[port] = wb_reserve_q[port] && wb_rd_req_i[port]
                       && ((wb_port_sub[port] & wb_own_q) != '0);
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
  assign wb_sub = wb_own_q;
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
      ram_req_d[sub] = 1'b0;
      ram_write_d[sub] = 1'b0;
      ram_fill_d[sub] = 1'b0;
      ram_row_d[sub] = '0;
      access_valid_d[sub] = 1'b0;
      access_release_d[sub] = 1'b0;
      access_slot_d[sub] = '0;
      for (int unsigned port = 0; port < NumLanePorts; port++) begin
        if (lane_ok[port] && lane_sub[port][sub]) begin
          ram_req_d[sub] = 1'b1;
          ram_write_d[sub] = (port == PortWrite);
          ram_row_d[sub] = row_of(lane_slot[port], lane_beat[port]);
          access_valid_d[sub] = 1'b1;
          access_release_d[sub] = lane_release[port];
          access_slot_d[sub] = lane_slot[port];
        end
      end
      if (fill_ok && fill_sub[sub]) begin
        ram_req_d[sub]   = 1'b1;
        ram_write_d[sub] = 1'b1;
        ram_fill_d[sub]  = 1'b1;
        ram_row_d[sub]   = row_of(fill_head.slot, fill_head.beat);
      end
      if (wb_ok && wb_sub[sub]) begin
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
  logic [NumLaneSlices-1:0] writer_q;
  logic fill_event_q;
  logic [BankSlotW-1:0] fill_slot_q;
  logic fill_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= '0;
      access_valid_q <= '0;
      fill_event_q <= 1'b0;
    end else begin
      ram_req_q <= ram_req_d;
      access_valid_q <= access_valid_d;
      fill_event_q <= fill_ok;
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
    end
    if (lane_ok[PortWrite]) begin
      writer_q <= lane_pick[PortWrite];
    end
    if (fill_ok) begin
      fill_index_q <= fill_head_index;
      fill_slot_q  <= fill_head.slot[BankSlotW-1:0];
      fill_last_q  <= fill_head.last;
    end
  end

  // ram access
  beat_data_t writer_data;
  beat_data_t [NumSubBanks-1:0] ram_rdata;

  always_comb begin
    writer_data = '0;
    for (int unsigned slice = 0; slice < NumLaneSlices; slice++) begin
      writer_data |= writer_q[slice] ? lane_wr_data_i[slice] : '0;
    end
  end

  for (genvar sub = 0; sub < NumSubBanks; sub++) begin : g_sub_bank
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

  // read data, sub-bank selected per kind
  logic [NumReadKinds-1:0] kind_grant;
  logic [NumReadKinds-1:0][SubBankW-1:0] kind_sub;
  logic [NumReadKinds-1:0] kind_valid_s1_q;
  logic [NumReadKinds-1:0] kind_valid_s2_q;
  logic [NumReadKinds-1:0][SubBankW-1:0] kind_sub_s1_q;
  logic [NumReadKinds-1:0][SubBankW-1:0] kind_sub_s2_q;
  beat_data_t [NumReadKinds-1:0] rd_data_q;

  assign kind_grant = {wb_ok, lane_ok[PortB], lane_ok[PortA]};
  assign kind_sub[KindA] = sub_of(lane_beat[PortA][SubBankW-1:0], 1'b0);
  assign kind_sub[KindB] = sub_of(lane_beat[PortB][SubBankW-1:0], 1'b1);
  assign kind_sub[KindWb] = sub_of(wb_sel.beat[SubBankW-1:0], 1'b0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_valid_s1_q <= '0;
      kind_valid_s2_q <= '0;
    end else begin
      kind_valid_s1_q <= kind_grant;
      kind_valid_s2_q <= kind_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned kind = 0; kind < NumReadKinds; kind++) begin
      if (kind_grant[kind]) begin
        kind_sub_s1_q[kind] <= kind_sub[kind];
      end
      if (kind_valid_s1_q[kind]) begin
        kind_sub_s2_q[kind] <= kind_sub_s1_q[kind];
      end
      if (kind_valid_s2_q[kind]) begin
        rd_data_q[kind] <= ram_rdata[kind_sub_s2_q[kind]];
      end
    end
  end

  assign rd_data_o = rd_data_q;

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
  slot_lookup_rsp_t [NumReadKinds-1:0] lookup_rsp;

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
                       ^ (^lane_lookup_i[1].bank) ^ (^fill_head.data);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
