// port monitors for the target tests
bit measure_on;
longint unsigned port_engine_beats[NumPorts];
longint unsigned port_host_beats[NumPorts];
longint unsigned port_rready_low[NumPorts];
longint unsigned all_beats;
longint unsigned first_read_beat;
longint unsigned last_write_beat;
longint unsigned last_sector_write_beat;
longint unsigned beats_to_last_sector_write;
bit read_beat_seen;
logic [5:0] port_write_ids[NumPorts][$];

// first beat of watched engine reads, by sector address
bit watch_sector[logic [31:0]];
longint unsigned sector_first_beat[logic [31:0]];
logic [31:0] engine_read_sector[NumPorts][32];

// host read latency, for watched reads of one sector piece only. The first host beat of such a
// read needs beats 0 and 1 of its piece.
bit watch_host_read[logic [39:0]];
logic [39:0] host_read_order[int unsigned][$];
longint unsigned host_ar_cycle[logic [39:0]];
longint unsigned host_valid_cycle[logic [39:0]];
longint unsigned piece_arvalid_cycle[logic [39:0]];
longint unsigned piece_ar_cycle[logic [39:0]];
longint unsigned piece_stalls_at_ar[logic [39:0]];
longint unsigned needed_valid_cycle[logic [39:0]];
longint unsigned needed_stalls[logic [39:0]];
logic [39:0] piece_order[NumPorts][64][$];
int unsigned piece_beats[NumPorts][64];
longint unsigned port_stall_cycles[NumPorts];
logic [511:0] pending_copies[$];

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    host_read_order.delete();
    foreach (port_write_ids[port]) port_write_ids[port].delete();
    foreach (piece_order[port, id]) begin
      piece_order[port][id].delete();
      piece_beats[port][id] = 0;
    end
  end else begin
    if (s_axi_arvalid && s_axi_arready) begin
      host_read_order[s_axi_arid].push_back(s_axi_araddr);
      if (watch_host_read.exists(s_axi_araddr)) host_ar_cycle[s_axi_araddr] = cycle;
    end
    if (s_axi_rvalid && host_read_order.exists(s_axi_rid) && host_read_order[s_axi_rid].size() > 0)
    begin
      automatic logic [39:0] head = host_read_order[s_axi_rid][0];
      if (watch_host_read.exists(head) && !host_valid_cycle.exists(head))
        host_valid_cycle[head] = cycle;
      if (s_axi_rready && s_axi_rlast) void'(host_read_order[s_axi_rid].pop_front());
    end

    for (int port = 0; port < NumPorts; port++) begin
      automatic bit stalled = m_axi_rvalid[port] && !m_axi_rready[port];
      automatic logic [5:0] rid = m_axi_rid[port];
      if (m_axi_arvalid[port] && m_axi_arready[port]) begin
        automatic logic [39:0] addr = m_axi_araddr[port];
        if (m_axi_arid[port] < 6'h20) begin
          engine_read_sector[port][m_axi_arid[port]] = addr[39:8];
        end else begin
          piece_order[port][m_axi_arid[port]].push_back(addr);
          if (watch_host_read.exists(addr)) begin
            piece_ar_cycle[addr] = cycle;
            piece_stalls_at_ar[addr] = port_stall_cycles[port] + longint'(stalled);
          end
        end
      end
      if (m_axi_rvalid[port] && rid < 6'h20) begin
        automatic logic [31:0] sector = engine_read_sector[port][rid[4:0]];
        if (m_axi_rready[port] && watch_sector.exists(sector) && !sector_first_beat.exists(sector))
          sector_first_beat[sector] = cycle;
      end else if (m_axi_rvalid[port] && piece_order[port][rid].size() > 0) begin
        automatic logic [39:0] piece = piece_order[port][rid][0];
        if (watch_host_read.exists(piece) && piece_beats[port][rid] == 1 &&
            !needed_valid_cycle.exists(piece)) begin
          needed_valid_cycle[piece] = cycle;
          needed_stalls[piece] = port_stall_cycles[port];
        end
        if (m_axi_rready[port]) begin
          piece_beats[port][rid]++;
          if (m_axi_rlast[port]) begin
            piece_beats[port][rid] = 0;
            void'(piece_order[port][rid].pop_front());
          end
        end
      end
      port_stall_cycles[port] += longint'(stalled);
      if (m_axi_arvalid[port] && m_axi_arid[port] >= 6'h20 &&
          watch_host_read.exists(m_axi_araddr[port]) &&
          !piece_arvalid_cycle.exists(m_axi_araddr[port]))
        piece_arvalid_cycle[m_axi_araddr[port]] = cycle;
      if (m_axi_awvalid[port] && m_axi_awready[port])
        port_write_ids[port].push_back(m_axi_awid[port]);
    end

    if (measure_on) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (m_axi_rvalid[port] && m_axi_rready[port]) begin
          if (m_axi_rid[port] < 6'h20) port_engine_beats[port]++;
          else port_host_beats[port]++;
          all_beats++;
          if (!read_beat_seen) first_read_beat = cycle;
          read_beat_seen = 1'b1;
        end
        if (m_axi_rvalid[port] && !m_axi_rready[port]) port_rready_low[port]++;
        if (m_axi_wvalid[port] && m_axi_wready[port]) begin
          automatic bit host_beat = port_write_ids[port].size() > 0 && port_write_ids[port][0] >= 6'h20;
          if (host_beat) port_host_beats[port]++;
          else port_engine_beats[port]++;
          all_beats++;
          last_write_beat = cycle;
          if (port_write_ids[port].size() > 0 && port_write_ids[port][0] == 6'h00)
            last_sector_write_beat = cycle;
        end
      end
      if (last_sector_write_beat == cycle) beats_to_last_sector_write = all_beats;
    end

    for (int port = 0; port < NumPorts; port++)
    if (m_axi_wvalid[port] && m_axi_wready[port] && m_axi_wlast[port] &&
        port_write_ids[port].size() > 0)
      void'(port_write_ids[port].pop_front());
  end
end

function automatic void clear_measurements();
  foreach (port_engine_beats[port]) begin
    port_engine_beats[port] = 0;
    port_host_beats[port] = 0;
    port_rready_low[port] = 0;
  end
  all_beats = 0;
  read_beat_seen = 1'b0;
  first_read_beat = 0;
  last_write_beat = 0;
  last_sector_write_beat = 0;
  beats_to_last_sector_write = 0;
endfunction

function automatic void report_target(string name, real figure, real limit, bit at_least);
  $display("TARGET %s %0.4f %0.4f", name, figure, limit);
  if (at_least ? figure < limit : figure > limit)
    tb_error($sformatf("target %s missed: %0.4f against %0.4f", name, figure, limit));
endfunction

// lanes active on 24 queued 16 KiB binary32 adds, with the ring on a data port
task automatic test_target_lanes();
  int unsigned align = $test$plusargs("ALIGNED") ? 8192 : 256;
  logic [39:0] a_list[24];
  logic [39:0] b_list[24];
  logic [39:0] d_list[24];
  logic [39:0] a0;
  logic [39:0] b0;
  longint unsigned lanes_active;
  longint unsigned operand_wait;
  longint unsigned start;
  int unsigned most_rready_low = 0;
  real figure;
  logic [39:0] ring = alloc(256 * 4) + 40'(256 * 5);
  consumer_period = 40;
  setup(4, ring);
  for (int i = 0; i < 24; i++) begin
    a_list[i] = alloc(16384, align);
    b_list[i] = alloc(16384, align);
    d_list[i] = alloc(16384, align);
    preload_floats(a_list[i], 16384, 1'b0);
    preload_floats(b_list[i], 16384, 1'b0);
  end
  a0 = a_list[0];
  b0 = b_list[0];
  wait_host_idle();
  apb.write(RegControl, 32'h2);
  watch_sector[a0[39:8]] = 1'b1;
  watch_sector[b0[39:8]] = 1'b1;
  clear_measurements();
  measure_on = 1'b1;
  for (int i = 0; i < 24; i++)
    issue(make_descriptor(OpFadd, TypeF32, 16384, 64'(a_list[i]), 64'(b_list[i]), 64'(d_list[i])),
          1'b0);
  wait_idle();
  measure_on = 1'b0;
  read_counter(RegLanesActive, lanes_active);
  read_counter(RegLanesOperandWait, operand_wait);
  if (!sector_first_beat.exists(a0[39:8]) || !sector_first_beat.exists(b0[39:8])) begin
    tb_error("first operand sectors never read");
    return;
  end
  start = sector_first_beat[a0[39:8]] > sector_first_beat[b0[39:8]] ?
      sector_first_beat[a0[39:8]] : sector_first_beat[b0[39:8]];
  foreach (port_rready_low[port])
  if (port_rready_low[port] > most_rready_low) most_rready_low = port_rready_low[port];
  // the window runs to the last result beat out of the lanes, which the ports bound by the last
  // beat of an engine sector write; the completion records after it are not lane data
  $display("LANES_ACTIVE %0d, LANES_OPERAND_WAIT %0d, window %0d to %0d, last record beat %0d, most RREADY-low cycles %0d",
           lanes_active, operand_wait, start, last_sector_write_beat, last_write_beat,
           most_rready_low);
  if (lanes_active != 24 * 64)
    tb_error($sformatf("LANES_ACTIVE %0d, the commands computed %0d sectors", lanes_active, 24 * 64));
  $display("MEASURE lanes_active_to_last_record %0.4f",
           real'(lanes_active) / real'(last_write_beat - start + 1));
  figure = real'(lanes_active) / real'(last_sector_write_beat - start + 1);
  report_target(align == 8192 ? "lanes_active_aligned" : "lanes_active", figure, 0.90, 1'b1);
endtask

// vault data-beat slots on a 16 KiB copy stream, ring on a data port
task automatic test_target_copy();
  real figure;
  logic [39:0] ring = alloc(256 * 8) + 40'(256 * 3);
  consumer_period = 40;
  setup(6, ring);
  clear_measurements();
  measure_on = 1'b1;
  repeat (48) operation(OpCopy, TypeU32, 16384);
  wait_idle();
  measure_on = 1'b0;
  // the window ends with the last sector write; the record of the last command follows its
  // write responses and is reported apart
  figure = real'(beats_to_last_sector_write) /
      (32.0 * real'(last_sector_write_beat - first_read_beat + 1));
  $display("%0d beats from cycle %0d to the last sector write beat at %0d, %0d to the last record beat at %0d",
           beats_to_last_sector_write, first_read_beat, last_sector_write_beat, all_beats,
           last_write_beat);
  $display("MEASURE copy_beat_slots_to_last_record %0.4f",
           real'(all_beats) / (32.0 * real'(last_write_beat - first_read_beat + 1)));
  report_target("copy_beat_slots", figure, 0.85, 1'b1);
endtask

// added latency of host reads with no hazard
localparam int HostAddedLimit = 4;
logic [39:0] measured_reads[$];
host_txn measured_txns[$];
logic [39:0] next_measured = HostBase + 40'h20_0000;
logic [7:0] next_measured_id = 8'h80;

// every measured read has an id of its own, so that it never waits behind an earlier read of its id
function automatic void measured_read(int unsigned bytes);
  logic [39:0] addr = next_measured;
  next_measured += 40'd256;
  watch_host_read[addr] = 1'b1;
  measured_reads.push_back(addr);
  measured_txns.push_back(host.read(addr, bytes / 64, next_measured_id));
  next_measured_id = next_measured_id == 8'hFF ? 8'h80 : next_measured_id + 1;
endfunction

// host AR to vault ARVALID, RREADY-low cycles before the needed beat, needed beat to host RVALID
function automatic bit read_latency(logic [39:0] addr, output int terms[3]);
  if (!host_ar_cycle.exists(addr) || !piece_arvalid_cycle.exists(addr) ||
      !piece_ar_cycle.exists(addr) || !needed_valid_cycle.exists(addr) ||
      !host_valid_cycle.exists(addr)) begin
    tb_error($sformatf("host read %h not measured", addr));
    return 1'b0;
  end
  terms[0] = int'(piece_arvalid_cycle[addr] - host_ar_cycle[addr]);
  terms[1] = int'(needed_stalls[addr] - piece_stalls_at_ar[addr]);
  terms[2] = int'(host_valid_cycle[addr] - needed_valid_cycle[addr]);
  return 1'b1;
endfunction

function automatic void report_latency_phase(string phase, int unsigned first, ref int most);
  int unsigned count = 0;
  int unsigned over = 0;
  longint sums[4];
  int worst[4];
  foreach (sums[k]) begin
    sums[k]  = 0;
    worst[k] = -1000;
  end
  for (int i = first; i < measured_reads.size(); i++) begin
    logic [39:0] addr = measured_reads[i];
    int terms[3];
    int parts[4];
    if (!read_latency(addr, terms)) continue;
    parts = '{terms[0], terms[1], terms[2], terms[0] + terms[1] + terms[2]};
    $display("host read %h %s: ar_to_arvalid %0d rready_low %0d r_to_host %0d added %0d", addr,
             phase, parts[0], parts[1], parts[2], parts[3]);
    foreach (parts[k]) begin
      sums[k] += longint'(parts[k]);
      if (parts[k] > worst[k]) worst[k] = parts[k];
    end
    if (parts[3] > HostAddedLimit) over++;
    count++;
  end
  if (count == 0) begin
    tb_error($sformatf("no host read measured in phase %s", phase));
    return;
  end
  $display("MEASURE host_latency_%s ar_to_arvalid %0.2f/%0d rready_low %0.2f/%0d r_to_host %0.2f/%0d added %0.2f/%0d (mean/worst of %0d reads, %0d above %0d)",
           phase, real'(sums[0]) / count, worst[0], real'(sums[1]) / count, worst[1],
           real'(sums[2]) / count, worst[2], real'(sums[3]) / count, worst[3], count, over,
           HostAddedLimit);
  if (worst[3] > most) most = worst[3];
  report_target($sformatf("host_read_added_cycles_%s", phase), real'(worst[3]),
                real'(HostAddedLimit), 1'b0);
endfunction

// 16 KiB adds until the measured reads are done, so that no measured read meets an idle engine
bit latency_load_stop;

task automatic latency_load();
  while (!latency_load_stop) operation(OpAdd, TypeI32, 16384);
endtask

task automatic wait_measured_done();
  foreach (measured_txns[i]) while (!measured_txns[i].done) @(posedge clk_i);
endtask

function automatic void require_engine_load(string phase, longint unsigned cycles);
  longint unsigned least = port_engine_beats[0];
  foreach (port_engine_beats[port])
  if (port_engine_beats[port] < least) least = port_engine_beats[port];
  $display("MEASURE engine_load_%s least port %0d engine beats in %0d cycles", phase, least,
           cycles);
  if (least < cycles / 4)
    tb_error($sformatf("%s: a port carried %0d engine beats in %0d cycles, no full engine load",
                       phase, least, cycles));
endfunction

task automatic test_target_host_latency();
  int most = -1000;
  int unsigned first;
  host.stall_pct = 0;
  setup();
  preload_random(HostBase + 40'h20_0000, 256 * 2048);
  wait_host_idle();

  // idle
  first = measured_reads.size();
  for (int i = 0; i < 32; i++) begin
    measured_read(i % 2 ? 256 : 64);
    repeat (300) @(posedge clk_i);
  end
  wait_host_idle();
  report_latency_phase("idle", first, most);

  // under a full engine load
  first = measured_reads.size();
  latency_load_stop = 1'b0;
  fork
    latency_load();
    begin
      longint unsigned start;
      repeat (1000) @(posedge clk_i);
      clear_measurements();
      measure_on = 1'b1;
      start = cycle;
      for (int i = 0; i < 64; i++) begin
        repeat (40 + $urandom % 40) @(posedge clk_i);
        measured_read(i % 2 ? 256 : 64);
      end
      wait_measured_done();
      measure_on = 1'b0;
      latency_load_stop = 1'b1;
      require_engine_load("loaded", cycle - start);
    end
  join
  wait_idle();
  report_latency_phase("loaded", first, most);

  // behind a held access, and behind reads of other ids
  first = measured_reads.size();
  for (int i = 0; i < 8; i++) begin
    logic [39:0] d = alloc(16384);
    operation(OpCopy, TypeU32, 16384);
    void'(host.read(d, 4, 8'h20));
    issue(copy_descriptor(alloc(16384), d, 16384));
    void'(host.read(d, 4, 8'h21));
    repeat (20) @(posedge clk_i);
    for (int id = 0; id < 8; id++) void'(host.read(HostBase + 40'(64 * ($urandom % 256)), 1, 8'(id)));
    measured_read(i % 2 ? 256 : 64);
    measured_read(64);
    wait_idle();
  end
  report_latency_phase("behind_held_and_other_ids", first, most);
  $display("MEASURE host_read_added_cycles %0d", most);
endtask

// host share of each target port under a full engine load
task automatic test_target_host_share();
  int unsigned bytes = $test$plusargs("HOST_256") ? 256 : 64;
  int unsigned target_ports[] = '{0, 4, 9, 13, 18, 22, 27, 31};
  int unsigned window = 3000;
  longint unsigned start;
  logic [39:0] next_write = HostBase + 40'h100_0000;
  bit window_done = 1'b0;
  real least = 1.0;
  vault_latency_min = 100;
  vault_latency_max = 250;
  host.stall_pct = 0;
  host.gap_max = 0;
  setup();
  preload_random(HostBase, 65536);
  fork
    while (!window_done) operation(OpCopy, TypeU32, 16384);
    begin
      repeat (1500) @(posedge clk_i);
      clear_measurements();
      measure_on = 1'b1;
      start = cycle;

      // reads from a preloaded window, writes each to a place of its own
      while (cycle < start + window) begin
        while (host.read_queue.size() < 16 || host.write_queue.size() < 16) begin
          int unsigned port = target_ports[$urandom%target_ports.size()];
          logic [39:0] offset = 40'(port * 256 + (bytes == 64 ? 64 * ($urandom % 4) : 0));
          if (host.read_queue.size() < 16) begin
            void'(host.read(HostBase + 40'(8192 * ($urandom % 8)) + offset, bytes / 64,
                            8'($urandom % 8)));
          end else begin
            host_write_beats(next_write + offset, bytes / 64, 8'(8 + $urandom % 8));
            next_write += 40'd8192;
          end
        end
        @(posedge clk_i);
      end
      measure_on  = 1'b0;
      window_done = 1'b1;
    end
  join
  foreach (target_ports[i]) begin
    int unsigned port = target_ports[i];
    real share = real'(port_host_beats[port]) /
        real'(port_host_beats[port] + port_engine_beats[port] + 1);
    $display("port %0d: %0d host beats, %0d engine beats", port, port_host_beats[port],
             port_engine_beats[port]);
    if (port_engine_beats[port] < window / 4)
      tb_error($sformatf("port %0d engine beats %0d, no full engine load", port,
                         port_engine_beats[port]));
    if (share < least) least = share;
  end
  report_target($sformatf("host_share_%0d", bytes), least, 0.125, 1'b1);
endtask

// pass-through read bandwidth with an idle engine
task automatic test_passthrough();
  int unsigned sizes[] = '{64, 256};
  vault_latency_min = 100;
  vault_latency_max = 250;
  host.stall_pct = 0;
  host.gap_max = 0;
  setup();
  preload_random(HostBase, 65536);
  wait_host_idle();
  foreach (sizes[i]) begin
    longint unsigned start = cycle;
    longint unsigned bytes = 0;
    for (int n = 0; n < 1024; n++) begin
      logic [39:0] addr = HostBase + 40'(256 * ($urandom % 256)) +
          40'(sizes[i] == 64 ? 64 * ($urandom % 4) : 0);
      void'(host.read(addr, sizes[i] / 64, 8'($urandom % 16)));
      bytes += sizes[i];
    end
    wait_host_idle();
    $display("MEASURE passthrough_%0d %0.2f", sizes[i], real'(bytes) / real'(cycle - start));
  end
endtask

// no lost w beat slot between consecutive sectors of a copy stream
int unsigned wgap_cycles[NumPorts];
int unsigned wgap_run[NumPorts];
int unsigned wgap_longest_run[NumPorts];
bit wgap_on;
longint unsigned command_release[int unsigned];
int unsigned sector_command[logic [31:0]];
int unsigned command_sources_left[int unsigned];
int unsigned port_bursts_done[NumPorts];
int unsigned port_burst_command[NumPorts][$];
bit port_in_gap[NumPorts];
logic [5:0] wgap_write_ids[NumPorts][$];
localparam int unsigned WriteAllowance = 16;

// The burst ids are kept apart from the port monitors, because their queue may be popped
// before this block runs in the same cycle.
always @(posedge clk_i) begin
  if (rst_ni && wgap_on) begin
    for (int port = 0; port < NumPorts; port++) begin
      automatic bit engine_burst;
      if (m_axi_awvalid[port] && m_axi_awready[port])
        wgap_write_ids[port].push_back(m_axi_awid[port]);
      engine_burst = wgap_write_ids[port].size() > 0 && wgap_write_ids[port][0] == 6'h00;

      if (m_axi_rvalid[port] && m_axi_rready[port] && m_axi_rlast[port] && m_axi_rid[port] < 6'h20)
      begin
        automatic logic [31:0] sector = engine_read_sector[port][m_axi_rid[port][4:0]];
        if (sector_command.exists(sector)) begin
          automatic int unsigned command = sector_command[sector];
          command_sources_left[command]--;
          if (command_sources_left[command] == 0) command_release[command] = cycle;
        end
      end
      if (m_axi_wvalid[port]) port_in_gap[port] = 1'b0;
      else if (port_in_gap[port] && port_bursts_done[port] < port_burst_command[port].size()) begin
        automatic int unsigned command = port_burst_command[port][port_bursts_done[port]];
        automatic bit released = 1'b1;
        automatic longint unsigned due = 0;
        for (int older = 0; older <= int'(command); older++) begin
          if (!command_release.exists(older)) released = 1'b0;
          else if (command_release[older] > due) due = command_release[older];
        end
        if (released && cycle > due + WriteAllowance) wgap_cycles[port]++;
      end

      // engine beats while wvalid stays high
      if (!m_axi_wvalid[port]) wgap_run[port] = 0;
      else if (m_axi_wready[port] && engine_burst) wgap_run[port]++;
      if (wgap_run[port] > wgap_longest_run[port]) wgap_longest_run[port] = wgap_run[port];

      if (m_axi_wvalid[port] && m_axi_wready[port] && m_axi_wlast[port] &&
          wgap_write_ids[port].size() > 0) begin
        if (engine_burst) begin
          port_bursts_done[port]++;
          port_in_gap[port] = 1'b1;
        end
        void'(wgap_write_ids[port].pop_front());
      end
    end
  end
end

task automatic test_wgap();
  int unsigned commands = 24;
  int unsigned bytes = 16384;
  int unsigned total = 0;
  logic [39:0] ring = alloc(256 * 4);
  void'($value$plusargs("WGAP_BYTES=%d", bytes));
  vault_latency_min = 0;
  vault_latency_max = 0;
  vault_stall_pct = 0;
  host.stall_pct = 0;
  consumer_period = 40;
  setup(6, ring);
  for (int command = 0; command < int'(commands); command++) begin
    logic [39:0] src = alloc(bytes, 8192);
    logic [39:0] dst = alloc(bytes, 8192);
    preload_random(src, bytes);
    command_sources_left[command] = bytes / 256;
    for (int sector = 0; sector < int'(bytes / 256); sector++) begin
      logic [31:0] src_sector = src[39:8] + 32'(sector);
      logic [31:0] dst_sector = dst[39:8] + 32'(sector);
      sector_command[src_sector] = command;
      port_burst_command[dst_sector[PortBits-1:0]].push_back(command);
    end
    pending_copies.push_back(copy_descriptor(src, dst, bytes));
  end
  wait_host_idle();
  wgap_on = 1'b1;
  foreach (pending_copies[i]) issue(pending_copies[i]);
  wait_idle();
  wgap_on = 1'b0;
  foreach (wgap_cycles[port]) begin
    total += wgap_cycles[port];
    if (wgap_cycles[port] > 0)
      tb_error($sformatf("vault %0d lost %0d w beat slots between sectors", port,
                         wgap_cycles[port]));
    if (port_bursts_done[port] != port_burst_command[port].size())
      tb_error($sformatf("vault %0d wrote %0d engine bursts, expected %0d", port,
                         port_bursts_done[port], port_burst_command[port].size()));
    $display("MEASURE wgap_longest_run_%0d %0d", port, wgap_longest_run[port]);
  end
  $display("MEASURE wgap_cycles %0d", total);
endtask

// the same terms for 64-B reads alone, one phase at a time
task automatic test_host_latency_phases();
  int most = -1000;
  int unsigned first;
  host.stall_pct = 0;
  setup();
  preload_random(HostBase + 40'h20_0000, 256 * 2048);
  wait_host_idle();

  // idle
  first = measured_reads.size();
  for (int i = 0; i < 16; i++) begin
    measured_read(64);
    repeat (300) @(posedge clk_i);
  end
  wait_host_idle();
  report_latency_phase("idle", first, most);

  // under a full engine load
  first = measured_reads.size();
  latency_load_stop = 1'b0;
  fork
    latency_load();
    begin
      longint unsigned start;
      repeat (1000) @(posedge clk_i);
      clear_measurements();
      measure_on = 1'b1;
      start = cycle;
      for (int i = 0; i < 32; i++) begin
        repeat (40 + $urandom % 40) @(posedge clk_i);
        measured_read(64);
      end
      wait_measured_done();
      measure_on = 1'b0;
      latency_load_stop = 1'b1;
      require_engine_load("loaded", cycle - start);
    end
  join
  wait_idle();
  report_latency_phase("loaded", first, most);

  // behind a read held on a queued command's destination
  first = measured_reads.size();
  for (int i = 0; i < 8; i++) begin
    logic [39:0] d = alloc(16384);
    operation(OpCopy, TypeU32, 16384);
    issue(copy_descriptor(alloc(16384), d, 16384));
    void'(host.read(d, 1, 8'h20));
    repeat (4) @(posedge clk_i);
    measured_read(64);
    wait_idle();
  end
  report_latency_phase("behind_held", first, most);

  // behind reads of other ids
  first = measured_reads.size();
  for (int i = 0; i < 8; i++) begin
    for (int id = 0; id < 8; id++) void'(host.read(HostBase + 40'(64 * ($urandom % 256)), 1, 8'(id)));
    measured_read(64);
    wait_idle();
  end
  report_latency_phase("behind_other_ids", first, most);
  $display("MEASURE host_read_added_cycles_64 %0d", most);
endtask

// host share on two ports, so that the host port's width is not the limit. reads and writes
// are queued independently at up to 0.4 host beats per cycle per port, well above the one in
// eight that the target guarantees, while the copy stream keeps every port busy
task automatic test_target_host_share_ports();
  int unsigned bytes = $test$plusargs("HOST_256") ? 256 : 64;
  int unsigned target_ports[2] = '{1 % NumPorts, (NumPorts / 2 + 1) % NumPorts};
  int unsigned window = 3000;
  int unsigned per_mille = bytes == 64 ? 200 : 50;
  longint unsigned offered[NumPorts];
  longint unsigned start;
  logic [39:0] next_write = HostBase + 40'h100_0000;
  bit window_done = 1'b0;
  real least = 1.0;
  vault_latency_min = 100;
  vault_latency_max = 250;
  host.stall_pct = 0;
  host.gap_max = 0;
  setup();
  preload_random(HostBase, 65536);
  foreach (offered[port]) offered[port] = 0;
  fork
    while (!window_done) operation(OpCopy, TypeU32, 16384);
    begin
      repeat (1500) @(posedge clk_i);
      clear_measurements();
      measure_on = 1'b1;
      start = cycle;
      while (cycle < start + window) begin
        for (int write = 0; write < 2; write++) begin
          int unsigned port = target_ports[$urandom%2];
          logic [39:0] offset = 40'(port * 256 + (bytes == 64 ? 64 * ($urandom % 4) : 0));
          if ($urandom % 1000 >= per_mille) continue;
          if (write == 0 && host.read_queue.size() < 16) begin
            void'(host.read(HostBase + 40'(256 * NumPorts * ($urandom % 8)) + offset, bytes / 64,
                            8'($urandom % 8)));
            offered[port] += bytes / 32;
          end
          if (write == 1 && host.write_queue.size() < 16) begin
            host_write_beats(next_write + offset, bytes / 64, 8'(8 + $urandom % 8));
            next_write += 40'(256 * NumPorts);
            offered[port] += bytes / 32;
          end
        end
        @(posedge clk_i);
      end
      measure_on  = 1'b0;
      window_done = 1'b1;
    end
  join
  foreach (target_ports[i]) begin
    int unsigned port = target_ports[i];
    real share = real'(port_host_beats[port]) /
        real'(port_host_beats[port] + port_engine_beats[port] + 1);
    $display("port %0d: %0d host beats of %0d offered, %0d engine beats", port,
             port_host_beats[port], offered[port], port_engine_beats[port]);
    if (port_engine_beats[port] < window / 4)
      tb_error($sformatf("port %0d engine beats %0d, no full engine load", port,
                         port_engine_beats[port]));
    if (share < least) least = share;
  end
  report_target($sformatf("host_share_ports_%0d", bytes), least, 0.125, 1'b1);
endtask
