// buffer figures of the forwarding rule
localparam int unsigned SlotsPerBank = 32;
localparam int unsigned SlotReserve = 6;
localparam int unsigned LinkUseLimit = 6;
localparam int unsigned CrossHoldCycles = 1000;
localparam int unsigned CapacityWaitCycles = 4000;

function automatic int unsigned expect_reads(string step, string name, logic [39:0] addr,
                                             int unsigned sectors, int unsigned expected);
  int unsigned mismatches = 0;
  for (int unsigned n = 0; n < sectors; n++) begin
    int unsigned seen = engine_reads_of(addr + 40'(256 * n), 1);
    if (seen != expected) begin
      mismatches++;
      tb_error($sformatf(
               "%s: sector %0d of %s read %0d times from the vault, expected %0d",
               step,
               n,
               name,
               seen,
               expected
               ));
    end
  end
  return mismatches;
endfunction

function automatic void expect_unwritten(string step, string name, logic [39:0] addr,
                                         int unsigned sectors);
  if (first_write_to(addr, sectors) != 0)
    tb_error($sformatf("%s: the engine wrote %s", step, name));
endfunction

// lane-active figure, defined as in target_lanes
task automatic lanes_begin(logic [39:0] first_a, logic [39:0] first_b);
  wait_host_idle();
  apb.write(RegControl, 32'h2);
  watch_sector[first_a[39:8]] = 1'b1;
  watch_sector[first_b[39:8]] = 1'b1;
  clear_measurements();
  measure_on = 1'b1;
endtask

task automatic lanes_report(string name, logic [39:0] first_a, logic [39:0] first_b,
                            int unsigned lane_sectors);
  longint unsigned lanes_active;
  longint unsigned start;
  wait_idle();
  measure_on = 1'b0;
  read_counter(RegLanesActive, lanes_active);
  if (!sector_first_beat.exists(first_a[39:8]) || !sector_first_beat.exists(first_b[39:8])) begin
    tb_error("first operand sectors never read");
    return;
  end
  start = sector_first_beat[first_a[39:8]] > sector_first_beat[first_b[39:8]] ?
      sector_first_beat[first_a[39:8]] : sector_first_beat[first_b[39:8]];
  if (lanes_active != lane_sectors)
    tb_error($sformatf("LANES_ACTIVE %0d, the commands computed %0d sectors", lanes_active,
                       lane_sectors));
  $display("MEASURE %s %0.4f (LANES_ACTIVE %0d, %0d sectors, cycles %0d to %0d)", name,
           real'(lanes_active) / real'(last_sector_write_beat - start + 1), lanes_active,
           lane_sectors, start, last_sector_write_beat);
endtask

// each command's first sectors of A, B and D start on the banks of one of the last eight
// sectors of the previous command's operands, with the roles shuffled
task automatic test_lane_clash();
  int unsigned commands = NumPorts >= 16 ? 24 : 12;
  int unsigned start_port[3] = '{0, 3 % NumPorts, 6 % NumPorts};
  int unsigned lane_sectors = 0;
  logic [511:0] descs[$];
  logic [39:0] first_a;
  logic [39:0] first_b;
  setup();
  for (int n = 0; n < int'(commands); n++) begin
    int unsigned sectors = n % 4 == 3 ? 64 : 1 + $urandom % 64;
    int unsigned length = 256 * sectors;
    int unsigned shift = 1 + $urandom % 3;
    int unsigned end_port[3];
    logic [39:0] operand[3];
    logic [7:0] opcode;
    logic [3:0] elem_type;
    logic [63:0] scalar = 0;
    bit double;
    foreach (operand[k]) operand[k] = alloc_on_port(length, start_port[k]);
    case ($urandom % 4)
      0: opcode = fp_or(OpFma, OpSub);
      1: opcode = fp_or(OpFmul, OpXor);
      default: opcode = fp_or(OpFadd, OpAdd);
    endcase
    if (FpEnable) elem_type = $urandom % 4 == 0 ? TypeF64 : TypeF32;
    else elem_type = $urandom % 2 ? TypeI32 : TypeU64;
    double = elem_type == TypeF64;
    if (FpEnable) begin
      scalar = pick_float(double);
      preload_floats(operand[0], length, double);
      preload_floats(operand[1], length, double);
    end else begin
      preload_random(operand[0], length);
      preload_random(operand[1], length);
    end
    preload_random(operand[2], length);
    descs.push_back(
        make_descriptor(
        opcode, elem_type, 40'(length), 64'(operand[0]), 64'(operand[1]), 64'(operand[2]), scalar));
    if (n == 0) begin
      first_a = operand[0];
      first_b = operand[1];
    end
    lane_sectors += sectors;

    foreach (end_port[k])
    end_port[k] = (start_port[k] + sectors - 1 - $urandom % (sectors < 8 ? sectors : 8)) % NumPorts;
    foreach (start_port[k]) start_port[k] = end_port[(k+shift)%3];
  end

  lanes_begin(first_a, first_b);
  foreach (descs[n]) issue(descs[n]);
  lanes_report("lane_clash_lanes_active", first_a, first_b, lane_sectors);
endtask

// e = d * d with d the result of the command ahead of it, first held, then as a stream
task automatic test_shared_source();
  int unsigned sectors = NumPorts >= 16 ? 64 : 4 * NumPorts;
  int unsigned length = 256 * sectors;
  int unsigned pairs = NumPorts >= 16 ? 12 : 6;
  int unsigned stream_length = NumPorts >= 16 ? 16384 : 4096;
  int unsigned stream_reads = 0;
  logic [39:0] x = lane_link_operand(length, 1'b1);
  logic [39:0] y = lane_link_operand(length, 1'b1);
  logic [39:0] d = lane_link_operand(length, 1'b0);
  logic [39:0] e = lane_link_operand(length, 1'b0);
  logic [31:0] held = x[39:8] + sectors - 1;
  logic [39:0] stream[$];
  setup();
  wait_idle();
  clear_order_monitors();

  // x is congruent with d, so d's result lies in the readers' banks
  vault_hold_read_sector[held] = 1'b1;
  issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), x, y, d, length), 1'b0);
  issue(lane_op(fp_or(OpFmul, OpAdd), fp_type(), d, d, e, length), 1'b0);
  wait_host_idle();
  repeat (CrossHoldCycles) @(posedge clk_i);
  expect_unwritten("held", "d", d, sectors);
  expect_unwritten("held", "e", e, sectors);
  void'(expect_reads("held", "d", d, sectors, 0));
  vault_hold_read_sector.delete(held);
  wait_idle();
  $display("held pair: %0d of %0d source sectors of e read from the vault", engine_reads_of(
           d, sectors), 2 * sectors);
  void'(expect_reads("after the hold", "d", d, sectors, 0));
  check_records();
  check_image();

  // free-running pairs on congruent operands
  for (int n = 0; n < int'(pairs); n++) begin
    stream.push_back(lane_link_operand(stream_length, 1'b1));
    stream.push_back(lane_link_operand(stream_length, 1'b1));
    stream.push_back(lane_link_operand(stream_length, 1'b0));
    stream.push_back(lane_link_operand(stream_length, 1'b0));
  end
  clear_order_monitors();
  lanes_begin(stream[0], stream[1]);
  for (int n = 0; n < int'(pairs); n++) begin
    logic [39:0] sum = stream[4*n+2];
    issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), stream[4*n], stream[4*n+1], sum, stream_length));
    issue(lane_op(fp_or(OpFmul, OpAdd), fp_type(), sum, sum, stream[4*n+3], stream_length));
  end
  lanes_report("shared_source_lanes_active", stream[0], stream[1], 2 * pairs * stream_length / 256);
  for (int n = 0; n < int'(pairs); n++)
    stream_reads += engine_reads_of(stream[4*n+2], stream_length / 256);
  $display("MEASURE shared_source_stream_reads %0d of %0d", stream_reads,
           2 * pairs * stream_length / 256);
endtask

// links to producers whose result slots lie in other banks than the reader's sectors:
// d1 is a copy of s1 (port 1), d2 a lane result in place of x2 (port 2), both read on port 0
task automatic test_cross_bank_link();
  int unsigned length = 256 * LaneLinkSectors;
  setup();
  for (int round = 0; round < 2; round++) begin
    logic [39:0] s1 = lane_link_operand(length, 1'b1, 1 % NumPorts);
    logic [39:0] d1 = lane_link_operand(length, 1'b0);
    logic [39:0] x2 = lane_link_operand(length, 1'b1, 2 % NumPorts);
    logic [39:0] y2 = lane_link_operand(length, 1'b1, 3 % NumPorts);
    logic [39:0] d2 = lane_link_operand(length, 1'b0);
    logic [39:0] g = lane_link_operand(length, 1'b1, 1 % NumPorts);
    logic [39:0] e = lane_link_operand(length, 1'b0, 3 % NumPorts);
    logic [39:0] f = lane_link_operand(length, 1'b0, 2 % NumPorts);
    logic [31:0] held = s1[39:8] + LaneLinkSectors - 1;
    string step = $sformatf("round %0d", round);
    wait_idle();
    clear_order_monitors();

    vault_hold_read_sector[held] = 1'b1;
    issue(copy_descriptor(s1, d1, length), 1'b0);
    issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), x2, y2, d2, length), 1'b0);
    if (round == 0) begin
      issue(lane_op(fp_or(OpFadd, OpSub), fp_type(), d2, d1, e, length), 1'b0);
      issue(copy_descriptor(d1, f, length), 1'b0);
    end else begin
      issue(lane_op(fp_or(OpFmul, OpXor), fp_type(), d1, d2, e, length), 1'b0);
      issue(lane_op(fp_or(OpFsub, OpMax), fp_type(), g, d2, f, length), 1'b0);
    end
    wait_host_idle();
    repeat (CrossHoldCycles) @(posedge clk_i);
    expect_unwritten(step, "d1", d1, LaneLinkSectors);
    expect_unwritten(step, "d2", d2, LaneLinkSectors);
    expect_unwritten(step, "e", e, LaneLinkSectors);
    expect_unwritten(step, "f", f, LaneLinkSectors);
    void'(expect_reads({step, " held"}, "d1", d1, LaneLinkSectors, 0));
    void'(expect_reads({step, " held"}, "d2", d2, LaneLinkSectors, 0));
    vault_hold_read_sector.delete(held);
    wait_idle();

    // every reader sector links, so neither destination is read at all
    $display("%s: %0d reads of d1 and %0d of d2, %0d sectors each", step, engine_reads_of(
             d1, LaneLinkSectors), engine_reads_of(d2, LaneLinkSectors), LaneLinkSectors);
    void'(expect_reads(step, "d1", d1, LaneLinkSectors, 0));
    void'(expect_reads(step, "d2", d2, LaneLinkSectors, 0));
    check_records();
    check_image();
  end
endtask

// a read error on the producer's source A after younger commands linked d as B, and as A and B
task automatic test_link_b_error();
  int unsigned length = 256 * LaneLinkSectors;
  logic [39:0] x = lane_link_operand(length, 1'b1, 1 % NumPorts);
  logic [39:0] y = lane_link_operand(length, 1'b1);
  logic [39:0] d = lane_link_operand(length, 1'b0);
  logic [39:0] g = lane_link_operand(length, 1'b1);
  logic [39:0] e = lane_link_operand(length, 1'b0);
  logic [39:0] f = lane_link_operand(length, 1'b0);
  logic [39:0] h = lane_link_operand(length, 1'b0);
  logic [39:0] z = lane_link_operand(length, 1'b0);
  logic [31:0] bad = x[39:8] + LaneLinkSectors / 2;
  setup();
  inject_error(bad, 1'b0);
  wait_idle();
  clear_order_monitors();

  vault_hold_read_sector[bad] = 1'b1;
  issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), x, y, d, length), 1'b0);
  issue(lane_op(fp_or(OpFmul, OpSub), fp_type(), g, d, e, length), 1'b0);
  issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), d, d, f, length), 1'b0);
  wait_host_idle();
  repeat (LaneErrorHoldCycles) @(posedge clk_i);
  void'(expect_reads("held", "d", d, LaneLinkSectors, 0));
  vault_hold_read_sector.delete(bad);
  wait_halted();
  issue(copy_descriptor(g, h, length));
  clear_fault();
  issue(copy_descriptor(d, z, length));
  wait_idle();

  // the linked readers are cancelled and never read d, the copy after the clear reads it once
  expect_unwritten("after the fault", "d", d, LaneLinkSectors);
  expect_unwritten("after the fault", "e", e, LaneLinkSectors);
  expect_unwritten("after the fault", "f", f, LaneLinkSectors);
  expect_unwritten("after the fault", "h", h, LaneLinkSectors);
  $display("%0d reads of d in all, %0d sectors", engine_reads_of(d, LaneLinkSectors),
           LaneLinkSectors);
  void'(expect_reads("after the fault", "d", d, LaneLinkSectors, 1));
endtask

// Slots of every bank, seen at the ports as engine reads held at the vault, with 16 KiB adds
// and ENGINE_READ_TAGS at 32. The reset section bounds each port's figure: younger commands
// are granted SlotsPerBank - SlotReserve slots, and the oldest command adds at most its own
// sectors on the port, up to SlotsPerBank.
typedef int unsigned port_counts_t[NumPorts];

task automatic slot_capacity(string step, output port_counts_t peak);
  int unsigned oldest = 2 * 16384 / 256 / NumPorts;
  int unsigned least = SlotsPerBank - SlotReserve;
  int unsigned most = oldest + SlotsPerBank - SlotReserve;
  int unsigned commands = 1 + (SlotsPerBank - SlotReserve + oldest - 1) / oldest;
  int unsigned lowest = VaultMaxReads;
  int unsigned highest = 0;
  if (most > SlotsPerBank) most = SlotsPerBank;
  if (commands > QueueDepth) commands = QueueDepth;
  wait_idle();
  set_read_tags(32);
  vault_hold_reads = 1'b1;
  for (int n = 0; n < int'(commands); n++) begin
    logic [39:0] a = alloc(16384);
    logic [39:0] b = alloc(16384);
    preload_random(a, 16384);
    preload_random(b, 16384);
    issue(add_descriptor(a, b, alloc(16384), 16384), 1'b0);
  end
  wait_host_idle();
  foreach (peak[port]) peak[port] = 0;
  for (int cycles = 0; cycles < int'(CapacityWaitCycles); cycles++) begin
    @(posedge clk_i);
    foreach (peak[port])
    if (vault_engine_reads_outstanding[port] > peak[port])
      peak[port] = vault_engine_reads_outstanding[port];
  end
  vault_hold_reads = 1'b0;
  foreach (peak[port]) begin
    if (peak[port] < lowest) lowest = peak[port];
    if (peak[port] > highest) highest = peak[port];
    if (peak[port] < least || peak[port] > most)
      tb_error($sformatf(
               "%s: port %0d held %0d engine reads at most, expected %0d to %0d",
               step,
               port,
               peak[port],
               least,
               most
               ));
  end
  $display("%s: %0d to %0d engine reads held per port, bounds %0d to %0d", step, lowest, highest,
           least, most);
  wait_idle();
  set_read_tags(EngineReadTags);
endtask

// A cancelled reader holding links to two producers whose results lie in banks 1 to 3. The
// producers' last source reads are held while the reader is fetched. The reader's operands
// start one sector ahead of the producers' destinations, and its first source A sector is held
// until the fault is taken, so the lanes never pass its first sector and every one of its six
// link uses is still held when an older copy faults and cancels it.
task automatic test_link_flush();
  int unsigned length = 3 * 256;
  logic [39:0] s1;
  logic [39:0] d1;
  logic [39:0] x2;
  logic [39:0] y2;
  logic [39:0] d2;
  logic [39:0] z;
  logic [39:0] w;
  logic [39:0] e;
  port_counts_t peak_before;
  port_counts_t peak_after;
  setup();
  slot_capacity("before the flush", peak_before);

  s1 = lane_link_operand(length, 1'b1, 1 % NumPorts);
  d1 = lane_link_operand(length + 256, 1'b1, NumPorts - 1) + 256;
  x2 = lane_link_operand(length, 1'b1, 1 % NumPorts);
  y2 = lane_link_operand(length, 1'b1, 2 % NumPorts);
  d2 = lane_link_operand(length + 256, 1'b1, NumPorts - 1) + 256;
  z  = lane_link_operand(256, 1'b0, 3 % NumPorts);
  w  = lane_link_operand(256, 1'b0, 2 % NumPorts);
  e  = lane_link_operand(length + 256, 1'b0, 2 % NumPorts);
  inject_error(z[39:8], 1'b0);
  wait_idle();
  clear_order_monitors();

  vault_hold_read_sector[s1[39:8]+2] = 1'b1;
  vault_hold_read_sector[x2[39:8]+2] = 1'b1;
  vault_hold_read_sector[z[39:8]] = 1'b1;
  vault_hold_read_sector[d2[39:8]-1] = 1'b1;
  issue(copy_descriptor(s1, d1, length), 1'b0);
  issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), x2, y2, d2, length), 1'b0);
  issue(copy_descriptor(z, w, 256), 1'b0);
  issue(lane_op(fp_or(OpFmul, OpXor), fp_type(), d2 - 256, d1 - 256, e, length + 256), 1'b0);
  wait_host_idle();
  repeat (CrossHoldCycles) @(posedge clk_i);
  expect_unwritten("held", "d1", d1, 3);
  expect_unwritten("held", "d2", d2, 3);
  void'(expect_reads("held", "d1", d1, 3, 0));
  void'(expect_reads("held", "d2", d2, 3, 0));

  // the producers complete, then the copy gets its error and the fault is taken while the
  // reader's first sector is still held
  vault_hold_read_sector.delete(s1[39:8] + 2);
  vault_hold_read_sector.delete(x2[39:8] + 2);
  repeat (CrossHoldCycles) @(posedge clk_i);
  if (first_write_to(d1, 3) == 0 || first_write_to(d2, 3) == 0)
    tb_error("a producer did not write its destination before the fault");
  vault_hold_read_sector.delete(z[39:8]);
  wait_halted();
  vault_hold_read_sector.delete(d2[39:8] - 1);
  clear_fault();
  wait_idle();
  expect_unwritten("after the fault", "w", w, 1);
  expect_unwritten("after the fault", "e", e, 4);
  void'(expect_reads("after the fault", "d1", d1, 3, 0));
  void'(expect_reads("after the fault", "d2", d2, 3, 0));
  check_records();
  check_image();

  // a slot still held for the cancelled reader would lower its bank's figure by one
  slot_capacity("after the flush", peak_after);
  foreach (peak_after[port])
    if (peak_after[port] != peak_before[port])
      tb_error($sformatf(
               "port %0d held %0d engine reads at most after the flush, %0d before",
               port,
               peak_after[port],
               peak_before[port]
               ));
endtask

// Eight lane readers link source A to one sector d behind an older lane operation whose source
// read is held, so none of them reads its operands and every use stays. The seventh and eighth
// are refused at the use limit and read d once each after the producer is data-complete.
task automatic test_link_use_limit();
  int unsigned readers = LinkUseLimit + 2;
  logic [39:0] a = lane_link_operand(256, 1'b1, 5 % NumPorts);
  logic [39:0] b = lane_link_operand(256, 1'b1, 6 % NumPorts);
  logic [39:0] c = lane_link_operand(256, 1'b0, 7 % NumPorts);
  logic [39:0] s = lane_link_operand(256, 1'b0);
  logic [39:0] d = lane_link_operand(256, 1'b0);
  logic [39:0] results[$];
  if (QueueDepth < readers + 2) begin
    tb_error($sformatf(
             "link_use_limit needs %0d queue entries, this build has %0d", readers + 2, QueueDepth
             ));
    return;
  end
  setup();
  for (int n = 0; n < int'(readers); n++)
    results.push_back(lane_link_operand(256, 1'b0, (8 + n) % NumPorts));
  wait_idle();
  clear_order_monitors();

  vault_hold_read_sector[a[39:8]] = 1'b1;
  issue(lane_op(fp_or(OpFadd, OpAdd), fp_type(), a, b, c, 256), 1'b0);
  issue(copy_descriptor(s, d, 256), 1'b0);
  foreach (results[n])
    issue(make_descriptor(OpAdd, TypeI32, 256, 64'(d), 0, 64'(results[n]), random64(), 0, 1'b1),
          1'b0);
  wait_host_idle();
  repeat (CrossHoldCycles) @(posedge clk_i);
  expect_unwritten("held", "d", d, 1);
  foreach (results[n]) expect_unwritten("held", $sformatf("result %0d", n), results[n], 1);
  void'(expect_reads("held", "d", d, 1, 0));
  vault_hold_read_sector.delete(a[39:8]);
  wait_idle();
  $display("%0d of %0d readers read d from the vault", engine_reads_of(d, 1), readers);
  void'(expect_reads("after the hold", "d", d, 1, readers - LinkUseLimit));
endtask

// full size only: sixteen 33-sector copies fill bank 0 (sectors 0 and 32 of each source), a
// one-sector copy of a port-0 source then waits for a bank-0 slot, and eight lane readers
// (A and B on two producers each) and seven copies link to the producers' destinations, which
// start on ports 1 to 16. The first producer's sector 1 is held, which stops the release.
localparam int unsigned ReserveProducers = 16;
localparam int unsigned ReserveSectors = 33;
localparam int unsigned ReserveHoldCycles = 3000;

task automatic test_reserve_links();
  int unsigned length = 256 * ReserveSectors;
  int unsigned lane_readers = ReserveProducers / 2;
  int unsigned copy_readers = QueueDepth - ReserveProducers - 1 - lane_readers;
  logic [39:0] sources[ReserveProducers];
  logic [39:0] destinations;
  logic [39:0] waiting_source;
  logic [31:0] held;
  int unsigned visits = ReserveSectors * (2 * lane_readers + copy_readers);
  int unsigned bank0_visits;
  int unsigned bank0_reads = 0;
  int unsigned reads;
  if (NumPorts != 32 || QueueDepth < ReserveProducers + 1 + lane_readers) begin
    tb_error($sformatf(
             "reserve_links needs 32 ports and %0d queue entries, this build has %0d ports and %0d entries",
             ReserveProducers + 1 + lane_readers,
             NumPorts,
             QueueDepth
             ));
    return;
  end
  setup();
  foreach (sources[n]) sources[n] = lane_link_operand(length, 1'b0);
  destinations = lane_link_operand(ReserveProducers * length, 1'b0, 1);
  waiting_source = lane_link_operand(256, 1'b0);
  held = sources[0][39:8] + 1;
  wait_idle();
  clear_order_monitors();

  vault_hold_read_sector[held] = 1'b1;
  foreach (sources[n])
    issue(copy_descriptor(sources[n], destinations + 40'(n * length), length), 1'b0);
  issue(copy_descriptor(waiting_source, lane_link_operand(256, 1'b0, 4), 256), 1'b0);
  for (int n = 0; n < int'(lane_readers); n++)
    issue(make_descriptor(
          OpAdd,
          TypeU32,
          40'(length),
          64'(destinations + 40'(2 * n * length)),
          64'(destinations + 40'((2 * n + 1) * length)),
          64'(lane_link_operand(
              length, 1'b0, 2))
          ), 1'b0);
  for (int n = 0; n < int'(copy_readers); n++)
    issue(copy_descriptor(destinations + 40'(n * length), lane_link_operand(length, 1'b0, 3), length
          ), 1'b0);
  wait_host_idle();
  repeat (ReserveHoldCycles) @(posedge clk_i);
  void'(expect_reads(
      "held", "the producers' destinations", destinations, ReserveProducers * ReserveSectors, 0
  ));
  vault_hold_read_sector.delete(held);
  wait_idle();

  // Some reader sectors must have linked. Of the reader sectors whose producer slot lies in
  // bank 0 the figure is printed only, because how many links the cap lets in depends on
  // which command was the oldest still allocating when each link was checked.
  bank0_visits = 2 * (2 * lane_readers + copy_readers);
  for (int n = 0; n < int'(ReserveProducers); n++)
    bank0_reads += engine_reads_of(
        destinations + 40'(n * length), 1
    ) + engine_reads_of(
        destinations + 40'(n * length + 256 * 32), 1
    );
  reads = engine_reads_of(destinations, ReserveProducers * ReserveSectors);
  $display(
      "%0d of %0d reader sectors read from the vault, %0d of the %0d whose producer slot lies in bank 0",
      reads, visits, bank0_reads, bank0_visits);
  if (reads >= visits) tb_error("no reader sector linked to a producer's result");
  check_records();
  check_image();
endtask

`MPIM_TB_TEST(lane_clash)
`MPIM_TB_TEST(shared_source)
`MPIM_TB_TEST(cross_bank_link)
`MPIM_TB_TEST(link_b_error)
`MPIM_TB_TEST(link_flush)
`MPIM_TB_TEST(link_use_limit)
`MPIM_TB_TEST(reserve_links)
