module mpim_engine_scoreboard_formal
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned RetireBound = 40,
    parameter int unsigned BaseW = 4,
    parameter int unsigned LengthW = 11,
    localparam int unsigned NumCmds = 4,
    localparam int unsigned CmdW = $clog2(NumCmds),
    localparam int unsigned CountW = CmdW + 1,
    localparam int unsigned PortW = $clog2(NumPorts),
    localparam int unsigned SpanW = BaseW + 1,
    localparam int unsigned TimerW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        desc_valid_i,
    input logic        desc_ready_i,
    input descriptor_t desc_i,

    input logic        [NumPorts-1:0] seq_vp_rec_valid_i,
    input record_req_t                seq_vp_rec_i,
    input logic        [NumPorts-1:0] vp_seq_rec_ready_i,

    input logic       [NumPorts-1:0] fetch_opbuf_link_valid_i,
    input slot_link_t [NumPorts-1:0] fetch_opbuf_link_i,
    input logic       [NumPorts-1:0] opbuf_fetch_link_done_i,
    input logic       [NumPorts-1:0] opbuf_fetch_link_ok_i,

    input vault_ax_t    [NumPorts-1:0] vault_ar_i,
    input logic         [NumPorts-1:0] vault_ar_valid_i,
    input logic         [NumPorts-1:0] vault_ar_ready_i,
    input sector_addr_t [NumPorts-1:0] r_sector_i,
    input logic         [NumPorts-1:0] r_fire_i,
    input logic         [NumPorts-1:0] r_last_fire_i,
    input logic         [NumPorts-1:0] r_err_i,
    input vault_ax_t    [NumPorts-1:0] vault_aw_i,
    input logic         [NumPorts-1:0] vault_aw_valid_i,
    input logic         [NumPorts-1:0] vault_aw_ready_i,
    input vault_b_t     [NumPorts-1:0] vault_b_i,
    input logic         [NumPorts-1:0] vault_b_valid_i,
    input logic         [NumPorts-1:0] vault_b_ready_i
);

  typedef logic [CountW-1:0] count_t;
  typedef logic [CmdW-1:0] cmd_t;
  typedef logic [PortW-1:0] port_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [BaseW-1:0] base_t;
  typedef logic [TimerW-1:0] timer_t;

  localparam int OpA = 0;
  localparam int OpB = 1;

  // descriptors and records
  logic desc_fire;
  logic record_fire;
  count_t desc_count_q;
  count_t record_count_q;
  cmd_t record_cmd;
  record_t record_data;
  span_t desc_sectors;
  base_t desc_a;
  base_t desc_b;
  base_t desc_d;
  logic desc_reads_a;
  logic desc_reads_b;

  assign desc_fire = desc_valid_i && desc_ready_i;
  assign record_fire = (seq_vp_rec_valid_i & vp_seq_rec_ready_i) != '0;
  assign record_cmd = record_count_q[CmdW-1:0];
  assign record_data = record_t'(seq_vp_rec_i.data);
  assign desc_sectors = span_t'((desc_i.length[LengthW-1:0] + LengthW'(SectorBytes - 1)) >> SectorOffW);
  assign desc_a = desc_i.src_a_addr[SectorOffW+:BaseW];
  assign desc_b = desc_i.src_b_addr[SectorOffW+:BaseW];
  assign desc_d = desc_i.dst_addr[SectorOffW+:BaseW];
  assign desc_reads_a = desc_i.opcode != OpFill;
  assign desc_reads_b = op_reads_b_vector(desc_i.opcode, desc_i.b_scalar);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_count_q   <= '0;
      record_count_q <= '0;
    end else begin
      desc_count_q   <= desc_count_q + count_t'(desc_fire);
      record_count_q <= record_count_q + count_t'(record_fire);
    end
  end

  // operand ranges of each command, in sector numbers
  logic [NumCmds-1:0][1:0] reads_q;
  base_t [NumCmds-1:0][1:0] src_q;
  base_t [NumCmds-1:0] dst_q;
  span_t [NumCmds-1:0] sectors_q;
  logic [NumCmds-1:0] accepted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
      src_q <= '0;
      dst_q <= '0;
      sectors_q <= '0;
      accepted_q <= '0;
    end else if (desc_fire) begin
      reads_q[desc_count_q[CmdW-1:0]] <= {desc_reads_b, desc_reads_a};
      src_q[desc_count_q[CmdW-1:0]] <= {desc_b, desc_a};
      dst_q[desc_count_q[CmdW-1:0]] <= desc_d;
      sectors_q[desc_count_q[CmdW-1:0]] <= desc_sectors;
      accepted_q[desc_count_q[CmdW-1:0]] <= 1'b1;
    end
  end

  // a run has four commands. Sources of different operands and destinations of different
  // commands never share a sector, so that every vault access names its command. A source may
  // meet an older or younger destination.
  function automatic logic apart(base_t first, span_t first_len, base_t second, span_t second_len);
    return (first_len == '0) || (second_len == '0) || (span_t'(first) + first_len <= span_t'(second))
        || (span_t'(second) + second_len <= span_t'(first));
  endfunction

  always_comb begin
    if (rst_ni && desc_valid_i) begin
      assume (desc_count_q < count_t'(NumCmds));
      assume (desc_i.length[LengthW-1:0] <= LengthW'(NumPorts * SectorBytes));
      assume (!desc_reads_a || !desc_reads_b || apart(desc_a, desc_sectors, desc_b, desc_sectors));
      for (int cmd = 0; cmd < NumCmds; cmd++) begin
        if (count_t'(cmd) < desc_count_q) begin
          assume (apart(desc_d, desc_sectors, dst_q[cmd], sectors_q[cmd]));
          for (int operand = 0; operand < 2; operand++) begin
            if (reads_q[cmd][operand]) begin
              assume (!desc_reads_a || apart(
                  desc_a, desc_sectors, src_q[cmd][operand], sectors_q[cmd]
              ));
              assume (!desc_reads_b || apart(
                  desc_b, desc_sectors, src_q[cmd][operand], sectors_q[cmd]
              ));
            end
          end
        end
      end
    end
  end

  // descriptor handshake holds
  logic desc_wait_q;
  descriptor_t desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wait_q <= 1'b0;
      desc_q <= '0;
    end else begin
      desc_wait_q <= desc_valid_i && !desc_ready_i;
      desc_q <= desc_i;
    end
  end

  always_comb begin
    if (rst_ni && desc_wait_q) begin
      assume (desc_valid_i && desc_i == desc_q);
    end
  end

  // the one sector of each operand that lies on each port
  logic [NumCmds-1:0][2:0][NumPorts-1:0] expect_valid;
  sector_addr_t [NumCmds-1:0][2:0][NumPorts-1:0] expect_sector;

  always_comb begin
    for (int cmd = 0; cmd < NumCmds; cmd++) begin
      for (int operand = 0; operand < 3; operand++) begin
        base_t base;
        base = (operand == 2) ? dst_q[cmd] : src_q[cmd][operand];
        for (int port = 0; port < NumPorts; port++) begin
          port_t offset;
          offset = port_t'(port_t'(port) - base[PortW-1:0]);
          expect_valid[cmd][operand][port] = accepted_q[cmd] && span_t'(offset) < sectors_q[cmd]
                                           && (operand == 2 || reads_q[cmd][operand]);
          expect_sector[cmd][operand][port] = sector_addr_t'(base) + sector_addr_t'(offset);
        end
      end
    end
  end

  // vault accesses named by command, operand and port
  logic [NumPorts-1:0] ar_fire;
  logic [NumPorts-1:0] aw_fire;
  logic [NumPorts-1:0] b_fire;
  logic [NumPorts-1:0] link_taken;
  logic [NumCmds-1:0][1:0][NumPorts-1:0] ar_hit;
  logic [NumCmds-1:0][1:0][NumPorts-1:0] r_hit;
  logic [NumCmds-1:0][1:0][NumPorts-1:0] link_hit;
  logic [NumCmds-1:0][NumPorts-1:0] aw_hit;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      ar_fire[port] = vault_ar_valid_i[port] && vault_ar_ready_i[port]
                   && vault_ar_i[port].id[VaultIdW-1] == VaultIdEngine;
      aw_fire[port] = vault_aw_valid_i[port] && vault_aw_ready_i[port]
                   && vault_aw_i[port].id == VaultAwIdEngine;
      b_fire[port] = vault_b_valid_i[port] && vault_b_ready_i[port]
                  && vault_b_i[port].id == VaultAwIdEngine;
      link_taken[port] = fetch_opbuf_link_valid_i[port] && opbuf_fetch_link_done_i[port]
                      && opbuf_fetch_link_ok_i[port];
      for (int cmd = 0; cmd < NumCmds; cmd++) begin
        for (int operand = 0; operand < 2; operand++) begin
          ar_hit[cmd][operand][port] = ar_fire[port] && expect_valid[cmd][operand][port]
              && vault_ar_i[port].addr[AddrW-1:SectorOffW] == expect_sector[cmd][operand][port];
          r_hit[cmd][operand][port] = r_fire_i[port] && expect_valid[cmd][operand][port]
              && r_sector_i[port] == expect_sector[cmd][operand][port];
          link_hit[cmd][operand][port] = link_taken[port] && expect_valid[cmd][operand][port]
              && fetch_opbuf_link_i[port].cmd == cmd_idx_t'(cmd)
              && fetch_opbuf_link_i[port].operand == ((operand == OpA) ? OperandA : OperandB);
        end
        aw_hit[cmd][port] = aw_fire[port] && expect_valid[cmd][2][port]
                         && vault_aw_i[port].addr[AddrW-1:SectorOffW] == expect_sector[cmd][2][port];
      end
    end
  end

  // history of every sector
  logic [NumCmds-1:0][1:0][NumPorts-1:0] read_q;
  logic [NumCmds-1:0][1:0][NumPorts-1:0] returned_q;
  logic [NumCmds-1:0][1:0][NumPorts-1:0] linked_q;
  logic [NumCmds-1:0][1:0][NumPorts-1:0] error_q;
  logic [NumCmds-1:0][NumPorts-1:0] written_q;
  logic [NumCmds-1:0][NumPorts-1:0] acked_q;
  logic [NumCmds-1:0] recorded_q;
  logic [NumCmds-1:0] faulted_q;

  // engine writes of one port are answered in order, at most one per command
  cmd_t [NumPorts-1:0][NumCmds-1:0] write_order_q;
  count_t [NumPorts-1:0] write_count_q;
  cmd_t [NumPorts-1:0][NumCmds-1:0] write_order_next;
  count_t [NumPorts-1:0] write_count_next;

  always_comb begin
    write_order_next = write_order_q;
    write_count_next = write_count_q;
    for (int port = 0; port < NumPorts; port++) begin
      if (b_fire[port]) begin
        for (int slot = 0; slot < NumCmds - 1; slot++) begin
          write_order_next[port][slot] = write_order_next[port][slot+1];
        end
        write_count_next[port] = write_count_next[port] - 1'b1;
      end
      for (int cmd = 0; cmd < NumCmds; cmd++) begin
        if (aw_hit[cmd][port]) begin
          write_order_next[port][write_count_next[port][CmdW-1:0]] = cmd_t'(cmd);
          write_count_next[port] = write_count_next[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      returned_q <= '0;
      linked_q <= '0;
      error_q <= '0;
      written_q <= '0;
      acked_q <= '0;
      recorded_q <= '0;
      faulted_q <= '0;
      write_order_q <= '0;
      write_count_q <= '0;
    end else begin
      read_q <= read_q | ar_hit;
      linked_q <= linked_q | link_hit;
      written_q <= written_q | aw_hit;
      write_order_q <= write_order_next;
      write_count_q <= write_count_next;
      for (int port = 0; port < NumPorts; port++) begin
        for (int cmd = 0; cmd < NumCmds; cmd++) begin
          for (int operand = 0; operand < 2; operand++) begin
            if (r_hit[cmd][operand][port] && r_last_fire_i[port]) begin
              returned_q[cmd][operand][port] <= 1'b1;
            end
            if (r_hit[cmd][operand][port] && r_err_i[port]) begin
              error_q[cmd][operand][port] <= 1'b1;
            end
          end
        end
        if (b_fire[port]) begin
          acked_q[write_order_q[port][0]][port] <= 1'b1;
        end
      end
      if (record_fire) begin
        recorded_q[record_cmd] <= 1'b1;
        faulted_q[record_cmd]  <= record_data.status[3];
      end
    end
  end

  // what a record must show about its own command
  logic [1:0][NumPorts-1:0] record_reads_owed;
  logic [1:0][NumPorts-1:0] record_reads_done;
  logic [NumPorts-1:0] record_writes_owed;
  logic [NumPorts-1:0] record_writes_done;
  logic record_written;
  logic record_error;
  logic younger_written;
  logic older_faulted;
  logic first_error_found;
  operand_e first_error_operand;
  sector_addr_t first_error_sector;
  logic [NumPorts-1:0] ar_named;
  logic [NumPorts-1:0] ar_repeat;
  logic [NumPorts-1:0] link_named;
  logic [NumPorts-1:0] link_repeat;
  logic [NumPorts-1:0] aw_named;
  logic [NumPorts-1:0] aw_repeat;
  logic [NumPorts-1:0] aw_after_fault;

  always_comb begin
    for (int operand = 0; operand < 2; operand++) begin
      record_reads_owed[operand] = expect_valid[record_cmd][operand];
      record_reads_done[operand] = (read_q[record_cmd][operand] & returned_q[record_cmd][operand])
                                 | linked_q[record_cmd][operand];
    end
    record_writes_owed = expect_valid[record_cmd][2];
    record_writes_done = written_q[record_cmd] & acked_q[record_cmd];
    record_written = written_q[record_cmd] != '0;
    record_error = error_q[record_cmd] != '0;
    younger_written = 1'b0;
    for (int cmd = 0; cmd < NumCmds; cmd++) begin
      if (cmd_t'(cmd) > record_cmd && written_q[cmd] != '0) begin
        younger_written = 1'b1;
      end
    end

    // lowest offset first, source A before B
    first_error_found   = 1'b0;
    first_error_operand = OperandNone;
    first_error_sector  = '0;
    for (int offset = NumPorts - 1; offset >= 0; offset--) begin
      for (int operand = 1; operand >= 0; operand--) begin
        port_t port;
        port = port_t'(src_q[record_cmd][operand][PortW-1:0] + port_t'(offset));
        if (error_q[record_cmd][operand][port]) begin
          first_error_found   = 1'b1;
          first_error_operand = (operand == OpA) ? OperandA : OperandB;
          first_error_sector  = expect_sector[record_cmd][operand][port];
        end
      end
    end

    for (int port = 0; port < NumPorts; port++) begin
      ar_named[port] = 1'b0;
      ar_repeat[port] = 1'b0;
      link_named[port] = 1'b0;
      link_repeat[port] = 1'b0;
      aw_named[port] = 1'b0;
      aw_repeat[port] = 1'b0;
      aw_after_fault[port] = 1'b0;
      for (int cmd = 0; cmd < NumCmds; cmd++) begin
        for (int operand = 0; operand < 2; operand++) begin
          if (ar_hit[cmd][operand][port]) begin
            ar_named[port] = 1'b1;
            ar_repeat[port] = ar_repeat[port] || read_q[cmd][operand][port]
                           || linked_q[cmd][operand][port];
          end
          if (link_hit[cmd][operand][port]) begin
            link_named[port] = 1'b1;
            link_repeat[port] = link_repeat[port] || read_q[cmd][operand][port]
                             || linked_q[cmd][operand][port];
          end
        end
        if (aw_hit[cmd][port]) begin
          aw_named[port]  = 1'b1;
          aw_repeat[port] = aw_repeat[port] || written_q[cmd][port];
          for (int older = 0; older < cmd; older++) begin
            aw_after_fault[port] = aw_after_fault[port] || faulted_q[older];
          end
        end
      end
    end

    older_faulted = 1'b0;
    for (int cmd = 0; cmd < NumCmds; cmd++) begin
      if (cmd_t'(cmd) < record_cmd && faulted_q[cmd]) begin
        older_faulted = 1'b1;
      end
    end
  end

  // every requested sector is read or linked once, returned, and its destination sector written
  // and acknowledged once before the record
`ifdef MPIM_FORMAL_ONCE
  always_comb begin
    if (rst_ni) begin
      for (int port = 0; port < NumPorts; port++) begin
        assert (!ar_fire[port] || (ar_named[port] && !ar_repeat[port]));
        assert (!link_taken[port] || (link_named[port] && !link_repeat[port]));
        assert (!aw_fire[port] || (aw_named[port] && !aw_repeat[port]));
      end
      if (record_fire && (record_data.status == StatusOk || record_data.status == StatusWriteError)) begin
        assert ((record_reads_done & record_reads_owed) == record_reads_owed);
        assert ((record_writes_done & record_writes_owed) == record_writes_owed);
      end
    end
  end
`endif

  // a read error faults its command and names its first bad sector, and neither the faulting
  // command nor a younger one writes
`ifdef MPIM_FORMAL_FAULT
  always_comb begin
    if (rst_ni) begin
      if (record_fire && record_data.status == StatusReadError) begin
        assert (first_error_found);
        assert (record_data.fault_operand == first_error_operand);
        assert (record_data.fault_addr == {first_error_sector, SectorOffW'(0)});
      end
      if (record_fire) begin
        assert (!record_error || record_data.status == StatusReadError
                || record_data.status == StatusCancelled);
        assert (!record_data.status[3] || (!record_written && !younger_written));
        assert (record_data.status != StatusCancelled || (!record_written && older_faulted));
      end
      for (int port = 0; port < NumPorts; port++) begin
        assert (!aw_after_fault[port]);
      end
    end
  end
`endif

  // the oldest command retires in bounded time while every vault answers in bounded time
  timer_t retire_timer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_timer_q <= '0;
    end else if (record_fire || desc_count_q == record_count_q) begin
      retire_timer_q <= '0;
    end else if (retire_timer_q != '1) begin
      retire_timer_q <= retire_timer_q + 1'b1;
    end
  end

`ifdef MPIM_FORMAL_PROGRESS
  always_comb begin
    if (rst_ni) begin
      assert (retire_timer_q < timer_t'(RetireBound));
    end
  end
`endif

  // a COPY of four sectors, one on every port, completes. The task expects this assertion to
  // fail, and its trace gives the depth that a complete command needs. The run has this one
  // command, so that the search is short.
`ifdef MPIM_FORMAL_REACH
  always_comb begin
    if (rst_ni) begin
      assume (!desc_valid_i || (desc_count_q == '0 && desc_i.opcode == OpCopy
                                && desc_sectors == span_t'(NumPorts) && desc_a == '0
                                && desc_d == base_t'(2 * NumPorts)));
      assert (!(record_fire && record_data.status == StatusOk
                && sectors_q[record_cmd] == span_t'(NumPorts) && reads_q[record_cmd] == 2'b01));
    end
  end
`endif

endmodule
