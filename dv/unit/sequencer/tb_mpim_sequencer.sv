module tb_mpim_sequencer;
  import mpim_pkg::*;

  parameter int unsigned NumPorts = 32;
  parameter int unsigned QueueDepth = 32;
  parameter bit FpEnable = 1'b1;

  localparam int unsigned IdxW = $clog2(QueueDepth);
  localparam int unsigned PtrW = IdxW + 1;
  localparam int unsigned NumGroups = 15;
  localparam int unsigned PhaseTimeout = 200000;

  typedef enum int {
    CheckStatus,
    CheckRecord,
    CheckOrder,
    CheckProducer,
    CheckRing,
    CheckFree,
    CheckRelease,
    CheckComplete,
    CheckCancel,
    CheckHalt,
    CheckEvents,
    CheckProgress,
    CheckSrcWait,
    CheckFlush,
    CheckSrcProducer
  } check_e;

  string group_name[NumGroups] = '{
      "status",
      "record",
      "order",
      "producer",
      "ring",
      "free entries",
      "release",
      "data complete",
      "cancel",
      "halt",
      "events",
      "progress",
      "source wait",
      "flush",
      "src producer"
  };
  int passed[NumGroups];
  int failed[NumGroups];

  task automatic check(check_e group, bit ok, string what);
    if (ok) begin
      passed[group]++;
    end else begin
      failed[group]++;
      if (failed[group] <= 10) begin
        $display("%0t FAIL %s: %s", $time, group_name[group], what);
      end
    end
  endtask

  // dut
  logic clk;
  logic rst_n;
  logic desc_valid;
  descriptor_t desc;
  logic desc_ready;
  region_t [NumRegions-1:0] regions;
  logic [NumCtx-1:0] ctx_enable;
  sector_addr_t ring_base;
  logic [4:0] ring_size_log2;
  logic [31:0] ring_consumer;
  logic halt_clear;
  logic [31:0] ring_producer;
  logic halted;
  logic busy;
  logic unchecked;
  logic [CmdPtrW-1:0] free_entries;
  logic ring_wait;
  logic record_posted;
  logic fault_taken;
  logic cancelled;
  logic write_error;
  cmd_info_t [QueueDepth-1:0] cmd_table;
  cmd_ptr_t head_ptr;
  cmd_ptr_t tail_ptr;
  cmd_ptr_t release_ptr;
  logic [QueueDepth-1:0] data_complete;
  logic [QueueDepth-1:0] src_done;
  read_err_t [QueueDepth-1:0] read_err;
  logic [QueueDepth-1:0] write_done;
  write_err_t [QueueDepth-1:0] write_err;
  logic flags_valid;
  cmd_idx_t flags_cmd;
  fp_flags_t flags;
  logic [NumPorts-1:0] rec_valid;
  record_req_t rec;
  logic [NumPorts-1:0] rec_ready;
  logic [NumPorts-1:0] rec_done_valid;
  record_rsp_t [NumPorts-1:0] rec_done;
  logic [QueueDepth-1:0] src_wait;
  src_producer_t [QueueDepth-1:0][1:0] src_producer;
  logic flush_valid;
  cmd_idx_t flush_cmd;
  cmd_ptr_t lanes_done_ptr;
  logic [QueueDepth-1:0] host_wait;

  mpim_sequencer #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth),
      .FpEnable  (FpEnable)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .host_seq_desc_valid_i(desc_valid),
      .host_seq_desc_i(desc),
      .seq_host_desc_ready_o(desc_ready),
      .host_seq_desc_open_i(1'b0),
      .regs_seq_regions_i(regions),
      .regs_seq_ctx_enable_i(ctx_enable),
      .regs_seq_ring_base_i(ring_base),
      .regs_seq_ring_size_log2_i(ring_size_log2),
      .regs_seq_ring_consumer_i(ring_consumer),
      .regs_seq_halt_clear_i(halt_clear),
      .seq_regs_ring_producer_o(ring_producer),
      .seq_regs_halted_o(halted),
      .seq_regs_busy_o(busy),
      .seq_regs_unchecked_o(unchecked),
      .seq_regs_free_entries_o(free_entries),
      .seq_regs_ring_wait_o(ring_wait),
      .seq_regs_record_posted_o(record_posted),
      .seq_regs_fault_taken_o(fault_taken),
      .seq_regs_cancelled_o(cancelled),
      .seq_regs_write_error_o(write_error),
      .seq_cmd_table_o(cmd_table),
      .seq_head_ptr_o(head_ptr),
      .seq_tail_ptr_o(tail_ptr),
      .seq_release_ptr_o(release_ptr),
      .seq_data_complete_o(data_complete),
      .fetch_seq_src_done_i(src_done),
      .fetch_seq_read_err_i(read_err),
      .wb_seq_write_done_i(write_done),
      .wb_seq_write_err_i(write_err),
      .wb_seq_read_busy_i('0),
      .lanes_seq_flags_valid_i(flags_valid),
      .lanes_seq_flags_cmd_i(flags_cmd),
      .lanes_seq_flags_i(flags),
      .seq_vp_rec_valid_o(rec_valid),
      .seq_vp_rec_o(rec),
      .vp_seq_rec_ready_i(rec_ready),
      .vp_seq_rec_done_valid_i(rec_done_valid),
      .vp_seq_rec_done_i(rec_done),
      .seq_src_wait_o(src_wait),
      .seq_src_producer_o(src_producer),
      .seq_opbuf_flush_valid_o(flush_valid),
      .seq_opbuf_flush_cmd_o(flush_cmd),
      .lanes_seq_done_ptr_i(lanes_done_ptr),
      .host_seq_wait_i(host_wait)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // cycle watchdog: a run takes about 40,000 cycles, so a hang fails here
  localparam int unsigned WatchdogCycles = 4_000_000;

  initial begin
    #(WatchdogCycles * 10);
    $display("watchdog expired after %0d cycles", WatchdogCycles);
    $display("0 passed, 1 failed");
    $finish;
  end

  // reference model of one command
  typedef struct {
    descriptor_t desc;
    bit plan_read_err;
    operand_e read_err_operand;
    int read_err_sector;
    bit plan_write_err;
    int write_err_sector;
    status_e status;
    operand_e fault_operand;
    logic [AddrW-1:0] fault_addr;
    fp_flags_t flags;
    bit written;
    bit may_run;
  } command_t;

  command_t commands[$];
  bit model_cancel;
  bit model_cancel_late;
  int cycle;
  int pushed;
  int accepted;
  int fired;
  int acked_prefix;
  bit acked[int];
  int outstanding;
  int count_posted;
  int count_faults;
  int count_cancelled;
  int count_write_errors;
  int expect_faults;
  int expect_cancelled;
  int expect_write_errors;
  int status_seen[16];
  int partial_region_faults;
  int max_outstanding;

  // knobs of the current phase
  int knob_push_pct;
  int knob_ready_pct;
  int knob_ack_delay;
  int knob_fetch_delay;
  int knob_write_delay;
  int knob_error_pct;
  int knob_consume_pct;
  int knob_write_err_pct;
  int knob_read_err_pct;
  bit knob_err_align;
  bit knob_pushing;
  int knob_host_wait_pct;
  int knob_host_wait_len;
  int knob_lanes_pct;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // operand use and validation, written from the descriptor rules
  function automatic bit is_fp_op(logic [7:0] op);
    return op inside {8'h20, 8'h21, 8'h22, 8'h23};
  endfunction

  function automatic bit is_int_op(logic [7:0] op);
    return op inside {[8'h10 : 8'h1A]};
  endfunction

  function automatic bit uses(descriptor_t d, operand_e operand);
    case (operand)
      OperandA: return d.opcode != OpFill;
      OperandB: return (is_fp_op(d.opcode) || is_int_op(d.opcode)) && !d.b_scalar;
      default:  return 1'b1;
    endcase
  endfunction

  function automatic logic [63:0] operand_addr(descriptor_t d, operand_e operand);
    case (operand)
      OperandA: return d.src_a_addr;
      OperandB: return d.src_b_addr;
      default:  return d.dst_addr;
    endcase
  endfunction

  function automatic bit descriptor_invalid(descriptor_t d);
    logic [7:0] op;
    int unsigned elem;
    op = d.opcode;
    if (!(op inside {8'h01, 8'h02} || is_int_op(op) || is_fp_op(op))) return 1'b1;
    if (op inside {8'h01, 8'h02} && d.etype > 4'h5) return 1'b1;
    if (is_int_op(op) && d.etype > 4'h3) return 1'b1;
    if (is_fp_op(op) && !(d.etype inside {4'h4, 4'h5})) return 1'b1;
    if (op == 8'h1A && d.cond > 3'd5) return 1'b1;
    if (d.b_scalar && op inside {8'h01, 8'h02, 8'h1A, 8'h23}) return 1'b1;
    elem = (d.etype inside {4'h2, 4'h3, 4'h5}) ? 8 : 4;
    if (d.length > 16384 || (d.length % elem) != 0) return 1'b1;
    for (int o = 0; o < 3; o++) begin
      logic [63:0] addr;
      addr = operand_addr(d, operand_e'(o));
      if (uses(d, operand_e'(o)) && (addr[7:0] != 0 || addr[63:40] != 0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int sector_count(descriptor_t d);
    return (int'(d.length) + 255) / 256;
  endfunction

  // region check of one operand, returns 1 when it passes
  function automatic bit region_pass(descriptor_t d, operand_e operand, output longint first_bad);
    longint start;
    longint last;
    bit holds;
    longint reach;
    start = longint'(operand_addr(d, operand) >> 8);
    last  = start + sector_count(d) - 1;
    holds = 1'b0;
    reach = -1;
    for (int r = 0; r < NumRegions; r++) begin
      bit grant;
      grant = regions[r].valid && regions[r].ctx_mask[d.ctx]
           && ((operand == OperandD) ? regions[r].write : regions[r].read);
      if (grant && longint'(regions[r].base) <= start && start <= longint'(regions[r].limit)) begin
        if (last <= longint'(regions[r].limit)) return 1'b1;
        holds = 1'b1;
        if (longint'(regions[r].limit) > reach) reach = longint'(regions[r].limit);
      end
    end
    first_bad = holds ? reach + 1 : start;
    return 1'b0;
  endfunction

  function automatic void model_accept(ref command_t c);
    descriptor_t d;
    d = c.desc;
    c.fault_operand = OperandNone;
    c.fault_addr = '0;
    c.flags = '0;
    c.written = 1'b0;
    c.may_run = model_cancel_late;
    if (model_cancel) begin
      c.status = StatusCancelled;
    end else if (!ctx_enable[d.ctx]) begin
      c.status = StatusContextDisabled;
    end else if (descriptor_invalid(d)) begin
      c.status = StatusInvalid;
    end else if (is_fp_op(d.opcode) && !FpEnable) begin
      c.status = StatusUnsupported;
    end else begin
      c.status = StatusOk;
      if (d.length != 0) begin
        for (int o = 0; o < 3; o++) begin
          longint first_bad;
          if (c.status == StatusOk && uses(
                  d, operand_e'(o)
              ) && !region_pass(
                  d, operand_e'(o), first_bad
              )) begin
            c.status = StatusRegionFault;
            c.fault_operand = operand_e'(o);
            c.fault_addr = AddrW'(first_bad << 8);
          end
        end
      end
    end
    if (c.status == StatusOk && c.plan_read_err) begin
      c.status = StatusReadError;
      c.fault_operand = c.read_err_operand;
      c.fault_addr =
          AddrW'(((operand_addr(d, c.read_err_operand) >> 8) + 64'(c.read_err_sector)) << 8);
    end else if (c.status == StatusOk && c.plan_write_err) begin
      c.status = StatusWriteError;
      c.fault_operand = OperandD;
      c.fault_addr = AddrW'(((d.dst_addr >> 8) + 64'(c.write_err_sector)) << 8);
    end
    if (c.status inside {StatusOk, StatusWriteError, StatusReadError}) begin
      c.may_run = 1'b1;
    end
    if (c.status[3]) begin
      model_cancel = 1'b1;
      model_cancel_late = model_cancel_late || (c.status == StatusReadError);
    end
  endfunction

  // stimulus
  longint region_base[4];

  function automatic logic [63:0] random_operand(int sectors, int error_pct, bit write);
    logic [63:0] addr;
    int r;
    r = rand_range(0, (write && !chance(error_pct / 4)) ? 2 : 3);
    addr = 64'((region_base[r] + longint'(rand_range(0, 300 - sectors))) << 8);
    if (chance(error_pct / 4)) addr = 64'((region_base[r] + 290) << 8);
    if (chance(error_pct / 8)) addr[7:0] = 8'(rand_range(1, 255));
    if (chance(error_pct / 8)) addr[50] = 1'b1;
    if (chance(error_pct / 4)) addr = 64'(longint'(rand_range(0, 9000)) << 8);
    return addr;
  endfunction

  function automatic command_t random_command(int error_pct, int write_err_pct, int read_err_pct);
    command_t c;
    logic [7:0] ops[17] = '{
        8'h01,
        8'h02,
        8'h10,
        8'h11,
        8'h12,
        8'h13,
        8'h14,
        8'h15,
        8'h16,
        8'h17,
        8'h18,
        8'h19,
        8'h1A,
        8'h20,
        8'h21,
        8'h22,
        8'h23
    };
    logic [7:0] op;
    int elem;
    int len;
    c.desc = '0;
    c.plan_read_err = 1'b0;
    c.read_err_operand = OperandA;
    c.read_err_sector = 0;
    c.plan_write_err = 1'b0;
    c.write_err_sector = 0;
    c.status = StatusOk;
    c.fault_operand = OperandNone;
    c.fault_addr = '0;
    c.flags = '0;
    c.written = 1'b0;
    op = ops[rand_range(0, 16)];
    if (chance(error_pct / 4)) op = 8'(rand_range(0, 255));
    c.desc.opcode = opcode_e'(op);
    if (is_fp_op(op)) c.desc.etype = etype_e'(rand_range(4, 5));
    else if (is_int_op(op)) c.desc.etype = etype_e'(rand_range(0, 3));
    else c.desc.etype = etype_e'(rand_range(0, 5));
    if (chance(error_pct / 4)) c.desc.etype = etype_e'(rand_range(0, 15));
    c.desc.cond = cond_e'(rand_range(0, 5));
    if (chance(error_pct / 4)) c.desc.cond = cond_e'(rand_range(0, 7));
    c.desc.b_scalar = (op inside {8'h01, 8'h02, 8'h1A, 8'h23}) ? 1'b0 : logic'(chance(30));
    if (chance(error_pct / 4)) c.desc.b_scalar = 1'b1;
    c.desc.ctx = chance(error_pct / 4) ? ctx_t'(rand_range(0, 15)) : ctx_t'(2 * rand_range(0, 1));
    c.desc.sw_tag = 16'($urandom);
    elem = (c.desc.etype inside {TypeI64, TypeU64, TypeF64}) ? 8 : 4;
    case (rand_range(
        0, 5
    ))
      0: len = 0;
      1: len = 16384;
      2: len = 256 * rand_range(1, 64);
      default: len = elem * rand_range(1, 16384 / elem);
    endcase
    if (chance(error_pct / 4)) len = (chance(50)) ? rand_range(16385, 20000) : len + 4;
    c.desc.length = 32'(len);
    c.desc.src_a_addr = random_operand(64, error_pct, 1'b0);
    c.desc.src_b_addr = random_operand(64, error_pct, 1'b0);
    c.desc.dst_addr = random_operand(64, error_pct, 1'b1);
    c.desc.scalar = {$urandom, $urandom};
    c.desc.reserved_511_384 = {$urandom, $urandom, $urandom, $urandom};
    c.desc.reserved_31_20 = 12'($urandom);
    if (len > 0 && (chance(read_err_pct) || chance(write_err_pct))) begin
      c.plan_read_err = 1'b0;
      if (chance(
              100 * read_err_pct / (read_err_pct + write_err_pct)
          ) && (uses(
              c.desc, OperandA
          ) || uses(
              c.desc, OperandB
          ))) begin
        c.plan_read_err = 1'b1;
        c.read_err_operand = uses(c.desc, OperandA) ? OperandA : OperandB;
        if (uses(c.desc, OperandB) && chance(50)) c.read_err_operand = OperandB;
        c.read_err_sector = rand_range(0, sector_count(c.desc) - 1);
      end else begin
        c.plan_write_err   = 1'b1;
        c.write_err_sector = rand_range(0, sector_count(c.desc) - 1);
      end
    end
    return c;
  endfunction

  task automatic setup_regions();
    regions = '0;
    for (int r = 0; r < 4; r++) begin
      region_base[r] = longint'(r) * 2000 + 16;
    end
    // a region per base, some narrower ones and one without write
    for (int r = 0; r < 4; r++) begin
      int slot;
      slot = rand_range(0, 15) * 4 + r;
      regions[slot].valid = 1'b1;
      regions[slot].read = 1'b1;
      regions[slot].write = (r != 3);
      regions[slot].ctx_mask = (r == 2) ? 16'h0005 : 16'hFFFF;
      regions[slot].base = sector_addr_t'(region_base[r]);
      regions[slot].limit = sector_addr_t'(region_base[r] + 299);
    end
    for (int r = 0; r < 6; r++) begin
      int slot;
      int which;
      slot = rand_range(0, 63);
      if (regions[slot].valid) continue;
      which = rand_range(0, 3);
      regions[slot].valid = 1'b1;
      regions[slot].read = logic'(chance(80));
      regions[slot].write = logic'(chance(80));
      regions[slot].ctx_mask = 16'($urandom);
      regions[slot].base = sector_addr_t'(region_base[which] + rand_range(0, 150));
      regions[slot].limit = sector_addr_t'(region_base[which] + rand_range(150, 400));
    end
  endtask

  // per-entry models of fetch, writeback and lanes
  int entry_seq[QueueDepth];
  bit entry_new[QueueDepth];
  bit entry_ran[QueueDepth];
  int fetch_done_at[QueueDepth];
  int fetch_err_at[QueueDepth];
  bit write_started[QueueDepth];
  int write_done_at[QueueDepth];
  bit flags_sent[QueueDepth];
  int flags_queue[$];
  int tb_tail;
  int tb_head;
  bit flushed[QueueDepth];
  int host_wait_until[QueueDepth];
  int lanes_ptr;
  int count_flushes;
  int count_src_wait_cycles;
  int count_src_wait_entries;
  int count_host_waits;
  int count_drains;

  typedef struct {
    int port;
    int tag;
    int seq;
    int due;
    bit err;
  } ack_t;
  ack_t acks[$];

  function automatic int ptr_dist(int from, int to);
    return (to - from) & (2 * QueueDepth - 1);
  endfunction

  task automatic reset_model();
    commands.delete();
    acks.delete();
    acked.delete();
    flags_queue.delete();
    model_cancel = 1'b0;
    model_cancel_late = 1'b0;
    pushed = 0;
    accepted = 0;
    fired = 0;
    acked_prefix = 0;
    outstanding = 0;
    count_posted = 0;
    count_faults = 0;
    count_cancelled = 0;
    count_write_errors = 0;
    expect_faults = 0;
    expect_cancelled = 0;
    expect_write_errors = 0;
    tb_tail = 0;
    tb_head = 0;
    ring_consumer = '0;
    lanes_ptr = 0;
    host_wait = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      entry_new[e] = 1'b0;
      flushed[e] = 1'b0;
      host_wait_until[e] = 0;
    end
  endtask

  // sector ranges of the model commands
  function automatic bit ranges_meet(logic [63:0] first_addr, int first_sectors,
                                     logic [63:0] second_addr, int second_sectors);
    longint first_start;
    longint second_start;
    if (first_sectors == 0 || second_sectors == 0) return 1'b0;
    first_start  = longint'(first_addr[AddrW-1:8]);
    second_start = longint'(second_addr[AddrW-1:8]);
    return first_start <= second_start + second_sectors - 1
        && second_start <= first_start + first_sectors - 1;
  endfunction

  // sole producers and wait columns, fixed when an entry enters the table
  localparam int unsigned HistoryDepth = 2;

  logic [QueueDepth-1:0] history_complete[HistoryDepth];
  logic [QueueDepth-1:0] history_run[HistoryDepth];
  int history_head[HistoryDepth];
  bit producer_expected[QueueDepth][2];
  bit producer_cleared[QueueDepth][2];
  src_producer_t producer_fields[QueueDepth][2];
  logic [QueueDepth-1:0] wait_columns[QueueDepth];
  int count_producers;
  int count_producer_clears;
  int count_multiple_writers;
  int count_stopped_writers;
  int count_entering_completions;

  task automatic sample_history();
    int slot;
    slot = cycle % HistoryDepth;
    history_complete[slot] = data_complete;
    for (int e = 0; e < QueueDepth; e++) begin
      history_run[slot][e] = cmd_table[e].run;
    end
    history_head[slot] = int'(head_ptr);
  endtask

  function automatic src_producer_t producer_of(descriptor_t producer, descriptor_t reader,
                                                operand_e source, int entry);
    src_producer_t fields;
    longint source_sector;
    longint dst_sector;
    longint a_sector;
    source_sector = longint'(operand_addr(reader, source) >> 8);
    dst_sector = longint'(producer.dst_addr >> 8);
    a_sector = longint'(producer.src_a_addr >> 8);
    fields.valid = 1'b1;
    fields.entry = cmd_idx_t'(entry);
    fields.offset = (SectorIdxW + 2)'(source_sector - dst_sector);
    fields.sectors = SectorCntW'(sector_count(producer));
    fields.whole = SectorCntW'(int'(producer.length) / 256);
    fields.fill = (producer.opcode == OpFill);
    fields.home = fields.fill || ((a_sector - dst_sector) % NumPorts == 0);
    return fields;
  endfunction

  // A writer that is data-complete in the cycle before the reader is first seen never holds
  // it, but if it runs it still counts as a writer, so a live older writer is no sole producer
  // then. An entry that stopped and is data-complete wrote nothing and is left out. The
  // reader's hits are its older entries as they are in that cycle, sampled after the inputs of
  // the cycle were driven.
  task automatic snapshot_entry(int e, int ptr);
    int slot;
    int head_then;
    int older_count;
    descriptor_t reader;
    reader = commands[entry_seq[e]].desc;
    slot = (cycle - 1) % HistoryDepth;
    head_then = history_head[slot];
    older_count = ptr_dist(head_then, ptr);
    wait_columns[e] = '0;
    for (int s = 0; s < 2; s++) begin
      logic [QueueDepth-1:0] columns;
      int hits;
      int only;
      bit only_runs;
      producer_expected[e][s] = 1'b0;
      producer_cleared[e][s] = 1'b0;
      producer_fields[e][s] = '0;
      if (!uses(reader, operand_e'(s))) continue;
      columns = '0;
      hits = 0;
      only = 0;
      only_runs = 1'b0;
      for (int k = 0; k < older_count; k++) begin
        int older;
        descriptor_t writer;
        older = (head_then + k) % QueueDepth;
        writer = commands[entry_seq[older]].desc;
        if (!ranges_meet(
                writer.dst_addr,
                sector_count(writer),
                operand_addr(reader, operand_e'(s)),
                sector_count(reader)
            )) begin
          continue;
        end
        if (history_complete[slot][older]) begin
          if (!history_complete[cycle%HistoryDepth][older]) count_entering_completions++;
          if (!history_run[slot][older]) continue;
          hits++;
          only = older;
          only_runs = 1'b0;
          continue;
        end
        hits++;
        only = older;
        columns[older] = 1'b1;
        only_runs = history_run[slot][older];
      end
      if (hits == 1 && only_runs) begin
        producer_expected[e][s] = 1'b1;
        producer_fields[e][s] = producer_of(
            commands[entry_seq[only]].desc, reader, operand_e'(s), only
        );
        count_producers++;
      end else begin
        wait_columns[e] |= columns;
        if (hits > 1) count_multiple_writers++;
        else if (hits == 1) count_stopped_writers++;
      end
    end
  endtask

  function automatic string producer_text(src_producer_t fields);
    return $sformatf(
        "entry %0d offset %0d sectors %0d whole %0d home %0b fill %0b",
        fields.entry,
        $signed(fields.offset),
        fields.sectors,
        fields.whole,
        fields.home,
        fields.fill
    );
  endfunction

  task automatic clear_producers(int e, logic [QueueDepth-1:0] complete);
    for (int s = 0; s < 2; s++) begin
      if (producer_expected[e][s] && !producer_cleared[e][s]
          && complete[producer_fields[e][s].entry]) begin
        producer_cleared[e][s] = 1'b1;
        count_producer_clears++;
      end
    end
  endtask

  function automatic bit lanes_passed(int head, int e);
    int lanes_dist;
    lanes_dist = ptr_dist(head, lanes_ptr);
    return lanes_dist <= QueueDepth && ((e - head) & (QueueDepth - 1)) < lanes_dist;
  endfunction

  // one cycle of the environment, run at the falling edge
  bit clear_request;
  bit halt_wait;
  int quiet_cycles;

  task automatic step();
    int tail_now;
    int head_now;
    int release_dist;
    logic [NumPorts-1:0] ready_next;
    cycle++;
    tail_now = int'(tail_ptr);
    head_now = int'(head_ptr);

    // new entries
    while (tb_tail != tail_now) begin
      int e;
      e = tb_tail % QueueDepth;
      entry_seq[e] = accepted;
      entry_new[e] = 1'b1;
      entry_ran[e] = cmd_table[e].run;
      write_started[e] = 1'b0;
      flags_sent[e] = 1'b0;
      src_done[e] = 1'b0;
      read_err[e] = '0;
      write_done[e] = 1'b0;
      write_err[e] = '0;
      flushed[e] = 1'b0;
      fetch_err_at[e] = -1;
      snapshot_entry(e, tb_tail);
      if (!cmd_table[e].run || cmd_table[e].len == 0) begin
        fetch_done_at[e] = cycle + rand_range(0, 3);
      end else begin
        fetch_done_at[e] = cycle + rand_range(1, knob_fetch_delay);
        if (commands[accepted].plan_read_err) begin
          fetch_err_at[e] = rand_range(cycle, fetch_done_at[e]);
          // errors of several entries in one cycle
          if (knob_err_align) begin
            fetch_err_at[e] = (fetch_err_at[e] | 63) + 1;
            if (fetch_done_at[e] < fetch_err_at[e]) fetch_done_at[e] = fetch_err_at[e];
          end
        end
      end
      check(CheckStatus,
            commands[accepted].may_run ? (cmd_table[e].run == 1'b1)
                         || (commands[accepted].status == StatusCancelled)
                         : (cmd_table[e].run == 1'b0),
            $sformatf(
            "seq %0d run %0b at accept, model status %s",
            accepted,
            cmd_table[e].run,
            commands[accepted].status.name()
            ));
      check(CheckStatus,
            cmd_table[e].len == commands[accepted].desc.length[LenW-1:0]
            && cmd_table[e].num_sectors == 7'(sector_count(
            commands[accepted].desc
            )) && cmd_table[e].dst == commands[accepted].desc.dst_addr[AddrW-1:8] &&
                cmd_table[e].opcode == commands[accepted].desc.opcode,
            $sformatf("seq %0d table fields", accepted));
      if (cmd_table[e].len != 0) begin
        int last;
        last = int'(commands[accepted].desc.length) -
            256 * (sector_count(commands[accepted].desc) - 1);
        check(CheckStatus, int'(cmd_table[e].last_bytes) == last, $sformatf(
              "seq %0d last bytes %0d", accepted, cmd_table[e].last_bytes));
      end
      accepted++;
      tb_tail = (tb_tail + 1) % (2 * QueueDepth);
    end
    tb_head = head_now;

    // slot flushes, owed once by every entry that ran and was stopped
    if (flush_valid) begin
      int e;
      e = int'(flush_cmd) % QueueDepth;
      count_flushes++;
      check(CheckFlush, entry_new[e] && entry_ran[e] && cmd_table[e].len != 0 && !cmd_table[e].run,
            $sformatf("flush of entry %0d that owes none", e));
      check(CheckFlush, !flushed[e], $sformatf("second flush of seq %0d", entry_seq[e]));
      check(CheckFlush, src_done[e], $sformatf("flush of seq %0d with reads open", entry_seq[e]));
      check(CheckFlush, lanes_passed(head_now, e), $sformatf(
            "flush of seq %0d before the lanes passed it", entry_seq[e]));
      flushed[e] = 1'b1;
    end

    // A wait column falls in the cycle its writer is data-complete, and a producer record one
    // cycle later, because the record is a flop cleared while the producer is data-complete.
    for (int e = 0; e < QueueDepth; e++) begin
      if (!entry_new[e]) continue;
      wait_columns[e] &= ~data_complete;
      clear_producers(e, history_complete[(cycle-1)%HistoryDepth]);
    end
    for (int e = 0; e < QueueDepth; e++) begin
      bit expected;
      if (!entry_new[e] || !cmd_table[e].run) continue;
      for (int s = 0; s < 2; s++) begin
        src_producer_t seen;
        bit live;
        seen = src_producer[e][s];
        live = producer_expected[e][s] && !producer_cleared[e][s];
        check(CheckSrcProducer, seen.valid == live, $sformatf(
              "seq %0d source %0d producer valid %0b, expected %0b",
              entry_seq[e],
              s,
              seen.valid,
              live
              ));
        if (live) begin
          check(CheckSrcProducer, seen == producer_fields[e][s], $sformatf(
                "seq %0d source %0d producer %s, expected %s",
                entry_seq[e],
                s,
                producer_text(seen),
                producer_text(producer_fields[e][s])
                ));
        end
      end
      expected = host_wait[e] || (wait_columns[e] != '0);
      check(CheckSrcWait, src_wait[e] == expected, $sformatf(
            "seq %0d source wait %0b, expected %0b", entry_seq[e], src_wait[e], expected));
      if (src_wait[e]) count_src_wait_cycles++;
      if (src_wait[e] && !host_wait[e] && !src_done[e]) count_src_wait_entries++;
    end

    // free entries and ready
    check(CheckFree, int'(free_entries) == QueueDepth - (pushed - fired), $sformatf(
          "free %0d, expected %0d", free_entries, QueueDepth - (pushed - fired)));
    check(CheckFree, desc_ready == (free_entries != 0), "ready against free entries");
    check(CheckFree, busy == ((pushed != fired) || (count_posted != fired)), "busy");

    // release frontier safety
    release_dist = ptr_dist(head_now, int'(release_ptr));
    check(CheckRelease, release_dist <= ptr_dist(head_now, tail_now), $sformatf(
          "release %0d beyond tail %0d, head %0d", release_ptr, tail_now, head_now));
    for (int k = 0; k < release_dist && k < QueueDepth; k++) begin
      int e;
      int s;
      e = (head_now + k) % QueueDepth;
      s = entry_seq[e];
      check(CheckRelease,
            !(cmd_table[e].run && commands[s].status inside {StatusInvalid, StatusUnsupported,
                                                       StatusRegionFault, StatusReadError}),
            $sformatf("release passed running faulting seq %0d", s));
      if (cmd_table[e].run && cmd_table[e].len != 0) begin
        check(CheckRelease, src_done[e] && !read_err[e].err, $sformatf(
              "release passed seq %0d with reads open", s));
        check(CheckRelease, !host_wait[e], $sformatf(
              "release passed seq %0d with a host wait", s));
      end
      check(CheckRelease, data_complete[e] || !commands[s].status[3], $sformatf(
            "release passed seq %0d, faulting and not drained", s));
    end

    // data completion against what fetch and writeback reported
    for (int e = 0; e < QueueDepth; e++) begin
      if (entry_new[e] && data_complete[e] && entry_ran[e] && cmd_table[e].len != 0) begin
        check(CheckComplete, cmd_table[e].run ? write_done[e] : (src_done[e] && flushed[e]),
              $sformatf("seq %0d data complete early", entry_seq[e]));
      end
    end

    // fetch
    for (int e = 0; e < QueueDepth; e++) begin
      if (!entry_new[e]) continue;
      // a waiting entry issues no read, so its reads and errors move out
      if (src_wait[e] && cmd_table[e].run && !src_done[e]) begin
        fetch_done_at[e]++;
        if (fetch_err_at[e] >= 0 && !read_err[e].err) fetch_err_at[e]++;
      end
      if (fetch_err_at[e] >= 0 && cycle >= fetch_err_at[e] && !read_err[e].err) begin
        read_err[e].err = 1'b1;
        read_err[e].operand = commands[entry_seq[e]].read_err_operand;
        read_err[e].sector = sector_idx_t'(commands[entry_seq[e]].read_err_sector);
      end
      if (cycle >= fetch_done_at[e] && !src_done[e]) begin
        src_done[e] = 1'b1;
        if (cmd_table[e].run && cmd_table[e].len != 0 && is_fp_op(cmd_table[e].opcode)) begin
          flags_queue.push_back(e);
        end else begin
          flags_sent[e] = 1'b1;
        end
      end
    end

    // lanes flags, one entry per cycle
    flags_valid = 1'b0;
    if (flags_queue.size() > 0) begin
      int e;
      fp_flags_t f;
      e = flags_queue.pop_front();
      f = fp_flags_t'($urandom);
      if (cmd_table[e].run) begin
        flags_valid = 1'b1;
        flags_cmd = cmd_idx_t'(e);
        flags = f;
        commands[entry_seq[e]].flags |= f;
      end
      flags_sent[e] = 1'b1;
    end

    // writeback, only for entries older than the release frontier
    for (int k = 0; k < release_dist && k < QueueDepth; k++) begin
      int e;
      e = (head_now + k) % QueueDepth;
      if (cmd_table[e].run && cmd_table[e].len != 0 && !write_started[e] && flags_sent[e]) begin
        write_started[e] = 1'b1;
        commands[entry_seq[e]].written = 1'b1;
        write_done_at[e] = cycle + rand_range(1, knob_write_delay);
      end
    end
    for (int e = 0; e < QueueDepth; e++) begin
      if (!entry_new[e]) continue;
      if (cmd_table[e].len == 0 && cmd_table[e].run) begin
        write_done[e] = 1'b1;
      end
      if (write_started[e] && cycle >= write_done_at[e] && !write_done[e]) begin
        write_done[e] = 1'b1;
        if (commands[entry_seq[e]].plan_write_err) begin
          write_err[e].err = 1'b1;
          write_err[e].sector = sector_idx_t'(commands[entry_seq[e]].write_err_sector);
        end
      end
    end

    // records
    for (int p = 0; p < NumPorts; p++) begin
      ready_next[p] = chance(knob_ready_pct);
    end
    rec_ready = ready_next;
    if ((rec_valid & ready_next) != 0) begin
      record_t r;
      command_t c;
      fp_flags_t flags_expected;
      bit record_err;
      int e;
      int slot;
      logic [AddrW-1:0] addr;
      r = record_t'(rec.data);
      check(CheckOrder, fired < commands.size(), "record without a command");
      c = commands[fired];
      e = head_now % QueueDepth;
      check(CheckOrder, entry_seq[e] == fired, $sformatf("record %0d not from the head", fired));
      check(CheckRecord, r.seq == 32'(fired), $sformatf("seq %0d, expected %0d", r.seq, fired));
      check(CheckRecord, r.sw_tag == c.desc.sw_tag && r.ctx == c.desc.ctx, $sformatf(
            "seq %0d tag or ctx", fired));
      check(CheckRecord, r.status == c.status, $sformatf(
            "seq %0d status %s, expected %s", fired, r.status.name(), c.status.name()));
      check(CheckRecord, r.fault_operand == c.fault_operand && r.fault_addr == c.fault_addr,
            $sformatf(
            "seq %0d fault %s %h, expected %s %h",
            fired,
            r.fault_operand.name(),
            r.fault_addr,
            c.fault_operand.name(),
            c.fault_addr
            ));
      flags_expected = (is_fp_op(c.desc.opcode) && c.status inside {StatusOk, StatusWriteError})
                     ? c.flags : 4'h0;
      check(CheckRecord, r.flags == flags_expected, $sformatf(
            "seq %0d flags %h, expected %h", fired, r.flags, flags_expected));
      check(CheckRecord,
            r.reserved_255_128 == '0 && r.reserved_127_104 == '0 && r.reserved_63_62 == '0,
            "reserved record bits");
      slot = fired & ((1 << ring_size_log2) - 1);
      addr = {ring_base, 8'h00} + AddrW'(slot * 32);
      check(CheckRing, rec.addr == addr, $sformatf(
            "seq %0d address %h, expected %h", fired, rec.addr, addr));
      check(CheckRing, rec_valid == (NumPorts'(1) << (addr[8+:$clog2(NumPorts)])), $sformatf(
            "seq %0d port", fired));
      check(CheckRing, rec.tag == 5'(fired), "record tag");
      check(CheckRing, fired - int'(ring_consumer) < (1 << ring_size_log2), $sformatf(
            "seq %0d issued into a full ring", fired));
      check(CheckRing, outstanding < 32 && fired - int'(ring_producer) < 32, $sformatf(
            "seq %0d issued with %0d records unacknowledged, producer %0d",
            fired,
            outstanding,
            ring_producer
            ));
      if (c.status inside {StatusOk, StatusWriteError}) begin
        check(CheckComplete, write_done[e], $sformatf("seq %0d record before writes", fired));
      end else if (entry_new[e]) begin
        check(CheckComplete,
              !cmd_table[e].run && (src_done[e] || commands[fired].status
                             inside {StatusCancelled, StatusContextDisabled, StatusInvalid,
                                     StatusUnsupported, StatusRegionFault}),
              $sformatf("seq %0d record before reads", fired));
      end
      if (entry_ran[e] && cmd_table[e].len != 0 && !cmd_table[e].run) begin
        check(CheckFlush, flushed[e], $sformatf("seq %0d retired without a flush", fired));
        count_drains++;
      end
      check(CheckCancel, c.status inside {StatusOk, StatusWriteError} || !c.written, $sformatf(
            "seq %0d with status %s was written", fired, c.status.name()));
      status_seen[c.status]++;
      if (c.status == StatusRegionFault && c.fault_addr != AddrW'(operand_addr(
              c.desc, c.fault_operand
          ))) begin
        partial_region_faults++;
      end
      if (c.status[3]) expect_faults++;
      if (c.status == StatusCancelled) expect_cancelled++;
      if (c.status == StatusWriteError) expect_write_errors++;
      record_err = chance(knob_write_err_pct);
      if (record_err) expect_write_errors++;
      acks.push_back('{port: int'($clog2(rec_valid)), tag: int'(rec.tag), seq: fired,
                     due: cycle + rand_range(1, knob_ack_delay), err: record_err});
      entry_new[e] = 1'b0;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      fired++;
    end

    // record acknowledgements, one per port and cycle
    rec_done_valid = '0;
    rec_done = '0;
    for (int i = 0; i < acks.size(); i++) begin
      if (acks[i].due <= cycle && !rec_done_valid[acks[i].port]) begin
        rec_done_valid[acks[i].port] = 1'b1;
        rec_done[acks[i].port].tag = record_tag_t'(acks[i].tag);
        rec_done[acks[i].port].err = acks[i].err;
        acked[acks[i].seq] = 1'b1;
        outstanding--;
        acks.delete(i);
        i--;
      end
    end
    while (acked.exists(
        acked_prefix
    )) begin
      acked.delete(acked_prefix);
      acked_prefix++;
    end
    check(CheckProducer, int'(ring_producer) <= acked_prefix, $sformatf(
          "producer %0d ahead of %0d", ring_producer, acked_prefix));

    // software consumes written records
    if (chance(knob_consume_pct) && ring_consumer < ring_producer) begin
      ring_consumer = ring_consumer + 1;
    end

    // events
    count_posted += int'(record_posted);
    count_faults += int'(fault_taken);
    count_cancelled += int'(cancelled);
    count_write_errors += int'(write_error);

    // halt clear, with the accept pipeline empty
    halt_clear = 1'b0;
    if (clear_request && halted && quiet_cycles > 8) begin
      halt_clear = 1'b1;
      clear_request = 1'b0;
      model_cancel = 1'b0;
      model_cancel_late = 1'b0;
    end else if (clear_request && !model_cancel && quiet_cycles > 8) begin
      halt_clear = 1'b1;
      clear_request = 1'b0;
    end

    // lanes progress
    if (chance(knob_lanes_pct)) begin
      if (ptr_dist(head_now, lanes_ptr) > ptr_dist(head_now, tail_now)) begin
        lanes_ptr = head_now;
      end else if (lanes_ptr != tail_now) begin
        lanes_ptr = (lanes_ptr + 1) % (2 * QueueDepth);
      end
    end
    lanes_done_ptr = cmd_ptr_t'(lanes_ptr);

    // host waits, from the second cycle after the handshake
    for (int e = 0; e < QueueDepth; e++) begin
      host_wait[e] = (cycle < host_wait_until[e]);
    end

    // descriptors
    desc_valid = 1'b0;
    if (knob_pushing && !clear_request && !halt_clear && desc_ready && chance(knob_push_pct)) begin
      command_t c;
      c = random_command(knob_error_pct, knob_write_err_pct, knob_read_err_pct);
      model_accept(c);
      commands.push_back(c);
      if (chance(knob_host_wait_pct)) begin
        host_wait_until[pushed%QueueDepth] = cycle + 1 + rand_range(1, knob_host_wait_len);
        count_host_waits++;
      end
      desc_valid = 1'b1;
      desc = c.desc;
      pushed++;
      quiet_cycles = 0;
    end else begin
      quiet_cycles++;
    end
  endtask

  bit env_active;

  always @(negedge clk) begin
    if (env_active) begin
      step();
      #1;
      sample_history();
    end
  end

  task automatic run_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // waits until every record is acknowledged and the ring is drained
  task automatic drain(string name);
    int waited;
    knob_pushing = 1'b0;
    waited = 0;
    while ((fired != pushed || acked_prefix != fired || int'(ring_producer) != fired
            || count_posted != fired) && waited < PhaseTimeout) begin
      @(negedge clk);
      if (knob_consume_pct == 0 && chance(20) && ring_consumer < ring_producer) begin
        ring_consumer = ring_consumer + 1;
      end
      waited++;
    end
    run_cycles(4);
    check(CheckProgress, waited < PhaseTimeout, $sformatf("%s did not drain", name));
    check(CheckProducer, int'(ring_producer) == fired, $sformatf(
          "%s producer %0d of %0d", name, ring_producer, fired));
    check(CheckEvents, count_posted == fired, $sformatf(
          "%s posted %0d of %0d", name, count_posted, fired));
    check(CheckEvents, count_faults == expect_faults, $sformatf(
          "%s faults %0d, expected %0d", name, count_faults, expect_faults));
    check(CheckEvents, count_cancelled == expect_cancelled, $sformatf(
          "%s cancelled %0d, expected %0d", name, count_cancelled, expect_cancelled));
    check(CheckEvents, count_write_errors == expect_write_errors, $sformatf(
          "%s write errors %0d, expected %0d", name, count_write_errors, expect_write_errors));
    check(CheckHalt, halted == model_cancel, $sformatf(
          "%s halted %0b, expected %0b", name, halted, model_cancel));
    check(CheckFree, int'(free_entries) == QueueDepth && !busy, $sformatf("%s idle", name));
  endtask

  task automatic clear_halt();
    clear_request = 1'b1;
    while (clear_request) run_cycles(1);
    knob_pushing = 1'b0;
    run_cycles(8);
    check(CheckHalt, halted == model_cancel, "halted after clear");
  endtask

  task automatic set_knobs(int push_pct, int ready_pct, int ack_delay, int fetch_delay,
                           int write_delay, int error_pct, int consume_pct);
    knob_push_pct = push_pct;
    knob_ready_pct = ready_pct;
    knob_ack_delay = ack_delay;
    knob_fetch_delay = fetch_delay;
    knob_write_delay = write_delay;
    knob_error_pct = error_pct;
    knob_consume_pct = consume_pct;
    knob_write_err_pct = error_pct;
    knob_read_err_pct = error_pct;
    knob_host_wait_pct = 15;
    knob_host_wait_len = 60;
    knob_lanes_pct = 50;
  endtask

  task automatic apply_reset();
    env_active = 1'b0;
    rst_n = 1'b0;
    desc_valid = 1'b0;
    halt_clear = 1'b0;
    flags_valid = 1'b0;
    lanes_done_ptr = '0;
    rec_done_valid = '0;
    src_done = '0;
    read_err = '0;
    write_done = '0;
    write_err = '0;
    reset_model();
    repeat (3) @(negedge clk);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    env_active = 1'b1;
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);
    cycle = 0;
    env_active = 1'b0;
    knob_err_align = 1'b0;
    clear_request = 1'b0;
    quiet_cycles = 0;
    knob_pushing = 1'b0;
    desc = '0;
    flags_cmd = '0;
    flags = '0;
    rec_ready = '0;
    rec_done = '0;
    ctx_enable = 16'hFFFF;
    ring_base = sector_addr_t'($urandom);
    ring_size_log2 = 5'd4;
    setup_regions();
    rst_n = 1'b0;

    // a command in the first cycle after reset, then clean traffic
    set_knobs(100, 80, 10, 40, 30, 0, 50);
    knob_pushing = 1'b1;
    apply_reset();
    set_knobs(60, 80, 10, 40, 30, 0, 50);
    run_cycles(2000);
    drain("clean");

    // full queue with slow fetch
    set_knobs(100, 90, 5, 400, 50, 0, 80);
    knob_pushing = 1'b1;
    run_cycles(3000);
    drain("full queue");

    // queue entries reused many times over while older writers hold younger readers
    set_knobs(100, 90, 5, 30, 120, 0, 80);
    knob_host_wait_pct = 0;
    knob_pushing = 1'b1;
    run_cycles(4000);
    drain("reuse");

    // long host waits and slow lanes
    set_knobs(70, 80, 10, 40, 30, 0, 50);
    knob_host_wait_pct = 50;
    knob_host_wait_len = 300;
    knob_lanes_pct = 10;
    knob_pushing = 1'b1;
    run_cycles(3000);
    drain("host waits");

    // faults, cancels and halt clears
    for (int round = 0; round < 40; round++) begin
      ctx_enable = 16'($urandom) | 16'h0001;
      set_knobs(40, 70, 30, 60, 40, 20, 60);
      // slow lanes, so that drained entries wait for them
      if (round % 3 == 0) knob_lanes_pct = 2;
      knob_pushing = 1'b1;
      run_cycles(rand_range(50, 400));
      if (chance(50)) begin
        drain($sformatf("faults %0d", round));
      end
      if (model_cancel) begin
        int waited;
        waited = 0;
        while (!halted && waited < PhaseTimeout) begin
          run_cycles(1);
          waited++;
        end
        check(CheckHalt, halted, "fault never taken");
        clear_halt();
      end else begin
        clear_halt();
      end
    end
    drain("faults");

    // read and write errors on otherwise good commands
    for (int round = 0; round < 10; round++) begin
      ctx_enable = 16'hFFFF;
      set_knobs(50, 70, 30, 80, 40, 0, 60);
      knob_write_err_pct = 8;
      knob_read_err_pct = (round % 2 == 0) ? 1 : 0;
      knob_err_align = (round >= 6);
      if (knob_err_align) knob_read_err_pct = 6;
      if (round % 2 == 1) knob_lanes_pct = 2;
      knob_pushing = 1'b1;
      run_cycles(rand_range(300, 1500));
      drain($sformatf("read errors %0d", round));
      if (model_cancel) clear_halt();
    end

    knob_err_align = 1'b0;

    // frequent read errors behind a full queue, so that many running entries are drained
    for (int round = 0; round < 8; round++) begin
      set_knobs(100, 70, 30, 80, 40, 0, 60);
      knob_write_err_pct = 0;
      knob_read_err_pct = 12;
      if (round % 2 == 1) knob_lanes_pct = 2;
      knob_pushing = 1'b1;
      run_cycles(rand_range(300, 1000));
      drain($sformatf("drains %0d", round));
      if (model_cancel) clear_halt();
    end

    // ring full and slow consumer
    ring_size_log2 = 5'd2;
    ctx_enable = 16'hFFFF;
    set_knobs(80, 90, 20, 20, 20, 0, 3);
    knob_pushing = 1'b1;
    run_cycles(1500);
    check(CheckRing, fired > 0, "ring full made no progress");
    drain("ring full");

    // a ring of one record and slow acknowledgements
    ring_size_log2 = 5'd0;
    set_knobs(50, 50, 80, 30, 30, 10, 40);
    knob_pushing = 1'b1;
    run_cycles(1500);
    drain("ring of one");
    if (model_cancel) clear_halt();

    // large ring, many records outstanding
    ring_size_log2 = 5'd16;
    ring_base = sector_addr_t'($urandom);
    set_knobs(100, 95, 200, 5, 5, 0, 100);
    knob_pushing = 1'b1;
    run_cycles(3000);
    drain("outstanding");

    // reset in mid traffic, then more faults
    set_knobs(80, 70, 20, 60, 40, 15, 60);
    knob_pushing = 1'b1;
    run_cycles(rand_range(200, 600));
    set_knobs(100, 70, 20, 60, 40, 15, 60);
    apply_reset();
    ring_size_log2 = 5'd3;
    set_knobs(70, 70, 20, 60, 40, 15, 60);
    knob_pushing = 1'b1;
    run_cycles(2000);
    drain("after reset");
    if (model_cancel) clear_halt();
    drain("end");

    for (int st = 0; st < 16; st++) begin
      if (status_seen[st] != 0) begin
        $display("records with %-22s %0d", status_e'(st), status_seen[st]);
      end
    end
    $display("region faults past the start %0d", partial_region_faults);
    $display("most records outstanding %0d", max_outstanding);
    $display("slot flushes %0d, drained records %0d", count_flushes, count_drains);
    $display("host waits %0d, cycles with a source wait %0d, of them on an older writer %0d",
             count_host_waits, count_src_wait_cycles, count_src_wait_entries);
    $display("sources with a sole producer %0d, cleared %0d, with several writers %0d",
             count_producers, count_producer_clears, count_multiple_writers);
    $display("sources with a sole stopped writer %0d, writers completing as the reader enters %0d",
             count_stopped_writers, count_entering_completions);
    for (int g = 0; g < NumGroups; g++) begin
      $display("%-14s %0d passed, %0d failed", group_name[g], passed[g], failed[g]);
    end
    begin
      int total_passed;
      int total_failed;
      total_passed = 0;
      total_failed = 0;
      for (int g = 0; g < NumGroups; g++) begin
        total_passed += passed[g];
        total_failed += failed[g];
      end
      $display("%0d passed, %0d failed", total_passed, total_failed);
    end
    $finish;
  end

endmodule
