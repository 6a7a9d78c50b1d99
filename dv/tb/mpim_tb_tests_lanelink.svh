// source links of lane operations and copies, checked by exact vault read counts

// link rule
// A source sector links when its operand meets exactly one older queued writer, that writer
// writes the whole sector, is not data-complete, and holds its result in the buffer, in any
// bank. An operand that meets two or more writers makes the whole command wait. The tests hold
// every writer of a group short of data-complete, give a slot at most LinkUsesPerSlot links,
// below the use limit, and keep every bank below the link cap.
localparam int unsigned LinkUsesPerSlot = 4;
localparam int unsigned LinkCapCount = 32 - 6;
localparam int unsigned LaneLinkHoldCycles = 1000;
localparam int unsigned LaneLinkSectors = NumPorts >= 16 ? 16 : 2 * NumPorts;

typedef struct {
  logic [7:0] opcode;
  logic [31:0] src_a;
  logic [31:0] src_b;
  logic [31:0] dst;
  int unsigned sectors;
  bit partial;
  bit b_scalar;
} chain_cmd_t;

typedef enum int {
  OutcomeRead,
  OutcomeLink,
  OutcomeWait,
  OutcomeMaybe
} chain_outcome_e;

// where a writer's result for one sector index lies while the group is held
typedef struct {
  bit in_buffer;
  bit certain;
  logic [31:0] slot;
  int unsigned banks[$];
} chain_result_t;

// commands of the group, oldest first, and each one's results by sector index
chain_cmd_t chain_cmds[$];
string chain_labels[$];
chain_result_t chain_results[int][int unsigned];
int unsigned chain_link_uses[logic [31:0]];
int unsigned chain_bank_count[NumPorts];

// Each port's walker visits the group in command order, and a sector that waits stops it
// until the release. A later link on that port, or to a result that such a walker had still
// to place, meets a producer that may be data-complete by then, so it may be read once or not
// at all.
bit chain_port_blocked[NumPorts];

// vault reads allowed while the group is held, the fewest and most in all, and each sector's name
int unsigned chain_reads_held[logic [31:0]];
int unsigned chain_reads_min[logic [31:0]];
int unsigned chain_reads_max[logic [31:0]];
string chain_sector_name[logic [31:0]];

function automatic bit chain_reads_a(chain_cmd_t cmd);
  return cmd.opcode != OpFill;
endfunction

function automatic bit chain_reads_b(chain_cmd_t cmd);
  return cmd.opcode != OpFill && cmd.opcode != OpCopy && !cmd.b_scalar;
endfunction

function automatic bit chain_is_lane(chain_cmd_t cmd);
  return cmd.opcode != OpFill && cmd.opcode != OpCopy;
endfunction

function automatic chain_cmd_t chain_decode(logic [511:0] desc);
  chain_cmd_t cmd;
  int unsigned length = desc[95:64];
  cmd.opcode = desc[7:0];
  cmd.b_scalar = desc[15];
  cmd.src_a = desc[167:136];
  cmd.src_b = desc[231:200];
  cmd.dst = desc[295:264];
  cmd.sectors = (length + 255) / 256;
  cmd.partial = length % 256 != 0;
  return cmd;
endfunction

function automatic bit chain_overlaps(logic [31:0] first, int unsigned sectors, chain_cmd_t writer);
  return first < writer.dst + writer.sectors && writer.dst < first + sectors;
endfunction

typedef int chain_index_q[$];

// older writers whose destination meets an operand
function automatic chain_index_q chain_writers(logic [31:0] first, int unsigned sectors);
  chain_index_q writers;
  foreach (chain_cmds[w]) if (chain_overlaps(first, sectors, chain_cmds[w])) writers.push_back(w);
  return writers;
endfunction

// one source sector, before the walker order is applied
function automatic chain_outcome_e chain_sector_outcome(logic [31:0] sector, chain_index_q writers,
                                                       bit whole_wait);
  int w;
  int unsigned j;
  int unsigned whole;
  chain_result_t result;
  if (whole_wait) return OutcomeWait;
  if (writers.size() == 0 || !chain_overlaps(sector, 1, chain_cmds[writers[0]])) return OutcomeRead;
  w = writers[0];
  j = sector - chain_cmds[w].dst;
  whole = chain_cmds[w].sectors - (chain_cmds[w].partial ? 1 : 0);
  if (j >= whole) return OutcomeWait;
  result = chain_results[w][j];

  // a result not yet placed refuses the link, unless the reader's walker only gets there later
  if (!result.in_buffer) return chain_port_blocked[sector%NumPorts] ? OutcomeMaybe : OutcomeWait;
  if (!result.certain || chain_port_blocked[sector%NumPorts]) return OutcomeMaybe;
  return OutcomeLink;
