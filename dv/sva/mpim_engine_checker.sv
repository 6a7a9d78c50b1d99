module mpim_engine_checker
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = DefNumPorts,
    parameter int unsigned QueueDepth = DefQueueDepth,
    localparam int unsigned IdxW = $clog2(QueueDepth),
    localparam int unsigned PtrW = IdxW + 1,
    localparam int unsigned PortW = (NumPorts > 1) ? $clog2(NumPorts) : 1,
    localparam int unsigned ReadTags = 1 << EngineTagW,
    localparam int unsigned WriteDepth = 2 * MaxSectors,
    localparam int unsigned WriteCountW = $clog2(WriteDepth + 1),
    localparam int OpA = 0,
    localparam int OpB = 1,
    localparam int OpD = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input cmd_info_t   [QueueDepth-1:0] seq_cmd_table,
    input cmd_ptr_t                     seq_head_ptr,
    input cmd_ptr_t                     seq_tail_ptr,
    input logic        [  NumPorts-1:0] seq_vp_rec_valid,
    input record_req_t                  seq_vp_rec,
    input logic        [  NumPorts-1:0] vp_seq_rec_ready,

    input logic       [NumPorts-1:0] fetch_opbuf_link_valid,
    input slot_link_t [NumPorts-1:0] fetch_opbuf_link,
    input logic       [NumPorts-1:0] opbuf_fetch_link_done,
    input logic       [NumPorts-1:0] opbuf_fetch_link_ok,

    input logic [NumPorts-1:0][VaultIdW-1:0] m_axi_arid,
    input logic [NumPorts-1:0][   AddrW-1:0] m_axi_araddr,
    input logic [NumPorts-1:0]               m_axi_arvalid,
    input logic [NumPorts-1:0]               m_axi_arready,
    input logic [NumPorts-1:0][VaultIdW-1:0] m_axi_rid,
    input logic [NumPorts-1:0][         1:0] m_axi_rresp,
    input logic [NumPorts-1:0]               m_axi_rlast,
    input logic [NumPorts-1:0]               m_axi_rvalid,
    input logic [NumPorts-1:0]               m_axi_rready,
    input logic [NumPorts-1:0][VaultIdW-1:0] m_axi_awid,
    input logic [NumPorts-1:0][   AddrW-1:0] m_axi_awaddr,
    input logic [NumPorts-1:0]               m_axi_awvalid,
    input logic [NumPorts-1:0]               m_axi_awready,
    input logic [NumPorts-1:0][VaultIdW-1:0] m_axi_bid,
    input logic [NumPorts-1:0]               m_axi_bvalid,
    input logic [NumPorts-1:0]               m_axi_bready
);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [PortW-1:0] port_t;
  typedef logic [MaxSectors-1:0] sectors_t;

  typedef struct packed {
    logic found;
    idx_t entry;
    logic [1:0] operand;
    sector_idx_t sector;
  } owner_t;

  // queue view
  ptr_t head;
  ptr_t tail;
  ptr_t tail_q;
  ptr_t visible_count;
  idx_t head_index;
  idx_t entered_index;
  logic [QueueDepth-1:0] visible;
  logic [QueueDepth-1:0] started;
  logic [QueueDepth-1:0] started_q;
  logic [QueueDepth-1:0] running;
  logic [QueueDepth-1:0] stopped;

  assign head = seq_head_ptr[PtrW-1:0];
  assign tail = seq_tail_ptr[PtrW-1:0];
  assign head_index = head[IdxW-1:0];
  assign entered_index = tail_q[IdxW-1:0];
  assign visible_count = ptr_t'(tail - head);

  // the run bit of an entry in its first cycle in the table is its accept-time status
  always_comb begin
    started = started_q;
    if (tail != tail_q) begin
      started[entered_index] = seq_cmd_table[entered_index].run;
    end
    for (int entry = 0; entry < QueueDepth; entry++) begin
      visible[entry] = ptr_t'(idx_t'(idx_t'(entry) - head_index)) < visible_count;
      running[entry] = visible[entry] && seq_cmd_table[entry].run;
      stopped[entry] = visible[entry] && started[entry] && !seq_cmd_table[entry].run;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      started_q <= '0;
    end else begin
      tail_q <= tail;
      started_q <= started;
    end
  end

  // the sector index of an operand at a sector address
  function automatic logic owns(cmd_info_t info, int unsigned operand, sector_addr_t sector,
                                output sector_idx_t index);
    sector_addr_t base;
    sector_addr_t offset;
    logic uses;
    unique case (operand)
      OpA: begin
        base = info.src_a;
        uses = op_reads_a(info.opcode);
      end
      OpB: begin
        base = info.src_b;
        uses = op_reads_b_vector(info.opcode, info.b_scalar);
      end
      default: begin
        base = info.dst;
        uses = 1'b1;
      end
    endcase
    offset = sector - base;
    index  = sector_idx_t'(offset);
    return uses && offset < sector_addr_t'(info.num_sectors);
  endfunction

  // history of every sector of every entry
  logic [QueueDepth-1:0][2:0] expect_ops;
  sectors_t [QueueDepth-1:0][2:0] done_q;
  sectors_t [QueueDepth-1:0][1:0] linked_q;
  sectors_t [QueueDepth-1:0][1:0] returned_q;
  sectors_t [QueueDepth-1:0][1:0] error_q;
  sectors_t [QueueDepth-1:0] acked_q;
  sectors_t [QueueDepth-1:0] owed;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      owed[entry] = sectors_t'((65'(1) << seq_cmd_table[entry].num_sectors) - 1'b1);
      expect_ops[entry][OpA] = seq_cmd_table[entry].run && op_reads_a(seq_cmd_table[entry].opcode);
      expect_ops[entry][OpB] = seq_cmd_table[entry].run &&
          op_reads_b_vector(seq_cmd_table[entry].opcode, seq_cmd_table[entry].b_scalar);
      expect_ops[entry][OpD] = seq_cmd_table[entry].run;
    end
  end

  // An access belongs to the oldest running command that still owes it. A read that no running
  // command owes goes to the oldest stopped one, because a command cancelled or faulted in
  // flight can still have reads on their way from before it stopped. A command that never ran
  // owns nothing.
  function automatic owner_t find_owner(
      sector_addr_t sector, logic write, logic [QueueDepth-1:0] live,
      logic [QueueDepth-1:0] fallback_live, idx_t from, cmd_info_t [QueueDepth-1:0] table_,
      sectors_t [QueueDepth-1:0][2:0] taken);
    owner_t owner;
    owner_t fallback;
    owner = '0;
    fallback = '0;
    for (int age = QueueDepth - 1; age >= 0; age--) begin
      idx_t entry;
      entry = idx_t'(from + idx_t'(age));
      for (int operand = OpD; operand >= OpA; operand--) begin
        sector_idx_t index;
        if ((operand == OpD) == write && (live[entry] || fallback_live[entry]) && owns(
                table_[entry], operand, sector, index
            ) && !taken[entry][operand][index]) begin
          if (live[entry]) begin
            owner = '{found: 1'b1, entry: entry, operand: 2'(operand), sector: index};
          end else begin
            fallback = '{found: 1'b1, entry: entry, operand: 2'(operand), sector: index};
          end
        end
      end
    end
    return owner.found ? owner : fallback;
  endfunction

  logic [NumPorts-1:0] ar_fire;
  logic [NumPorts-1:0] r_fire;
  logic [NumPorts-1:0] aw_fire;
  logic [NumPorts-1:0] b_fire;
  logic [NumPorts-1:0] link_taken;
  owner_t [NumPorts-1:0] ar_owner;
  owner_t [NumPorts-1:0] aw_owner;
  sectors_t [QueueDepth-1:0][2:0] taken;
  logic [NumPorts-1:0] link_repeat;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      taken[entry][OpA] = done_q[entry][OpA] | linked_q[entry][OpA];
      taken[entry][OpB] = done_q[entry][OpB] | linked_q[entry][OpB];
      taken[entry][OpD] = done_q[entry][OpD];
    end
    for (int port = 0; port < NumPorts; port++) begin
      ar_fire[port] = m_axi_arvalid[port] && m_axi_arready[port]
                   && m_axi_arid[port][VaultIdW-1] == VaultIdEngine;
      r_fire[port] = m_axi_rvalid[port] && m_axi_rready[port]
                  && m_axi_rid[port][VaultIdW-1] == VaultIdEngine;
      aw_fire[port] = m_axi_awvalid[port] && m_axi_awready[port]
                   && m_axi_awid[port] == VaultAwIdEngine;
      b_fire[port] = m_axi_bvalid[port] && m_axi_bready[port] && m_axi_bid[port] == VaultAwIdEngine;
      link_taken[port] = fetch_opbuf_link_valid[port] && opbuf_fetch_link_done[port]
                      && opbuf_fetch_link_ok[port];
      ar_owner[port] = find_owner(
        m_axi_araddr[port][AddrW-1:SectorOffW],
        1'b0,
        running,
        stopped,
        head_index,
        seq_cmd_table,
        taken
      );
      aw_owner[port] = find_owner(m_axi_awaddr[port][AddrW-1:SectorOffW], 1'b1, running, '0,
                                  head_index, seq_cmd_table, taken);
    end
  end

  // the sector a link names: its round, and the port's offset from the operand's first port
  idx_t [NumPorts-1:0] link_entry;
  logic [NumPorts-1:0] link_operand;
  sector_idx_t [NumPorts-1:0] link_sector;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      cmd_info_t info;
      sector_addr_t base;
      port_t offset;
      link_entry[port] = idx_t'(fetch_opbuf_link[port].cmd);
      link_operand[port] = fetch_opbuf_link[port].operand == OperandB;
      info = seq_cmd_table[link_entry[port]];
      base = link_operand[port] ? info.src_b : info.src_a;
      offset = port_t'(port_t'(port) - port_t'(base));
      link_sector[port] = sector_idx_t'((int'(fetch_opbuf_link[port].round) * NumPorts)
                                        + int'(offset));
      link_repeat[port] = taken[link_entry[port]][link_operand[port]][link_sector[port]];
    end
  end

  // reads outstanding per tag, writes awaiting their response per port
  owner_t [NumPorts-1:0][ReadTags-1:0] tag_owner_q;
  owner_t [NumPorts-1:0][WriteDepth-1:0] write_owner_q;
  logic [NumPorts-1:0][WriteCountW-1:0] write_count_q;
  owner_t [NumPorts-1:0] r_owner;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      r_owner[port] = tag_owner_q[port][m_axi_rid[port][EngineTagW-1:0]];
    end
  end

  // records
  logic record_fire;
  record_t record_data;
  idx_t record_entry;

  assign record_fire  = (seq_vp_rec_valid & vp_seq_rec_ready) != '0;
  assign record_data  = record_t'(seq_vp_rec.data);
  assign record_entry = head_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      linked_q <= '0;
      returned_q <= '0;
      error_q <= '0;
      acked_q <= '0;
      tag_owner_q <= '0;
      write_owner_q <= '0;
      write_count_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        owner_t [ WriteDepth-1:0] order;
        logic   [WriteCountW-1:0] count;
        if (ar_fire[port]) begin
          tag_owner_q[port][m_axi_arid[port][EngineTagW-1:0]] <= ar_owner[port];
          if (ar_owner[port].found) begin
            done_q[ar_owner[port].entry][ar_owner[port].operand][ar_owner[port].sector] <= 1'b1;
          end
        end
        if (r_fire[port] && r_owner[port].found) begin
          if (m_axi_rresp[port][1]) begin
            error_q[r_owner[port].entry][r_owner[port].operand[0]][r_owner[port].sector] <= 1'b1;
          end
          if (m_axi_rlast[port]) begin
            returned_q[r_owner[port].entry][r_owner[port].operand[0]][r_owner[port].sector] <= 1'b1;
          end
        end
        if (link_taken[port]) begin
          linked_q[link_entry[port]][link_operand[port]][link_sector[port]] <= 1'b1;
        end
        order = write_owner_q[port];
        count = write_count_q[port];
        if (b_fire[port] && count != '0) begin
          if (order[0].found) begin
            acked_q[order[0].entry][order[0].sector] <= 1'b1;
          end
          for (int slot = 0; slot < WriteDepth - 1; slot++) begin
            order[slot] = order[slot+1];
          end
          count = count - 1'b1;
        end
        if (aw_fire[port]) begin
          if (aw_owner[port].found) begin
            done_q[aw_owner[port].entry][OpD][aw_owner[port].sector] <= 1'b1;
          end
          if (count < WriteCountW'(WriteDepth)) begin
            order[count] = aw_owner[port];
            count = count + 1'b1;
          end
        end
        write_owner_q[port] <= order;
        write_count_q[port] <= count;
      end
      // a retired entry starts clean for its next command
      if (record_fire) begin
        done_q[record_entry] <= '0;
        linked_q[record_entry] <= '0;
        returned_q[record_entry] <= '0;
        error_q[record_entry] <= '0;
        acked_q[record_entry] <= '0;
      end
    end
  end

  // what a record must show about its own command
  cmd_info_t record_info;
  logic record_reads_done;
  logic record_writes_done;
  logic record_written;
  logic record_error;
  logic first_error_found;
  operand_e first_error_operand;
  sector_addr_t first_error_sector;

  always_comb begin
    record_info = seq_cmd_table[record_entry];
    record_reads_done = 1'b1;
    for (int operand = OpA; operand <= OpB; operand++) begin
      if (expect_ops[record_entry][operand]) begin
        record_reads_done = record_reads_done
            && (((done_q[record_entry][operand] & returned_q[record_entry][operand])
                 | linked_q[record_entry][operand]) & owed[record_entry]) == owed[record_entry];
      end
    end
    record_writes_done = !expect_ops[record_entry][OpD]
        || ((done_q[record_entry][OpD] & acked_q[record_entry] & owed[record_entry])
            == owed[record_entry]);
    record_written = done_q[record_entry][OpD] != '0;
    record_error = (error_q[record_entry][OpA] | error_q[record_entry][OpB]) != '0;
    first_error_found = 1'b0;
    first_error_operand = OperandNone;
    first_error_sector = '0;
    for (int sector = MaxSectors - 1; sector >= 0; sector--) begin
      if (error_q[record_entry][OpB][sector]) begin
        first_error_found   = 1'b1;
        first_error_operand = OperandB;
        first_error_sector  = record_info.src_b + sector_addr_t'(sector);
      end
      if (error_q[record_entry][OpA][sector]) begin
        first_error_found   = 1'b1;
        first_error_operand = OperandA;
        first_error_sector  = record_info.src_a + sector_addr_t'(sector);
      end
    end
  end

  // every requested sector is read or linked once and returned, and every destination sector
  // is written and acknowledged once, before an executed command's record
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire[port] |-> ar_owner[port].found);
    assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire[port] |-> aw_owner[port].found);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_taken[port] |-> visible[link_entry[port]] && !link_repeat[port]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire && record_data.status inside {StatusOk, StatusWriteError}
    |-> record_reads_done && record_writes_done);

  // a read error faults its command, which names its first bad sector, and neither the faulting
  // command nor a cancelled one writes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire && record_data.status == StatusReadError
    |-> first_error_found && record_data.fault_operand == first_error_operand
        && record_data.fault_addr == {first_error_sector, SectorOffW'(0)});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire && record_error |-> record_data.status inside {StatusReadError, StatusCancelled});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire && (record_data.status[3] || record_data.status == StatusCancelled)
    |-> !record_written);

endmodule

bind mpim_top mpim_engine_checker #(
    .NumPorts  (NumPorts),
    .QueueDepth(QueueDepth)
) u_mpim_engine_checker (.*);
