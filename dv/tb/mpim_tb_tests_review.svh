// lane op to lane op, lane op to copy, copy to lane op
task automatic test_dependent_chains();
  setup();
  for (int round = 0; round < 8; round++) begin
    int unsigned length = round % 4 == 3 ? 16384 : 256 * (1 + $urandom % 24);
    logic [39:0] a = alloc(length);
    logic [39:0] b = alloc(length);
    logic [39:0] c = alloc(length);
    logic [39:0] d = alloc(length);
    logic [39:0] e = alloc(length);
    logic [39:0] f = alloc(length);
    logic [39:0] g = alloc(length);
    preload_operand(a, length);
    preload_operand(b, length);
    preload_operand(c, length);
    preload_random(d, length);
    preload_random(e, length);
    preload_random(f, length);
    preload_random(g, length);
    issue(lane_descriptor(a, b, d, length));
    issue(lane_descriptor(d, c, e, length));
    issue(copy_descriptor(e, f, length));
    issue(lane_descriptor(f, d, g, length));
    issue(lane_descriptor(g, g, g, length));
    issue(copy_descriptor(g, d, length));
    issue(lane_descriptor(c, d, e, length));
    if (round % 2 == 1) wait_idle();
  end
endtask

// The producer's write responses are held, so it cannot become data-complete. The reader's
// writes can leave before the hold ends only through a link to the producer's result.
function automatic bit written_as_model(logic [39:0] addr, int unsigned length);
  for (int unsigned offset = 0; offset < length; offset += 32) begin
    logic [255:0] expected;
    logic [31:0] known;
    logic [255:0] actual = image_read(addr + 40'(offset));
    mpim_model_mem_expect(addr + 40'(offset), expected, known);
    for (int i = 0; i < 32; i++) begin
      if (known[i] && actual[i*8+:8] !== expected[i*8+:8]) return 1'b0;
    end
  end
  return 1'b1;
endfunction

task automatic test_link_held_producer();
  int unsigned half = NumPorts / 2;
  setup();
  for (int round = 0; round < 6; round++) begin
    int unsigned sectors = 1 + round % half;
    int unsigned length = sectors * 256;
    logic [39:0] s = alloc(length, 8192);
    logic [39:0] c = alloc(length, 8192);
    logic [39:0] d = alloc(length, 8192);
    logic [39:0] e = alloc(length + half * 256, 8192) + 40'(half * 256);
    bit written = 1'b0;
    int unsigned accepted;
    preload_operand(s, length);
    preload_operand(c, length);
    preload_random(d, length);
    preload_random(e, length);
    wait_idle();
    accepted = mpim_model_record_count();
    for (int unsigned i = 0; i < sectors; i++) begin
      vault_hold_responses[(int'(d[39:8]) + i) % NumPorts] = 1'b1;
    end
    case (round % 3)
      0: issue(copy_descriptor(s, d, length));
      1: issue(make_descriptor(OpFill, TypeU32, 40'(length), 0, 0, 64'(d), random64()));
      default: issue(add_descriptor(s, c, d, length));
    endcase
    issue(copy_descriptor(d, e, length));

    // the model knows the reader's result once both descriptors are accepted
    while (mpim_model_record_count() < accepted + 2) @(posedge clk_i);
    for (int cycles = 0; cycles < 20000 && !written; cycles++) begin
      @(posedge clk_i);
      written = written_as_model(e, length);
    end
    if (!written) tb_error($sformatf("round %0d: reader writes held behind the producer", round));
    foreach (vault_hold_responses[port]) vault_hold_responses[port] = 1'b0;
  end
endtask

// partial producers followed by whole-sector readers
task automatic test_partial_producer();
  setup();
  for (int round = 0; round < 4; round++) begin
    logic [39:0] d = alloc(1024);
    logic [39:0] s = alloc(1024);
    logic [39:0] x = alloc(1024);
    preload_random(d, 1024);
    preload_random(s, 1024);
    preload_random(x, 1024);

    issue(make_descriptor(OpFill, TypeU32, 128, 0, 0, 64'(d), random64()));
    issue(copy_descriptor(d, alloc(256), 256));

    // a full write, then a partial write of the same sector, then a reader
    issue(make_descriptor(OpFill, TypeU64, 256, 0, 0, 64'(d + 40'h100), random64()));
    issue(copy_descriptor(s, d + 40'h100, 100 + 4 * round));
    issue(copy_descriptor(d + 40'h100, alloc(512), 512));

    // a lane op ending inside a sector, then whole-sector readers
    issue(add_descriptor(s, x, d + 40'h200, 260 + 8 * round));
    issue(copy_descriptor(d + 40'h200, alloc(512), 512));
    issue(add_descriptor(d + 40'h200, x, alloc(512), 512));
    if (round % 2 == 1) wait_idle();
  end
endtask

// more commands than queue entries, sources drawn from recent destinations
task automatic test_stale_column();
  logic [39:0] pool[16];
  int unsigned pool_bytes = 8192;
  setup();
  foreach (pool[i]) begin
    pool[i] = alloc(pool_bytes);
    preload_random(pool[i], pool_bytes);
  end

  // the r1 sequence: a short fill completes before the long copy it follows
  begin
    logic [39:0] x = alloc(16384);
    logic [39:0] d = alloc(16384);
    preload_random(x, 16384);
    preload_random(d, 16384);
    issue(copy_descriptor(x, d, 16384));
    issue(copy_descriptor(d, alloc(256), 256));
    issue(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(d), random64()));
    issue(copy_descriptor(d, alloc(256), 256));
    issue(copy_descriptor(d, alloc(16384), 16384));
  end

  for (int i = 0; i < 120; i++) begin
    int unsigned sectors = 1 + $urandom % 32;
    int unsigned length = sectors * 256 - ($urandom % 4 == 0 ? 4 * ($urandom % 32) : 0);
    logic [39:0] src_a = pool[$urandom%16];
    logic [39:0] src_b = pool[$urandom%16];
    logic [39:0] dst = pool[$urandom%16];
    case ($urandom % 4)
      0: issue(copy_descriptor(src_a, dst, length));
      1: issue(make_descriptor(OpFill, TypeU32, 40'(length), 0, 0, 64'(dst), random64()));
      default: issue(add_descriptor(src_a, src_b, dst, length));
    endcase
  end
endtask

// x writes d, z reads d, x completes, a host write lands on d, then y copies d
task automatic test_forward_after_complete();
  setup();
  for (int round = 0; round < 4; round++) begin
    int unsigned length = round < 2 ? 4096 : 16384;
    logic [39:0] s = alloc(length);
    logic [39:0] c = alloc(length);
    logic [39:0] d = alloc(length);
    int unsigned producer;
    preload_random(s, length);
    preload_random(c, length);
    preload_random(d, length);
    wait_idle();
    producer = mpim_model_record_count();
    issue(copy_descriptor(s, d, length));
    issue(add_descriptor(d, c, alloc(length), length));
    issue(add_descriptor(c, d, alloc(length), length));
    while (!records_seen.exists(producer)) @(posedge clk_i);
    host_write_beats(d + 40'(256 * round), 4, 8'h51);
    host_write_beats(d, 16, 8'h52);
    wait_host_idle();
    issue(copy_descriptor(d, alloc(length), length));
    issue(add_descriptor(d, c, alloc(length), length));
  end
endtask

// ring full, a fault behind a finished command, a held host access, then ring service
task automatic test_ring_fault_hold();
  logic [39:0] ring = alloc(256 * 2);
  consumer_enable = 1'b0;
  setup(2, ring);
  for (int round = 0; round < 3; round++) begin
    logic [39:0] source = alloc(4096);
    logic [39:0] young_dst = alloc(4096);
    host_txn held;
    host_txn ring_reads[4];
    longint unsigned start;
    preload_random(source, 4096);
    preload_random(young_dst, 4096);
    wait_host_idle();

    repeat (4) operation(OpCopy, TypeU32, 512);
    operation(OpCopy, TypeU32, 1024);
    inject_error(source[39:8] + 3, 1'b0);
    issue(copy_descriptor(source, alloc(4096), 4096), 1'b0);
    issue(copy_descriptor(alloc(4096), young_dst, 4096), 1'b0);
    held = host.read(young_dst, 4, 8'h61);
    host_write_beats(young_dst + 40'h100, 2, 8'h62);
    foreach (ring_reads[i]) ring_reads[i] = host.read(ring + 40'(64 * (i % 2)), 1, 8'h63);

    start = cycle;
    while (cycle < start + 20000 && !(ring_reads[3].done && held.done)) @(posedge clk_i);
    if (!ring_reads[3].done) tb_error("ring-service reads did not complete while the ring is full");
    if (!held.done) tb_error("held host read did not complete while the ring is full");

    consumer_period = 50;
    consumer_enable = 1'b1;
    clear_fault();
    wait_idle();
    consumer_enable = 1'b0;
  end
  consumer_enable = 1'b1;
endtask

// each accept-time fault between a long command and a younger writer
task automatic test_accept_fault_writer();
  logic [39:0] outside = 40'h00_9000_0000;
  setup();
  set_region(0, DataBase[39:8], DataBase[39:8] + 32'hFFFF, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  set_region(1, RingBase[39:8], RingBase[39:8] + 32'hFF, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  for (int kind = 0; kind < 4; kind++) begin
    logic [39:0] a = alloc(16384);
    logic [39:0] b = alloc(16384);
    logic [39:0] young_src = alloc(4096);
    logic [39:0] young_dst = alloc(4096);
    logic [511:0] fault;
    preload_random(a, 16384);
    preload_random(b, 16384);
    preload_random(young_src, 4096);
    preload_random(young_dst, 4096);
    case (kind)
      0: fault = make_descriptor(8'h2F, TypeU32, 256, 64'(a), 64'(b), 64'(alloc(256)));
      1: fault = make_descriptor(OpFadd, TypeF32, 256, 64'(a), 64'(b), 64'(alloc(256)));
      2: fault = copy_descriptor(a, outside, 256);
      default: fault = make_descriptor(OpCopy, TypeU32, 256, 64'(a), 0, 64'(alloc(256)), 0, 0, 0,
                                       4'd1);
    endcase
    if (kind == 3) apb.write(RegCtxEnable, 32'hFFFD);
    wait_host_idle();
    issue(add_descriptor(a, b, alloc(16384), 16384));
    issue(fault);
    issue(copy_descriptor(young_src, young_dst, 4096));
    issue(make_descriptor(OpFill, TypeU32, 1024, 0, 0, 64'(young_dst + 40'h400), random64()));
    if (kind == 0 || kind == 2 || (kind == 1 && !FpEnable)) clear_fault();
    wait_idle();
    apb.write(RegCtxEnable, 32'hFFFF);
  end
endtask

// the same arrivals on several latency ranges give identical records and image
task automatic test_fault_latency_seeds();
  int unsigned ranges[4][2] = '{'{1, 4}, '{20, 80}, '{100, 250}, '{0, 300}};
  logic [39:0] a = alloc(8192);
  logic [39:0] b = alloc(8192);
  logic [39:0] d = alloc(8192);
  logic [39:0] e = alloc(8192);
  logic [255:0] first_records[int unsigned];
  logic [255:0] first_image[logic [34:0]];
  logic [255:0] start_image[logic [34:0]];
  bit start_touched[logic [34:0]];
  logic [15:0] first_tag;
  setup();
  preload_random(a, 8192);
  preload_random(b, 8192);
  preload_random(d, 8192);
  preload_random(e, 8192);
  inject_error(b[39:8] + 21, 1'b0);
  wait_idle();
  start_image = image;
  start_touched = touched;
  first_tag = next_tag;

  foreach (ranges[round]) begin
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

    // the same software tags in every range, so records compare whole
    next_tag = first_tag;
    issue(copy_descriptor(a, d, 8192));
    issue(add_descriptor(a, b, e, 8192));
    issue(make_descriptor(OpFill, TypeU32, 4096, 0, 0, 64'(d), 64'h1234_5678));
    issue(copy_descriptor(d, e + 40'h1000, 4096));
    issue(make_descriptor(8'h33, TypeU32, 256, 0, 0, 0));
    wait_halted();
    issue(make_descriptor(OpFill, TypeU32, 8192, 0, 0, 64'(a), 64'h0BAD_F00D));
    clear_fault();
    issue(copy_descriptor(e, a, 4096));
    wait_idle();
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

// fill under a copy stream on the same ports
task automatic test_fill_under_copy();
  vault_latency_min = 100;
  vault_latency_max = 250;
  setup();
  for (int i = 0; i < 16; i++) begin
    logic [39:0] src = alloc(16384, 8192);
    logic [39:0] dst = alloc(16384, 8192);
    preload_random(src, 16384);
    issue(copy_descriptor(src, dst, 16384));
    issue(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(alloc(256, 8192)), random64()));
    issue(make_descriptor(OpFill, TypeU64, 128, 0, 0, 64'(alloc(256)), random64()));
    issue(make_descriptor(OpFill, TypeU32, 4096, 0, 0, 64'(alloc(4096)), random64()));
  end
endtask

// the r3 sequence: a host write between a producer and a reader of its result
task automatic test_host_write_between();
  setup();
  for (int round = 0; round < 4; round++) begin
    logic [39:0] x = alloc(4096);
    logic [39:0] d = alloc(4096);
    preload_random(x, 4096);
    preload_random(d, 4096);
    wait_host_idle();
    issue(copy_descriptor(x, d, 4096));
    host_write_beats(d + 40'(256 * round), 4, 8'h71);
    issue(copy_descriptor(d, alloc(4096), 4096));
    issue(add_descriptor(d, x, alloc(4096), 4096));
  end
endtask

// a read error on a command already cancelled raises no second fault
task automatic test_cancelled_read_error();
  setup();
  for (int round = 0; round < 3; round++) begin
    logic [39:0] a = alloc(4096);
    preload_random(a, 4096);
    inject_error(a[39:8] + 2, 1'b0);
    wait_host_idle();
    operation(OpCopy, TypeU32, 16384);
    issue(make_descriptor(8'h44, TypeU32, 256, 0, 0, 0));
    issue(copy_descriptor(a, alloc(4096), 4096));
    issue(add_descriptor(a, a, alloc(4096), 4096));
    clear_fault();
    operation(OpCopy, TypeU32, 4096);
    wait_idle();
  end
endtask

// three commands writing one sector
task automatic test_same_sector_writes();
  setup();
  for (int round = 0; round < 4; round++) begin
    logic [39:0] a = alloc(16384);
    logic [39:0] b = alloc(16384);
    logic [39:0] x = alloc(4096);
    logic [39:0] target = alloc(16384);
    preload_random(a, 16384);
    preload_random(b, 16384);
    preload_random(x, 4096);
    preload_random(target, 16384);
    wait_host_idle();
    issue(add_descriptor(a, b, target, 16384));
    issue(copy_descriptor(x, target + 40'(16384 - 4096), 4096));
    issue(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(target + 40'(16384 - 256)), random64()));
    void'(host.read(target + 40'(16384 - 256), 4, 8'h72));
  end
endtask