endfunction

function automatic chain_result_t chain_source_result(logic [31:0] sector, chain_index_q writers);
  chain_result_t none;
  if (writers.size() == 0) return none;
  return chain_results[writers[0]][sector-chain_cmds[writers[0]].dst];
endfunction

// predicted outcome of every source sector of cmd; returns 0 when a slot could pass the use
// limit or a bank the link cap, and then changes nothing
function automatic bit chain_predict(chain_cmd_t cmd, string label, bit commit);
  chain_index_q writers[2];
  bit used[2];
  logic [31:0] first[2];
  bit whole_wait;
  bit blocked[NumPorts] = chain_port_blocked;
  int unsigned uses[logic [31:0]] = chain_link_uses;
  int unsigned bank_count[NumPorts] = chain_bank_count;
  logic [31:0] sectors[$];
  chain_outcome_e outcomes[$];
  string names[$];
  chain_result_t results[int unsigned];
  used[0] = chain_reads_a(cmd);
  used[1] = chain_reads_b(cmd);
  first[0] = cmd.src_a;
  first[1] = cmd.src_b;
  foreach (used[operand])
    if (used[operand]) writers[operand] = chain_writers(first[operand], cmd.sectors);
  whole_wait = writers[0].size() > 1 || writers[1].size() > 1;

  // A and B of one sector index are visited together, so a wait of either stops a link of the
  // other on the same port
  for (int unsigned i = 0; i < cmd.sectors; i++) begin
    chain_outcome_e outcome[2];
    logic [31:0] sector[2];
    chain_result_t source[2];
    chain_result_t result;
    int unsigned dst_port = (cmd.dst + i) % NumPorts;
    bit a_port_blocked;
    foreach (used[operand]) begin
      sector[operand] = first[operand] + i;
      if (used[operand]) begin
        outcome[operand] = chain_sector_outcome(sector[operand], writers[operand], whole_wait);
        if (!whole_wait) source[operand] = chain_source_result(sector[operand], writers[operand]);
      end
    end
    a_port_blocked = chain_port_blocked[sector[0]%NumPorts];
    if (used[0] && used[1] && sector[0] % NumPorts == sector[1] % NumPorts) begin
      if (outcome[0] inside {OutcomeWait, OutcomeMaybe} && outcome[1] == OutcomeLink)
        outcome[1] = OutcomeMaybe;
      if (outcome[1] inside {OutcomeWait, OutcomeMaybe} && outcome[0] == OutcomeLink)
        outcome[0] = OutcomeMaybe;
    end

    // uses and bank counts of the sources, a slot for every read and a use for every link
    foreach (used[operand]) begin
      if (!used[operand]) continue;
      if (outcome[operand] != OutcomeLink) bank_count[sector[operand]%NumPorts]++;
      if (outcome[operand] == OutcomeLink || outcome[operand] == OutcomeMaybe) begin
        logic [31:0] slot = source[operand].slot;
        uses[slot] = uses.exists(slot) ? uses[slot] + 1 : 1;
        if (uses[slot] > LinkUsesPerSlot) begin
          chain_port_blocked = blocked;
          return 1'b0;
        end
        foreach (source[operand].banks[k]) bank_count[source[operand].banks[k]]++;
      end
      if (outcome[operand] == OutcomeWait || outcome[operand] == OutcomeMaybe)
        chain_port_blocked[sector[operand]%NumPorts] = 1'b1;
      sectors.push_back(sector[operand]);
      outcomes.push_back(outcome[operand]);
      names.push_back($sformatf("sector %0d of source %s of %s", i, operand == 0 ? "A" : "B", label));
    end

    // where this command's own result for the index lies while the group is held
    result.slot = cmd.dst + i;
    result.in_buffer = 1'b1;
    result.certain = 1'b1;
    if (cmd.opcode == OpFill) begin
      result.certain = !chain_port_blocked[dst_port];
      result.banks.push_back(dst_port);
      bank_count[dst_port]++;
    end else begin
      case (outcome[0])
        OutcomeRead: begin
          result.certain = !a_port_blocked;
          result.banks.push_back(sector[0] % NumPorts);
        end
        OutcomeWait: result.in_buffer = 1'b0;
        default: begin
          result.certain = outcome[0] == OutcomeLink && !chain_port_blocked[dst_port];
          if (cmd.opcode == OpCopy) begin
            result.slot = source[0].slot;
            result.banks = source[0].banks;
            if (outcome[0] == OutcomeMaybe) result.banks.push_back(sector[0] % NumPorts);
          end else begin
            result.banks.push_back(dst_port);
            if (outcome[0] == OutcomeMaybe) result.banks.push_back(sector[0] % NumPorts);
            bank_count[dst_port]++;
          end
        end
      endcase
    end
    results[i] = result;
  end
  foreach (bank_count[bank])
    if (bank_count[bank] >= LinkCapCount) begin
      chain_port_blocked = blocked;
      return 1'b0;
    end
  if (whole_wait) foreach (chain_port_blocked[port]) chain_port_blocked[port] = 1'b1;
  if (!commit) begin
    chain_port_blocked = blocked;
    return 1'b1;
  end

  chain_link_uses = uses;
  chain_bank_count = bank_count;
  foreach (sectors[n]) begin
    logic [31:0] sector = sectors[n];
    int writer = -1;
    foreach (chain_cmds[w]) if (chain_overlaps(sector, 1, chain_cmds[w])) writer = w;
    if (!chain_sector_name.exists(sector)) begin
      if (writer >= 0)
        chain_sector_name[sector] = $sformatf("sector %0d of the destination of %s",
                                              sector - chain_cmds[writer].dst, chain_labels[writer]);
      else chain_sector_name[sector] = names[n];
      chain_reads_held[sector] = 0;
      chain_reads_min[sector] = 0;
      chain_reads_max[sector] = 0;
    end
    if (outcomes[n] == OutcomeRead) chain_reads_held[sector]++;
    if (outcomes[n] == OutcomeRead || outcomes[n] == OutcomeWait) chain_reads_min[sector]++;
    if (outcomes[n] != OutcomeLink) chain_reads_max[sector]++;
  end
  chain_results[chain_cmds.size()] = results;
  chain_cmds.push_back(cmd);
  chain_labels.push_back(label);
  return 1'b1;
