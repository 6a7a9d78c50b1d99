// registers and counters used by the directed tests
localparam int unsigned RegEngineReadTags = 'h014;
localparam int unsigned RegLanesActive = 'h048;
localparam int unsigned RegFetchSlotStall = 'h058;
localparam int unsigned RegLanesOperandWait = 'h060;
localparam int unsigned RegRingWait = 'h070;
localparam int unsigned RegHostHeld = 'h0A8;

task automatic set_read_tags(int unsigned tags);
  apb.write(RegEngineReadTags, tags);
endtask

task automatic read_counter(int unsigned offset, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  apb.read(offset, low);
  apb.read(offset + 4, high);
  value = {high, low};
endtask

task automatic wait_halted();
  logic [31:0] status;
  do begin
    repeat (10) @(posedge clk_i);
    apb.read(RegStatus, status);
  end while (!status[0]);
endtask

function automatic logic [511:0] copy_descriptor(logic [39:0] src, logic [39:0] dst,
                                                 int unsigned length);
  return make_descriptor(OpCopy, TypeU32, 40'(length), 64'(src), 0, 64'(dst));
endfunction

function automatic logic [511:0] add_descriptor(logic [39:0] src_a, logic [39:0] src_b,
                                                logic [39:0] dst, int unsigned length);
  return make_descriptor(OpAdd, TypeI32, 40'(length), 64'(src_a), 64'(src_b), 64'(dst));
endfunction

// a lane operation that both builds execute
function automatic logic [511:0] lane_descriptor(logic [39:0] src_a, logic [39:0] src_b,
                                                 logic [39:0] dst, int unsigned length);
  if (FpEnable)
    return make_descriptor(OpFadd, TypeF32, 40'(length), 64'(src_a), 64'(src_b), 64'(dst));
  return make_descriptor(OpXor, TypeU32, 40'(length), 64'(src_a), 64'(src_b), 64'(dst));
endfunction

function automatic void preload_operand(logic [39:0] addr, int unsigned bytes);
  if (FpEnable) preload_floats(addr, bytes, 1'b0);
  else preload_random(addr, sector_bytes(bytes));
endfunction

task automatic host_write_range(logic [39:0] addr, int unsigned bytes, logic [7:0] id);
  for (int unsigned offset = 0; offset < bytes; offset += 1024)
    host_write_beats(addr + 40'(offset), (bytes - offset) >= 1024 ? 16 : (bytes - offset) / 64, id);
endtask

task automatic wait_write_done(host_txn txn);
  while (!txn.done) @(posedge clk_i);
endtask

task automatic overlap_case(logic [511:0] desc);
  issue(desc);
  wait_idle();
endtask

// destination overlapping a source at a non-zero sector offset, both directions
task automatic test_overlap_offset();
  int unsigned offsets[] = '{1, 2, 3, 5, 31, 32, 33, 63};
  int unsigned lengths[] = '{16384, 4096, 1000, 8192};
  setup();
  foreach (offsets[i]) begin
    int unsigned length = lengths[i%lengths.size()];
    logic [39:0] base = alloc(length + 256 * (offsets[i] + 1));
    logic [39:0] shifted = base + 40'(256 * offsets[i]);
    logic [39:0] other = alloc(length);
    preload_operand(base, length + 256 * offsets[i]);
    preload_operand(other, length);

    // d = a + k and a = d + k, each command alone so that only its own overlap matters
    overlap_case(copy_descriptor(base, shifted, length));
    overlap_case(copy_descriptor(shifted, base, length));
    overlap_case(lane_descriptor(base, other, shifted, length));
    overlap_case(lane_descriptor(shifted, other, base, length));

    // b overlapping the destination, and a and b both overlapping it
    overlap_case(lane_descriptor(other, base, shifted, length));
    overlap_case(lane_descriptor(shifted, base, base, length));
  end
endtask

// a vault error on a sector that a queued producer writes and a younger command reads
task automatic test_error_after_forward();
  setup();
  for (int round = 0; round < 6; round++) begin
    int unsigned length = 4096;
    logic [39:0] source = alloc(length);
    logic [39:0] middle = alloc(length);
    logic [39:0] other = alloc(length);
    logic [39:0] final_dst = alloc(length);
    int unsigned reader;
    logic [255:0] record;
    preload_operand(source, length);
    preload_operand(middle, length);
    preload_operand(other, length);
    preload_random(final_dst, length);
    wait_host_idle();

    if (round % 2 == 0) begin
      // error on the producer's own source: the producer faults and the reader is cancelled
      inject_error(source[39:8] + 32'(13 + round / 2), 1'b0);
      issue(copy_descriptor(source, middle, length));
      if (round == 2) issue(lane_descriptor(middle, other, final_dst, length));
      else issue(copy_descriptor(middle, final_dst, length));
      issue(copy_descriptor(other, alloc(length), length));
      clear_fault();
      wait_idle();
    end else begin
      // error on the forwarded sector itself: the reader may see it or not
      logic [39:0] bad_sector = middle + 40'(256 * (2 + round));
      read_error_sector[bad_sector[39:8]] = 1'b1;
      issue(copy_descriptor(source, middle, length));
      if (round == 3) issue(lane_descriptor(middle, other, final_dst, length));
      else issue(copy_descriptor(middle, final_dst, length));
      wait_idle();
      reader = mpim_model_record_count() - 1;
      record = records_seen.exists(reader) ? records_seen[reader] : '0;
      if (record[55:52] == StatusReadError && record[61:60] == 2'd0 &&
          record[103:64] == bad_sector) begin
        if (!mpim_model_take_read_error(int'(reader), 0, bad_sector))
          tb_error("model refused the read-error outcome");
        if (verbose) $display("round %0d: reader saw the error", round);
        clear_fault();
      end else if (verbose) begin
        $display("round %0d: reader took the producer's result", round);
      end
      wait_idle();
    end
  end
  repeat (4) operation(OpCopy, TypeU32, 2048);
endtask

// a host write to a source sector after the doorbell and before the fetch
task automatic test_write_before_fetch();
  setup();
  for (int round = 0; round < 4; round++) begin
    logic [39:0] long_src = alloc(16384);
    logic [39:0] source = alloc(4096);
    logic [39:0] dst = alloc(4096);
    host_txn write;
    preload_random(long_src, 16384);
    preload_random(source, 4096);
    preload_random(dst, 4096);
    wait_host_idle();
    if (round % 2 == 0) vault_hold_reads = 1'b1;
    else set_read_tags(1);

    issue(copy_descriptor(long_src, alloc(16384), 16384));
    issue(round < 2 ? copy_descriptor(source, dst, 4096) : lane_descriptor(source, source, dst,
                                                                          4096));
    host_write_beats(source + 40'(256 * round), 4, 8'h31);
    host_write_beats(source + 40'h400, 16, 8'h32);
    host_write_beats(source + 40'hF00, 4, 8'h31);
    repeat (400) @(posedge clk_i);
    vault_hold_reads = 1'b0;
    wait_idle();
    set_read_tags(EngineReadTags);
  end
endtask

// younger commands fill the banks while the oldest waits for a host write
task automatic test_starved_oldest();
  longint unsigned slot_stall;
  vault_latency_min = 100;
  vault_latency_max = 250;
  setup();
  for (int round = 0; round < 2; round++) begin
    logic [39:0] a = alloc(16384, 8192);
    logic [39:0] b = alloc(16384, 8192);
    logic [39:0] d = alloc(16384, 8192);
    preload_random(a, 16384);
    preload_random(b, 16384);
    preload_random(d, 16384);
    wait_host_idle();
    apb.write(RegControl, 32'h2);
    set_read_tags(32);
    if (round == 0) host_write_range(a, 16384, 8'h40);
    else vault_hold_reads = 1'b1;
    issue(add_descriptor(a, b, d, 16384));
    for (int i = 0; i < 28; i++) begin
      logic [39:0] src = alloc(16384);
      preload_random(src, 16384);
      issue(copy_descriptor(src, alloc(16384), 16384), 1'b0);
      if (i == 12) vault_hold_reads = 1'b0;
    end
    vault_hold_reads = 1'b0;
    wait_idle();
    read_counter(RegFetchSlotStall, slot_stall);
    $display("round %0d: FETCH_SLOT_STALL %0d", round, slot_stall);
    if (slot_stall == 0) tb_error("the operand buffer never filled, so the case was not reached");
    set_read_tags(EngineReadTags);
  end
endtask

// reset with every port holding 32 reads, then traffic in the first cycle after reset
task automatic test_reset_traffic();
  int unsigned full_ports;
  int unsigned fewest_port = 0;
  int unsigned host_reads_sent[NumPorts];
  logic [7:0] id = 8'h0;
  longint unsigned release_cycle;
  logic [31:0] value;
  vault_latency_min = 50;
  vault_latency_max = 200;
  setup();
  set_read_tags(32);
  preload_random(HostBase, 65536);
  consumer_enable = 1'b0;
  repeat (2 * consumer_period) @(posedge clk_i);
  vault_hold_reads = 1'b1;

  // two full-length sources per command, so every port has engine reads to hold
  repeat (40) operation(OpAdd, TypeI32, 16384, 1'b0, 3'd0, 1'b0);

  // 64-B host reads top each port up to 32, the next one once the last has reached the vault
  foreach (host_reads_sent[port]) host_reads_sent[port] = 0;
  repeat (8000) begin
    @(posedge clk_i);
    full_ports = 0;
    for (int port = 0; port < NumPorts; port++) begin
      int unsigned host_reads = vault_reads_outstanding[port] -
          vault_engine_reads_outstanding[port];
      if (vault_reads_outstanding[port] >= VaultMaxReads) begin
        full_ports++;
      end else if (host_reads >= host_reads_sent[port] && host.read_queue.size() < 4) begin
        void'(host.read(HostBase + 40'(256 * (port + NumPorts * host_reads_sent[port])), 1, id));
        host_reads_sent[port]++;
        id++;
      end
    end
    if (full_ports == NumPorts) break;
  end

  // counted after the edge before reset, which leaves no edge between count and reset
  @(posedge clk_i);
  #(ClockPeriod / 8);
  full_ports = 0;
  foreach (vault_reads_outstanding[port]) begin
    if (vault_reads_outstanding[port] >= VaultMaxReads) full_ports++;
    if (vault_reads_outstanding[port] < vault_reads_outstanding[fewest_port]) fewest_port = port;
  end
  $display("%0d of %0d ports with %0d reads outstanding at reset, fewest %0d on port %0d (%0d engine, %0d host)",
           full_ports, NumPorts, VaultMaxReads, vault_reads_outstanding[fewest_port], fewest_port,
           vault_engine_reads_outstanding[fewest_port],
           vault_reads_outstanding[fewest_port] - vault_engine_reads_outstanding[fewest_port]);
  if (full_ports != NumPorts)
    tb_error($sformatf("only %0d ports had %0d reads outstanding at reset", full_ports,
                       VaultMaxReads));

  reset_block();
  vault_hold_reads = 1'b0;
  release_cycle = cycle;
  issue(make_descriptor(OpCopy, TypeU32, 256, 64'(alloc(256)), 0, 64'(alloc(256))), 1'b0);
  void'(host.read(HostBase + 40'h40, 2, 8'h5));
  @(posedge clk_i);
  @(posedge clk_i);
  if (verbose) $display("reset released at %0d, sampled at %0d", release_cycle, cycle);
  if (!(s_axi_awvalid && s_axi_awready && s_axi_wvalid && s_axi_wready))
    tb_error("descriptor not accepted in the first cycle after reset");
  if (!(s_axi_arvalid && s_axi_arready))
    tb_error("host read not accepted in the first cycle after reset");
  wait_idle();

  // the tag limit is back at its reset value
  apb.read(RegEngineReadTags, value);
  setup();
  consumer_enable = 1'b1;
  repeat (20) random_integer_operation(16);
  repeat (100) random_host_access(HostBase, 65536, 4);
endtask

// 16 KiB host reads beside a 16 KiB copy stream. A burst may not cross 4 KiB, so a 16 KiB read
// is four bursts of 64 beats on one id, and a single burst of 256 beats must get SLVERR.
host_txn long_reads[$];

function automatic void long_read(logic [39:0] addr, logic [7:0] id);
  for (int page = 0; page < 4; page++)
  long_reads.push_back(host.read(addr + 40'(4096 * page), 64, id));
endfunction

task automatic test_host_long_read();
  logic [39:0] base = HostBase + 40'h40_0000;
  longint unsigned start;
  longint unsigned took[3];
  bit load_done = 1'b0;
  setup();
  preload_random(base, 65536);
  wait_host_idle();
  fork
    while (!load_done) operation(OpCopy, TypeU32, 16384);
    begin
      repeat (1500) @(posedge clk_i);
      clear_measurements();
      measure_on = 1'b1;
      start = cycle;

      // one read alone
      long_read(base, 8'h60);
      foreach (long_reads[i]) while (!long_reads[i].done) @(posedge clk_i);
      took[0] = cycle - start;

      // two reads of two ids at once, twice the return buffer's default, with short reads between
      long_read(base + 40'h4000, 8'h61);
      long_read(base + 40'h8000, 8'h62);
      for (int i = 0; i < 16; i++)
      long_reads.push_back(host.read(base + 40'hC000 + 40'(256 * i), i % 2 ? 4 : 1, 8'(i % 4)));
      foreach (long_reads[i]) while (!long_reads[i].done) @(posedge clk_i);
      took[1] = cycle - start - took[0];

      // one illegal burst of 256 beats
      long_reads.push_back(host.read(base, 256, 8'h63));
      while (!long_reads[long_reads.size()-1].done) @(posedge clk_i);
      took[2] = cycle - start - took[0] - took[1];
      measure_on = 1'b0;
      load_done  = 1'b1;
    end
  join
  wait_idle();
  $display("16 KiB host read in %0d cycles, two at once in %0d, a 256-beat burst refused in %0d",
           took[0], took[1], took[2]);
  foreach (long_reads[i])
  if (!long_reads[i].checked)
    tb_error($sformatf("host read id %0h addr %h never compared", long_reads[i].id,
                       long_reads[i].addr));
  for (int port = 0; port < NumPorts; port++) begin
    $display("port %0d: %0d host beats, %0d engine beats", port, port_host_beats[port],
             port_engine_beats[port]);
    if (port_engine_beats[port] < (took[0] + took[1]) / 4)
      tb_error($sformatf("port %0d engine beats %0d in %0d cycles, no full engine load", port,
                         port_engine_beats[port], took[0] + took[1]));
  end
endtask

// lowering the tag limit with reads outstanding stops only new reads
task automatic test_lower_read_tags();
  int unsigned most = 0;
  vault_latency_min = 100;
  vault_latency_max = 250;
  setup();
  set_read_tags(32);
  vault_hold_reads = 1'b1;
  repeat (24) random_integer_operation(64, 1'b0);
  repeat (3000) begin
    @(posedge clk_i);
    most = 0;
    foreach (vault_engine_reads_outstanding[port])
    if (vault_engine_reads_outstanding[port] > most) most = vault_engine_reads_outstanding[port];
    if (most >= 24) break;
  end
  $display("%0d engine reads outstanding on the fullest port before the limit drops", most);
  if (most <= 4) tb_error("too few engine reads outstanding to lower the limit below them");
  set_read_tags(4);
  vault_hold_reads = 1'b0;
  repeat (24) random_integer_operation(64);
  wait_idle();
  set_read_tags(2);
  repeat (8) random_integer_operation(64);
  wait_idle();
  set_read_tags(EngineReadTags);
endtask
