// vault holds for the ordering tests
bit vault_hold_wready[NumPorts];
bit vault_hold_response_sector[logic [31:0]];
bit vault_hold_read_sector[logic [31:0]];

// engine traffic by sector
int unsigned order_engine_reads[logic [31:0]];
longint unsigned order_first_engine_write[logic [31:0]];
longint unsigned order_first_source_read[logic [31:0]];

always @(posedge clk_i) begin
  if (rst_ni) begin
    for (int port = 0; port < NumPorts; port++) begin
      automatic logic [31:0] sector = m_axi_araddr[port][39:8];
      if (m_axi_arvalid[port] && m_axi_arready[port] && m_axi_arid[port] < 6'h20) begin
        order_engine_reads[sector] = order_engine_reads.exists(sector) ?
            order_engine_reads[sector] + 1 : 1;
        if (!order_first_source_read.exists(sector)) order_first_source_read[sector] = cycle;
      end
      if (m_axi_awvalid[port] && m_axi_awready[port] && m_axi_awid[port] == 6'h00 &&
          !order_first_engine_write.exists(m_axi_awaddr[port][39:8]))
        order_first_engine_write[m_axi_awaddr[port][39:8]] = cycle;
    end
  end
end

function automatic void clear_order_monitors();
  order_engine_reads.delete();
  order_first_engine_write.delete();
  order_first_source_read.delete();
endfunction

// a buffer of whole sectors starting on the given port
function automatic logic [39:0] alloc_on_port(int unsigned bytes, int unsigned port);
  logic [39:0] addr = alloc(bytes + 256 * NumPorts, 256 * NumPorts);
  return addr + 40'(256 * port);
endfunction

function automatic int unsigned engine_reads_of(logic [39:0] addr, int unsigned sectors);
  int unsigned count = 0;
  for (int unsigned n = 0; n < sectors; n++)
    if (order_engine_reads.exists(addr[39:8] + n)) count += order_engine_reads[addr[39:8] + n];
  return count;
endfunction

// first engine write to any sector of the range, or zero when there was none
function automatic longint unsigned first_write_to(logic [39:0] addr, int unsigned sectors);
  longint unsigned first = 0;
  for (int unsigned n = 0; n < sectors; n++) begin
    logic [31:0] sector = addr[39:8] + n;
    if (order_first_engine_write.exists(sector) &&
        (first == 0 || order_first_engine_write[sector] < first))
      first = order_first_engine_write[sector];
  end
  return first;
endfunction

function automatic void hold_responses(logic [39:0] addr, int unsigned sectors, bit on);
  for (int unsigned n = 0; n < sectors; n++) begin
    if (on) vault_hold_response_sector[addr[39:8] + n] = 1'b1;
    else vault_hold_response_sector.delete(addr[39:8] + n);
  end
endfunction

// a producer whose destination writes are held at the vault, and two younger readers of it.
// rounds 0 and 1 hold the B responses of the producer's destination sectors, round 2 holds
// WREADY on the one port of a single-sector producer while the readers write elsewhere.
localparam int unsigned ForwardHoldCycles = 3000;
localparam int unsigned ForwardLinkCycles = 1000;

task automatic test_forward_hold();
  int unsigned forwarded_total = 0;
  setup();
  for (int round = 0; round < 3; round++) begin
    int unsigned length = round == 2 ? 256 : 4096;
    int unsigned sectors = length / 256;
    int unsigned held_port = 1 % NumPorts;
    int unsigned free_port = (held_port + 1) % NumPorts;
    logic [39:0] d = round == 2 ? alloc_on_port(length, held_port) : alloc(length);
    logic [39:0] s = alloc_on_port(length, int'(d[39:8] % NumPorts));
    logic [39:0] t = alloc(length);
    logic [39:0] other = round == 2 ? alloc_on_port(length, free_port) : alloc(length);
    logic [39:0] e = round == 2 ? alloc_on_port(length, free_port) : alloc(length);
    logic [39:0] f = round == 2 ? alloc_on_port(length, free_port) : alloc(length);
    longint unsigned release_cycle;
    longint unsigned copy_write;
    longint unsigned lane_write;
    int unsigned reads_held;
    int unsigned reads_seen;
    int unsigned forwarded;
    string copy_when;
    string lane_when;
    preload_operand(s, length);
    preload_operand(t, length);
    preload_operand(other, length);
    preload_random(d, length);
    preload_random(e, length);
    preload_random(f, length);
    wait_idle();
    clear_order_monitors();

    // The producer's last source sector is also held for a short while, which keeps its result
    // in the buffer until both readers have been fetched.
    vault_hold_read_sector[s[39:8]+sectors-1] = 1'b1;
    if (round == 2) vault_hold_wready[held_port] = 1'b1;
    else hold_responses(d, sectors, 1'b1);
    if (round == 1) issue(lane_descriptor(s, t, d, length));
    else issue(copy_descriptor(s, d, length));
    issue(copy_descriptor(d, e, length));
    issue(lane_descriptor(other, d, f, length));
    wait_host_idle();
    repeat (ForwardLinkCycles) @(posedge clk_i);
    vault_hold_read_sector.delete(s[39:8] + sectors - 1);
    repeat (ForwardHoldCycles - ForwardLinkCycles) @(posedge clk_i);
    release_cycle = cycle;
    reads_held = engine_reads_of(d, sectors);
    vault_hold_wready[held_port] = 1'b0;
    hold_responses(d, sectors, 1'b0);
    wait_idle();

    reads_seen = engine_reads_of(d, sectors);
    forwarded = 2 * sectors > reads_seen ? 2 * sectors - reads_seen : 0;
    forwarded_total += forwarded;
    copy_write = first_write_to(e, sectors);
    lane_write = first_write_to(f, sectors);
    copy_when = copy_write != 0 && copy_write < release_cycle ? "before" : "after";
    lane_when = lane_write != 0 && lane_write < release_cycle ? "before" : "after";
    $display("round %0d: %0d of %0d reader sectors read from the vault (%0d while held)", round,
             reads_seen, 2 * sectors, reads_held);
    $display("round %0d: first copy write %s the release, first lane write %s it", round,
             copy_when, lane_when);
    if (copy_write == 0 || lane_write == 0) tb_error("a reader never wrote its destination");

    // The producer is short of data-complete for the whole hold, and its result stays in the
    // buffer while its source read is held. Both readers are fetched in that window, so the
    // copy's source and the lane reader's source B link in every sector.
    if (reads_held != 0)
      tb_error($sformatf("round %0d: %0d reads of the producer's destination while it was held",
                         round, reads_held));
    if (forwarded < 2 * sectors)
      tb_error($sformatf("round %0d: %0d reader sectors linked, expected at least %0d", round,
                         forwarded, 2 * sectors));
  end
  $display("MEASURE forwarded_sectors %0d", forwarded_total);
endtask

// a read error on the producer's source after the readers may have taken its other sectors,
// on three latency ranges with a reset between them
localparam int unsigned ErrorHoldCycles = 2500;

task automatic test_forward_error();
  int unsigned ranges[3][2] = '{'{1, 4}, '{20, 80}, '{100, 250}};
  int unsigned length = 4096;
  logic [39:0] s = alloc(length);
  logic [39:0] d = alloc(length);
  logic [39:0] other = alloc(length);
  logic [39:0] e = alloc(length);
  logic [39:0] f = alloc(length);
  logic [39:0] x = alloc(length);
  logic [39:0] y = alloc(length);
  logic [39:0] g = alloc(length);
  logic [31:0] bad_sector = s[39:8] + 12;
  logic [255:0] first_records[int unsigned];
  logic [255:0] first_image[logic [34:0]];
  logic [255:0] start_image[logic [34:0]];
  bit start_touched[logic [34:0]];
  logic [15:0] first_tag;
  setup();
  preload_operand(s, length);
  preload_operand(other, length);
  preload_random(d, length);
  preload_random(e, length);
  preload_random(f, length);
  preload_random(x, length);
  preload_random(y, length);
  preload_random(g, length);
  inject_error(bad_sector, 1'b0);
  wait_idle();
  start_image = image;
  start_touched = touched;
  first_tag = next_tag;

  foreach (ranges[round]) begin
    int unsigned reads_seen;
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

    next_tag = first_tag;
    vault_hold_read_sector[bad_sector] = 1'b1;
    issue(copy_descriptor(s, d, length));
    issue(copy_descriptor(d, e, length));
    issue(lane_descriptor(other, d, f, length));
    issue(copy_descriptor(x, y, length));
    wait_host_idle();
    repeat (ErrorHoldCycles) @(posedge clk_i);
    reads_seen = engine_reads_of(d, length / 256);
    vault_hold_read_sector.delete(bad_sector);
    wait_halted();
    issue(copy_descriptor(other, x, length));
    clear_fault();
    issue(copy_descriptor(d, g, length));
    wait_idle();
    if (first_write_to(d, 16) != 0 || first_write_to(e, 16) != 0 || first_write_to(f, 16) != 0 ||
        first_write_to(x, 16) != 0 || first_write_to(y, 16) != 0)
      tb_error("a faulting or cancelled command wrote to the vault");
    $display("latency %0d to %0d: %0d of %0d reader sectors read from the vault before the error",
             ranges[round][0], ranges[round][1], reads_seen, 2 * length / 256);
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

// accesses that meet nothing pending, behind a host write waiting on a command's destination.
// the command's first source sector is held at the vault for WaitHoldCycles, so the waiting
// write stays held at least that long. A later access passes when it finishes within half of
// that time of the same access without the waiting write, a margin far above the latency
// spread of either run.
localparam int unsigned WaitHoldCycles = 4000;

class later_access;
  string name;
  host_txn txn;
  longint unsigned done_cycle;
  logic [39:0] source = '0;
endclass

task automatic test_host_wait_disjoint();
  longint unsigned baseline[string];
  host.stall_pct = 0;
  host.gap_max = 0;
  setup();
  preload_random(HostBase, 16384);
  for (int phase = 0; phase < 2; phase++) begin
    logic [39:0] long_src = alloc(4096);
    logic [39:0] range = alloc(4096);
    logic [39:0] copy_src = alloc(4096);
    logic [39:0] copy_dst = alloc(4096);
    later_access later[$];
    host_txn waiting;
    longint unsigned start;
    longint unsigned release_cycle;
    preload_random(long_src, 4096);
    preload_random(range, 4096);
    preload_random(copy_src, 4096);
    preload_random(copy_dst, 4096);
    wait_idle();
    clear_order_monitors();

    vault_hold_read_sector[long_src[39:8]] = 1'b1;
    issue(copy_descriptor(long_src, range, 4096));
    wait_host_idle();
    repeat (50) @(posedge clk_i);
    if (phase == 1) begin
      logic [511:0] data[$];
      logic [63:0] strb[$];
      data.push_back({16{$urandom}});
      strb.push_back('1);
      waiting = host.write(range + 40'h140, data, strb, 8'h41);
      repeat (4) @(posedge clk_i);
    end

    // the same later accesses in both phases
    start = cycle;
    for (int i = 0; i < 4; i++) begin
      later_access access = new();
      logic [511:0] data[$];
      logic [63:0] strb[$];
      for (int beat = 0; beat <= i; beat++) begin
        data.push_back({16{$urandom}});
        strb.push_back('1);
      end
      access.name = $sformatf("write %0d", i);
      access.txn = host.write(HostBase + 40'h2000 + 40'(1024 * i + 4096 * phase), data, strb,
                              8'(8'h42 + i % 2));
      later.push_back(access);
    end
    for (int i = 0; i < 4; i++) begin
      later_access access = new();
      access.name = $sformatf("read %0d", i);
      access.txn = host.read(HostBase + 40'(1024 * i), 1 + i, 8'(8'h44 + i % 2));
      later.push_back(access);
    end
    // an id of its own, because responses of one id keep their order
    begin
      later_access access = new();
      logic [511:0] data[$];
      logic [63:0] strb[$];
      data.push_back(copy_descriptor(copy_src, copy_dst, 4096));
      data[0][47:32] = next_tag++;
      strb.push_back('1);
      mark_touched(copy_dst, 4096);
      access.name = "descriptor";
      access.source = copy_src;
      access.txn = host.write(ApertureBase + 40'h40, data, strb, 8'h46);
      later.push_back(access);
    end

    // release the long command's source after the hold, whatever the later accesses do
    release_cycle = 0;
    fork
      begin
        while (cycle < start + WaitHoldCycles) @(posedge clk_i);
        release_cycle = cycle;
        vault_hold_read_sector.delete(long_src[39:8]);
        if (phase == 1 && waiting.done)
          tb_error("host write completed before the command it waits for had read its source");
      end
      begin
        bit all_done;
        do begin
          @(posedge clk_i);
          all_done = 1'b1;
          foreach (later[i]) begin
            if (later[i].txn.done && later[i].done_cycle == 0) later[i].done_cycle = cycle;
            if (!later[i].txn.done) all_done = 1'b0;
          end
        end while (!all_done);
      end
    join
    wait_idle();

    foreach (later[i]) begin
      longint unsigned took = later[i].done_cycle - start;
      if (later[i].source != 0) begin
        logic [31:0] sector = later[i].source[39:8];
        longint unsigned fetch = order_first_source_read.exists(sector) ?
            order_first_source_read[sector] - start : 0;
        if (phase == 0) baseline["fetch"] = fetch;
        else begin
          $display("MEASURE host_wait_fetch %0d baseline %0d", fetch, baseline["fetch"]);
          if (fetch == 0 || fetch > baseline["fetch"] + WaitHoldCycles / 2)
            tb_error($sformatf("later command's first read %0d cycles after the accesses, %0d without the waiting write",
                               fetch, baseline["fetch"]));
        end
      end
      if (phase == 0) begin
        baseline[later[i].name] = took;
      end else begin
        $display("MEASURE host_wait_%s %0d baseline %0d", later[i].name, took,
                 baseline[later[i].name]);
        if (took > baseline[later[i].name] + WaitHoldCycles / 2)
          tb_error($sformatf("%s took %0d cycles behind the waiting write, %0d without it",
                             later[i].name, took, baseline[later[i].name]));
      end
    end
    if (phase == 1) begin
      if (!waiting.done) tb_error("waiting write never completed");
      $display("waiting write done, hold released at %0d cycles", release_cycle - start);
    end
  end

  // the waiting write was held by a hazard, so HOST_HELD counted it
  begin
    longint unsigned held;
    read_counter(RegHostHeld, held);
    if (held == 0) tb_error("HOST_HELD is zero after a host write waited on a command");
  end
endtask