endfunction

function automatic void chain_begin();
  chain_cmds.delete();
  chain_labels.delete();
  chain_results.delete();
  chain_link_uses.delete();
  chain_reads_held.delete();
  chain_reads_min.delete();
  chain_reads_max.delete();
  chain_sector_name.delete();
  foreach (chain_port_blocked[port]) chain_port_blocked[port] = 1'b0;
  foreach (chain_bank_count[bank]) chain_bank_count[bank] = 0;
endfunction

// descriptors of a held group go out unpaced, since the group fits the queue
task automatic chain_issue(logic [511:0] desc, string label);
  if (!chain_predict(chain_decode(desc), label, 1'b1))
    tb_error($sformatf("%s could pass the use limit or the link cap, so its reads are not predicted",
                       label));
  if (verbose)
    $display("%0d: %s opcode %02h type %0d length %0d a %h b %h d %h b_scalar %0d", cycle, label,
             desc[7:0], desc[11:8], desc[95:64], desc[167:128], desc[231:192], desc[295:256],
             desc[15]);
  issue(desc, 1'b0);
endtask

function automatic int unsigned chain_check_reads(string round, bit held);
  int unsigned mismatches = 0;
  foreach (chain_reads_max[sector]) begin
    int unsigned seen = engine_reads_of({sector, 8'b0}, 1);
    if (held && seen > chain_reads_held[sector]) begin
      mismatches++;
      tb_error($sformatf("%s: %s read %0d times from the vault while held, expected at most %0d",
                         round, chain_sector_name[sector], seen, chain_reads_held[sector]));
    end
    if (!held && (seen < chain_reads_min[sector] || seen > chain_reads_max[sector])) begin
      mismatches++;
      if (chain_reads_min[sector] == chain_reads_max[sector])
        tb_error($sformatf("%s: %s read %0d times from the vault in all, expected %0d", round,
                           chain_sector_name[sector], seen, chain_reads_min[sector]));
      else
        tb_error($sformatf("%s: %s read %0d times from the vault in all, expected %0d to %0d",
                           round, chain_sector_name[sector], seen, chain_reads_min[sector],
                           chain_reads_max[sector]));
    end
  end
  return mismatches;
endfunction

function automatic int unsigned chain_links();
  int unsigned links = 0;
  foreach (chain_reads_max[sector]) links += chain_reads_max[sector] - chain_reads_min[sector];
  return links;
endfunction

function automatic int unsigned chain_exact_links();
  int unsigned links = 0;
  foreach (chain_link_uses[sector]) links += chain_link_uses[sector];
  return links - chain_links();
endfunction

// the first command's source read is held, which keeps the release frontier at it, so no
// command of the group writes or becomes data-complete while held
task automatic chain_run(string round, logic [31:0] held_sector);
  int unsigned mismatches;
  wait_host_idle();
  repeat (LaneLinkHoldCycles) @(posedge clk_i);
  foreach (chain_cmds[n]) begin
    if (first_write_to({chain_cmds[n].dst, 8'b0}, chain_cmds[n].sectors) != 0)
      tb_error($sformatf("%s: command %0d of the group wrote while its oldest read was held",
                         round, n));
  end
  mismatches = chain_check_reads(round, 1'b1);
  vault_hold_read_sector.delete(held_sector);
  wait_idle();
  mismatches += chain_check_reads(round, 1'b0);
  $display("round %s: %0d commands, %0d sector links predicted, %0d possible, %0d read counts differ",
           round, chain_cmds.size(), chain_exact_links(), chain_links(), mismatches);
  check_records();
  check_image();
endtask

// operands that start on port 0, so every one is congruent with every other
function automatic logic [39:0] lane_link_operand(int unsigned length, bit float_data,
                                                  int unsigned port = 0);
  logic [39:0] addr = alloc_on_port(length, port);
  if (float_data && FpEnable) preload_floats(addr, length, 1'b0);
  else preload_random(addr, sector_bytes(length));
  return addr;
endfunction

function automatic logic [511:0] lane_op(logic [7:0] opcode, logic [3:0] elem_type,
                                         logic [39:0] src_a, logic [39:0] src_b, logic [39:0] dst,
                                         int unsigned length, logic [63:0] scalar = 0,
                                         logic [2:0] cond = 0);
  return make_descriptor(opcode, elem_type, 40'(length), 64'(src_a), 64'(src_b), 64'(dst), scalar,
                         cond);
endfunction

// fp opcodes where the build has them, integer ones otherwise
function automatic logic [7:0] fp_or(logic [7:0] fp_opcode, logic [7:0] int_opcode);
  return FpEnable ? fp_opcode : int_opcode;
endfunction

function automatic logic [3:0] fp_type();
  return FpEnable ? TypeF32 : TypeI32;
endfunction

typedef enum int {
  LaneChain,
  LaneInteger,
  LaneShifted,
  LanePartialB,
  LanePartialA,
  LaneTwoWriters,
  LaneOtherBank,
  LaneRounds
} lane_round_e;

task automatic test_lane_link();
  int unsigned length = 256 * LaneLinkSectors;
  setup();
  for (int round = 0; round < LaneRounds; round++) begin
    lane_round_e kind = lane_round_e'(round);
    logic [39:0] a = lane_link_operand(length, 1'b1, kind == LaneOtherBank ? 1 : 0);
    logic [39:0] b = lane_link_operand(length, 1'b1);
    logic [39:0] c = lane_link_operand(length, 1'b0);
    logic [39:0] d = lane_link_operand(length, 1'b1);
    logic [39:0] g = lane_link_operand(length, 1'b1);
    logic [39:0] e = lane_link_operand(length, 1'b0);
    logic [39:0] f = lane_link_operand(length, 1'b0);
    logic [39:0] h = lane_link_operand(length, 1'b0);
    logic [39:0] x = lane_link_operand(length, 1'b1);
    logic [63:0] scalar = FpEnable ? 64'(32'h3FC0_0000) : random64();
    logic [31:0] held_sector = round % 2 == 0 ? a[39:8] : b[39:8] + LaneLinkSectors - 1;
    wait_idle();
    clear_order_monitors();
    chain_begin();
    vault_hold_read_sector[held_sector] = 1'b1;

    case (kind)
      // c = a + b, e = c + d, f = g * c, h = e * s + f
      LaneChain: begin
        chain_issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), a, b, c, length), "c");
        chain_issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), c, d, e, length), "e");
        chain_issue(lane_op(fp_or(OpFmul, OpSub), fp_type(), g, c, f, length), "f");
        if (FpEnable) chain_issue(lane_op(OpFma, TypeF32, e, f, h, length, scalar), "h");
        else chain_issue(lane_op(OpXor, TypeU32, e, f, h, length), "h");
      end

      // compare and select, integer ops, and both sources on one producer
      LaneInteger: begin
        chain_issue(lane_op(OpXor, TypeU32, a, b, c, length), "c");
        chain_issue(lane_op(OpCmpsel, TypeI32, c, d, e, length, scalar, 3'd2), "e");
        chain_issue(lane_op(OpSub, TypeI64, g, c, f, length), "f");
        chain_issue(lane_op(OpMin, TypeU32, c, c, h, length), "h");
      end

      // readers at a sector offset, and a copy of a lane result
      LaneShifted: begin
        chain_issue(lane_op(OpAdd, TypeI32, a, b, c, length), "c");
        chain_issue(lane_op(OpAdd, TypeU64, c + 40'(3 * 256), d, e, length - 3 * 256), "e");
        chain_issue(lane_op(OpSra, TypeI32, g, c + 40'(2 * 256), f, length - 2 * 256), "f");
        chain_issue(copy_descriptor(c, h, length), "h");
      end

      // the producer's partial last sector is read after it is data-complete; the reader of
      // the whole range comes last, because its wait stops the walker of that sector's port
      LanePartialB: begin
        chain_issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), a, b, c, length - 128), "c");
        chain_issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), c, d, e, length - 256), "e");
        chain_issue(lane_op(fp_or(OpFmul, OpSub), fp_type(), g, c, f, length), "f");
      end
      LanePartialA: begin
        chain_issue(lane_op(OpSub, TypeI32, a, b, c, length - 4), "c");
        chain_issue(copy_descriptor(c, h, length - 256), "h");
        chain_issue(lane_op(OpMax, TypeU32, c, d, e, length), "e");
      end

      // c has two queued writers, so each reader waits whole
      LaneTwoWriters: begin
        chain_issue(lane_op(OpAdd, TypeI32, a, b, c, length), "c");
        chain_issue(lane_op(OpXor, TypeU32, x, d, c, length / 2), "c2");
        chain_issue(lane_op(OpAdd, TypeI32, c, g, e, length), "e");
        chain_issue(copy_descriptor(c, f, length), "f");
      end

      // a is not congruent with c, so c's result lies in other banks
      LaneOtherBank: begin
        chain_issue(lane_op(OpAdd, TypeI32, a, b, c, length), "c");
        chain_issue(lane_op(OpAdd, TypeI32, c, d, e, length), "e");
        chain_issue(lane_op(OpOr, TypeU32, g, c, f, length), "f");
        chain_issue(copy_descriptor(c, h, length), "h");
      end
      default: ;
    endcase
    chain_run(kind.name(), held_sector);
  end
endtask

// a read error on a producer's source after lane operations linked to its result
localparam int unsigned LaneErrorHoldCycles = 2000;

task automatic test_lane_link_error();
  int unsigned ranges[3][2] = '{'{1, 4}, '{20, 80}, '{100, 250}};
  int unsigned length = 256 * LaneLinkSectors;
  logic [39:0] a = lane_link_operand(length, 1'b1);
  logic [39:0] b = lane_link_operand(length, 1'b1);
  logic [39:0] c = lane_link_operand(length, 1'b0);
  logic [39:0] d = lane_link_operand(length, 1'b1);
  logic [39:0] g = lane_link_operand(length, 1'b1);
  logic [39:0] e = lane_link_operand(length, 1'b0);
  logic [39:0] f = lane_link_operand(length, 1'b0);
  logic [39:0] h = lane_link_operand(length, 1'b0);
  logic [39:0] x = lane_link_operand(length, 1'b0);
  logic [39:0] y = lane_link_operand(length, 1'b0);
  logic [31:0] bad_a = a[39:8] + 1;
  logic [31:0] bad_b = b[39:8] + LaneLinkSectors / 2 + 1;
  logic [255:0] first_records[int unsigned];
  logic [255:0] first_image[logic [34:0]];
  logic [255:0] start_image[logic [34:0]];
  bit start_touched[logic [34:0]];
  logic [15:0] first_tag;
  setup();
  inject_error(bad_a, 1'b0);
  inject_error(bad_b, 1'b0);
  wait_idle();
  start_image = image;
  start_touched = touched;
  first_tag = next_tag;

  foreach (ranges[round]) begin
    int unsigned reads_held;
    vault_latency_min = ranges[round][0];
    vault_latency_max = ranges[round][1];
    if (round > 0) begin
      consumer_enable = 1'b0;
      repeat (2 * consumer_period) @(posedge clk_i);
      image = start_image;
      touched = start_touched;
      reset_block();
      consumer_enable = 1'b1;
      setup();
    end
    clear_order_monitors();

    // the error sectors are held until the readers had time to link
    next_tag = first_tag;
    vault_hold_read_sector[bad_a] = 1'b1;
    vault_hold_read_sector[bad_b] = 1'b1;
    issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), a, b, c, length), 1'b0);
    issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), c, d, e, length), 1'b0);
    issue(lane_op(fp_or(OpFmul, OpSub), fp_type(), g, c, f, length), 1'b0);
    issue(lane_op(OpCmpsel, TypeI32, c, c, h, length, 0, 3'd3), 1'b0);
    wait_host_idle();
    repeat (LaneErrorHoldCycles) @(posedge clk_i);
    reads_held = engine_reads_of(c, LaneLinkSectors);
    vault_hold_read_sector.delete(bad_a);
    vault_hold_read_sector.delete(bad_b);
    wait_halted();
    issue(copy_descriptor(d, x, length));
    clear_fault();
    issue(copy_descriptor(c, y, length));
    wait_idle();

    if (reads_held != 0)
      tb_error($sformatf("latency %0d to %0d: %0d reads of the producer's destination before it faulted",
                         ranges[round][0], ranges[round][1], reads_held));
    if (first_write_to(c, LaneLinkSectors) != 0 || first_write_to(e, LaneLinkSectors) != 0 ||
        first_write_to(f, LaneLinkSectors) != 0 || first_write_to(h, LaneLinkSectors) != 0 ||
        first_write_to(x, LaneLinkSectors) != 0)
      tb_error("a faulting or cancelled command wrote to the vault");
    $display("latency %0d to %0d: %0d reads of the producer's destination in all",
             ranges[round][0], ranges[round][1], engine_reads_of(c, LaneLinkSectors));
    check_records();
    check_image();
    if (round == 0) begin
      first_records = records_seen;
      foreach (image[beat]) if (!unchecked({beat, 5'b0})) first_image[beat] = image[beat];
    end else begin
      foreach (first_records[n])
      if (!records_seen.exists(n) || records_seen[n] !== first_records[n])
        tb_error($sformatf("latency range %0d: record %0d differs from the first range", round, n));
      foreach (first_image[beat])
      if (image[beat] !== first_image[beat])
        tb_error($sformatf("latency range %0d: memory %h differs from the first range", round,
                           {beat, 5'b0}));
    end
  end
endtask

// acknowledged engine writes by sector; B of AWID 0 returns in AW order on each port
logic [31:0] stale_write_sectors[NumPorts][$];
int unsigned stale_write_acks[logic [31:0]];

always @(posedge clk_i) begin
  if (!rst_ni) begin
    foreach (stale_write_sectors[port]) stale_write_sectors[port].delete();
  end else begin
    for (int port = 0; port < NumPorts; port++) begin
      if (m_axi_bvalid[port] && m_axi_bready[port] && m_axi_bid[port] == 6'h00 &&
          stale_write_sectors[port].size() > 0) begin
        automatic logic [31:0] sector = stale_write_sectors[port].pop_front();
        stale_write_acks[sector] = stale_write_acks.exists(sector) ? stale_write_acks[sector] + 1 : 1;
      end
      if (m_axi_awvalid[port] && m_axi_awready[port] && m_axi_awid[port] == 6'h00)
        stale_write_sectors[port].push_back(m_axi_awaddr[port][39:8]);
    end
  end
end

function automatic int unsigned write_acks_of(logic [31:0] sector);
  return stale_write_acks.exists(sector) ? stale_write_acks[sector] : 0;
endfunction

// w1 writes s and a sector on the held port, z copies s by link into the held port, w2 writes
// s and completes, then y reads s while w1 is still live and must see w2's data
localparam int unsigned StaleWaitCycles = 5000;
localparam int unsigned StaleHoldCycles = 1500;

task automatic test_link_stale_producer();
  int unsigned held_port = 1;
  setup();
  for (int round = 0; round < 4; round++) begin
    bit lane_reader = round % 2 == 1;
    bit fill_writer = round < 2;
    logic [39:0] a = lane_link_operand(512, 1'b1);
    logic [39:0] b = lane_link_operand(512, 1'b1);
    logic [39:0] c = lane_link_operand(512, 1'b0);
    logic [39:0] z = lane_link_operand(256, 1'b0, held_port);
    logic [39:0] x = lane_link_operand(256, 1'b1);
    logic [39:0] g = lane_link_operand(256, 1'b1);
    logic [39:0] y = lane_link_operand(256, 1'b0, 2 % NumPorts);
    logic [31:0] s = c[39:8];
    int unsigned acks_before;
    int unsigned waited = 0;
    int unsigned reads_of_s;
    wait_idle();
    clear_order_monitors();
    acks_before = write_acks_of(s);

    vault_hold_wready[held_port] = 1'b1;
    if (round < 2) issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), a, b, c, 512), 1'b0);
    else issue(copy_descriptor(a, c, 512), 1'b0);
    issue(copy_descriptor(c, z, 256), 1'b0);
    if (fill_writer) issue(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(c), random64()), 1'b0);
    else issue(copy_descriptor(x, c, 256), 1'b0);

    // w2 is data-complete once both writes of s are acknowledged
    while (write_acks_of(s) < acks_before + 2 && waited < StaleWaitCycles) begin
      @(posedge clk_i);
      waited++;
    end
    if (write_acks_of(s) < acks_before + 2)
      tb_error($sformatf("round %0d: the younger writer of s did not complete in %0d cycles while the older one was held",
                         round, StaleWaitCycles));
    clear_order_monitors();
    if (lane_reader) issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), c, g, y, 256), 1'b0);
    else issue(copy_descriptor(c, y, 256), 1'b0);
    wait_host_idle();
    repeat (StaleHoldCycles) @(posedge clk_i);
    reads_of_s = engine_reads_of(c, 1);
    vault_hold_wready[held_port] = 1'b0;
    wait_idle();
    $display("round %0d: %s reader of s, %0d vault reads of s while the older writer was held, %0d in all",
             round, lane_reader ? "lane" : "copy", reads_of_s, engine_reads_of(c, 1));
    check_records();
    check_image();
  end
endtask

// random dependent chains, held groups with exact read counts, then free-running commands
// with host reads and writes over the same buffers
localparam int unsigned ChainBuffers = 8;

function automatic logic [511:0] chain_random_desc(logic [39:0] pool[], int recent[$], bit first);
  logic [7:0] int_ops[] = '{OpAdd, OpSub, OpMin, OpMax, OpXor, OpSll, OpSra, OpCmpsel};
  logic [7:0] fp_ops[] = '{OpFadd, OpFsub, OpFmul, OpFma};
  logic [7:0] opcode;
  logic [3:0] elem_type;
  int unsigned pick = $urandom % 10;
  int unsigned sectors = 1 + $urandom % LaneLinkSectors;
  int unsigned offset = $urandom % (LaneLinkSectors - sectors + 1);
  int unsigned length;
  bit b_scalar;
  logic [63:0] scalar;
  logic [39:0] operand[3];
  if (pick < 2 && !first) opcode = pick == 0 ? OpFill : OpCopy;
  else if (FpEnable && pick >= 7) opcode = fp_ops[$urandom%fp_ops.size()];
  else opcode = int_ops[$urandom%int_ops.size()];
  if (opcode >= OpFadd) elem_type = $urandom % 4 == 0 ? TypeF64 : TypeF32;
  else elem_type = 4'($urandom % 4);
  length = 256 * sectors;
  if ($urandom % 4 == 0) length -= type_bytes(elem_type) * (1 + $urandom % (256 / type_bytes(elem_type) - 1));
  b_scalar = opcode != OpCmpsel && opcode != OpFma && opcode >= OpAdd && $urandom % 5 == 0;
  scalar = opcode >= OpFadd ? pick_float(elem_type == TypeF64) : random64();

  // sources mostly from recent destinations, every operand at the same offset
  foreach (operand[n]) begin
    int buffer = $urandom % pool.size();
    if (n < 2 && recent.size() > 0 && $urandom % 3 != 0) buffer = recent[$urandom%recent.size()];
    operand[n] = pool[buffer] + 40'(256 * offset);
  end
  return make_descriptor(opcode, elem_type, 40'(length), 64'(operand[0]), 64'(operand[1]),
                         64'(operand[2]), scalar, 3'($urandom % 6), b_scalar, 4'($urandom));
endfunction

function automatic int chain_buffer_of(logic [39:0] pool[], logic [31:0] sector);
  foreach (pool[n]) if (sector >= pool[n][39:8] && sector < pool[n][39:8] + LaneLinkSectors) return n;
  return -1;
endfunction

task automatic test_random_chain();
  logic [39:0] pool[] = new[ChainBuffers];
  int unsigned pool_bytes = 256 * LaneLinkSectors;
  int unsigned group_size = QueueDepth < 6 ? QueueDepth : 6;
  int unsigned groups = 4;
  int unsigned links_total = 0;
  vault_latency_min = 1 + $urandom % 60;
  vault_latency_max = vault_latency_min + $urandom % 200;
  vault_stall_pct = $urandom % 20;
  host.stall_pct = $urandom % 30;
  host.gap_max = $urandom % 6;
  setup(4 + $urandom % 6);
  foreach (pool[n]) pool[n] = lane_link_operand(pool_bytes, 1'b1);

  for (int group = 0; group < int'(groups); group++) begin
    int recent[$];
    logic [31:0] held_sector;
    string round = $sformatf("group %0d", group);
    wait_idle();
    clear_order_monitors();
    chain_begin();

    // held group
    for (int n = 0; n < int'(group_size); n++) begin
      logic [511:0] desc;
      chain_cmd_t cmd;
      int tries = 0;
      do begin
        desc = chain_random_desc(pool, recent, n == 0);
        cmd = chain_decode(desc);
        tries++;
      end while (!chain_predict(cmd, "", 1'b0) && tries < 20);
      if (n == 0) begin
        held_sector = cmd.src_a;
        vault_hold_read_sector[held_sector] = 1'b1;
      end
      if (tries >= 20 && !chain_predict(cmd, "", 1'b0)) break;
      chain_issue(desc, $sformatf("command %0d (opcode %02h)", n, cmd.opcode));
      recent.push_back(chain_buffer_of(pool, cmd.dst));
    end
    chain_run(round, held_sector);
    links_total += chain_exact_links();

    // free-running commands with host traffic over the pool
    for (int n = 0; n < 12; n++) begin
      logic [511:0] desc = chain_random_desc(pool, recent, 1'b0);
      if (verbose)
        $display("%0d: free command opcode %02h length %0d a %h b %h d %h", cycle, desc[7:0],
                 desc[95:64], desc[167:128], desc[231:192], desc[295:256]);
      issue(desc);
      recent.push_back(chain_buffer_of(pool, desc[295:264]));
      repeat ($urandom % 3) random_host_access(pool[$urandom%pool.size()], pool_bytes, 8);
      if ($urandom % 4 == 0) repeat ($urandom % 100) @(posedge clk_i);
    end
  end
  $display("MEASURE predicted_links %0d", links_total);
endtask

// read errors on both sources of one command, unheld, on three latency ranges. In the first
// pair B fails at a lower sector offset than A, in the others A fails at the lower or equal one.
task automatic test_read_error_order();
  int unsigned ranges[3][2] = '{'{1, 4}, '{20, 80}, '{100, 250}};
  int unsigned pairs[3][2] = '{'{5, 1}, '{1, 1}, '{2, 6}};
  int unsigned length = 256 * LaneLinkSectors;
  setup();
  foreach (ranges[round]) begin
    vault_latency_min = ranges[round][0];
    vault_latency_max = ranges[round][1];
    foreach (pairs[n]) begin
      logic [39:0] a = lane_link_operand(length, 1'b1);
      logic [39:0] b = lane_link_operand(length, 1'b1);
      logic [39:0] c = lane_link_operand(length, 1'b0);
      inject_error(a[39:8] + pairs[n][0], 1'b0);
      inject_error(b[39:8] + pairs[n][1], 1'b0);
      issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), a, b, c, length));
      clear_fault();
      wait_idle();
      check_records();
    end
  end
endtask

`MPIM_TB_TEST(read_error_order)
`MPIM_TB_TEST(lane_link)
`MPIM_TB_TEST(lane_link_error)
`MPIM_TB_TEST(link_stale_producer)
`MPIM_TB_TEST(random_chain)
