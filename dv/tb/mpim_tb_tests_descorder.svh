localparam logic [7:0] DescorderReadId = 8'h61;
localparam logic [7:0] DescorderWriteId = 8'h62;
localparam int DescorderFirstOffset = -3;
localparam int DescorderLastOffset = 10;
localparam int unsigned DescorderHoldCycles = 150;

// a descriptor counts for BUSY from this many cycles after its AW handshake, and a held APB write
// stops every aperture write (1) or descriptors only (0)
localparam int DescorderBusyFrom = 1;
localparam bit DescorderHoldAperture = 1'b1;

// port checks
bit descorder_checks;
bit descorder_w_open;
longint unsigned descorder_descriptor_cycles[$];
longint unsigned descorder_aperture_cycles[$];
bit descorder_hold_open;
longint unsigned descorder_hold_setup;
longint unsigned descorder_hold_done;
int unsigned descorder_hold_waits_most;

// cycles of an aperture write (0) or another write (1) with w up and aw not (0) or the reverse (1)
int unsigned descorder_apart_cycles[2][2];

// status polls, keyed by the cycle of their setup phase, whose state a read returns
bit descorder_polling;
longint unsigned descorder_poll_setup;
logic [31:0] descorder_polls[longint unsigned];
int unsigned descorder_record_slots[NumPorts][$];
int unsigned descorder_slot_laps[int unsigned];
longint unsigned descorder_record_b[int unsigned];

function automatic bit descorder_held_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
  if (strb != 4'hF || addr[1:0] != 0) return 1'b0;
  if (addr == 12'(RegControl)) return data[0];
  if (addr == 12'(RegCtxEnable)) return 1'b1;
  return addr >= 12'(RegRegions) && addr[3:2] != 2'd3;
endfunction

always @(posedge clk_i) begin
  if (!rst_ni) begin
    descorder_w_open = 1'b0;
    descorder_hold_open = 1'b0;
    foreach (descorder_record_slots[port]) descorder_record_slots[port].delete();
  end else begin
    if (s_axi_awvalid && s_axi_awready && in_aperture(s_axi_awaddr)) begin
      if (s_axi_awlen == 0 && s_axi_awsize == 3'd6 && s_axi_awburst == 2'b01 &&
          s_axi_awaddr[5:0] == 0 && s_axi_wstrb == '1)
        descorder_descriptor_cycles.push_back(cycle);
      else descorder_aperture_cycles.push_back(cycle);
    end

    if (!descorder_w_open && s_axi_wvalid != s_axi_awvalid)
      descorder_apart_cycles[!in_aperture(s_axi_awaddr)][s_axi_awvalid]++;

    // the first w beat of a burst goes only with its aw
    if (s_axi_wvalid && s_axi_wready) begin
      if (descorder_checks && !descorder_w_open && !(s_axi_awvalid && s_axi_awready))
        tb_error($sformatf("host w beat accepted before its aw (wdata[31:0] %h)",
                           s_axi_wdata[31:0]));
      descorder_w_open = !s_axi_wlast;
    end

    // no descriptor from the cycle after the setup phase of a held write to its completion
    if (psel && !penable && pwrite && descorder_held_write(paddr, pwdata, pstrb)) begin
      descorder_hold_open  = 1'b1;
      descorder_hold_setup = cycle;
    end
    if (psel && penable && pready && descorder_hold_open) begin
      descorder_hold_open = 1'b0;
      descorder_hold_done = cycle;
      if (!pslverr && cycle - descorder_hold_setup - 1 > descorder_hold_waits_most)
        descorder_hold_waits_most = int'(cycle - descorder_hold_setup - 1);
      if (descorder_checks && !pslverr)
        foreach (descorder_descriptor_cycles[i])
        if (descorder_descriptor_cycles[i] > descorder_hold_setup &&
            descorder_descriptor_cycles[i] <= cycle)
          tb_error($sformatf("descriptor accepted at %0d, inside apb write %03h set up at %0d and completed at %0d",
                             descorder_descriptor_cycles[i], paddr, descorder_hold_setup, cycle));
      if (descorder_checks && !pslverr && DescorderHoldAperture)
        foreach (descorder_aperture_cycles[i])
        if (descorder_aperture_cycles[i] > descorder_hold_setup &&
            descorder_aperture_cycles[i] <= cycle)
          tb_error($sformatf("aperture write accepted at %0d, inside apb write %03h set up at %0d and completed at %0d",
                             descorder_aperture_cycles[i], paddr, descorder_hold_setup, cycle));
    end

    if (psel && !penable) descorder_poll_setup = cycle;
    if (descorder_polling && psel && penable && pready && !pwrite && paddr == 12'(RegStatus))
      descorder_polls[descorder_poll_setup] = prdata;

    // a record is counted once it and every older record are acknowledged
    for (int port = 0; port < NumPorts; port++) begin
      if (m_axi_awvalid[port] && m_axi_awready[port] && m_axi_awid[port] == 6'h01) begin
        automatic int unsigned slot = int'((m_axi_awaddr[port] - ring_base_addr) >> 5);
        automatic int unsigned lap = descorder_slot_laps.exists(slot) ?
            descorder_slot_laps[slot] : 0;
        descorder_slot_laps[slot] = lap + 1;
        descorder_record_slots[port].push_back(slot + (lap << ring_size_log2));
      end
      if (m_axi_bvalid[port] && m_axi_bready[port] && m_axi_bid[port] == 6'h01 &&
          descorder_record_slots[port].size() > 0)
        descorder_record_b[descorder_record_slots[port].pop_front()] = cycle;
    end
  end
end

function automatic longint unsigned descorder_counted(int unsigned seq);
  longint unsigned last = 0;
  for (int unsigned n = 0; n <= seq; n++) begin
    if (!descorder_record_b.exists(n)) return 0;
    if (descorder_record_b[n] > last) last = descorder_record_b[n];
  end
  return last;
endfunction

function automatic int descorder_seq(logic [15:0] tag);
  foreach (records_seen[n]) if (records_seen[n][47:32] == tag) return int'(n);
  return -1;
endfunction

task automatic descorder_begin();
  host.stall_pct = 0;
  host.gap_max = 0;
  descorder_checks = 1'b1;
  descorder_hold_waits_most = 0;
  setup();
  wait_idle();
endtask

function automatic host_txn descorder_send(logic [511:0] desc, int unsigned aw_lag = 0,
                                           int unsigned w_lag = 0);
  host_txn txn;
  desc[47:32] = next_tag++;
  txn = host.descriptor(desc, 12'($urandom));
  txn.aw_lag = aw_lag;
  txn.w_lag  = w_lag;
  return txn;
endfunction

function automatic host_txn descorder_write(logic [39:0] addr, int unsigned beats,
                                            int unsigned aw_lag = 0, int unsigned w_lag = 0,
                                            bit partial = 1'b0);
  logic [511:0] data[$];
  logic [ 63:0] strb[$];
  host_txn txn;
  for (int unsigned beat = 0; beat < beats; beat++) begin
    data.push_back({random64(), random64(), random64(), random64(), random64(), random64(),
                    random64(), random64()});
    strb.push_back($urandom % 2 && !partial ? '1 : random64() & ~64'h1);
  end
  txn = host.write(addr, data, strb, DescorderWriteId);
  txn.aw_lag = aw_lag;
  txn.w_lag  = w_lag;
  return txn;
endfunction

// host access against one command

// operand 0 is the destination, 1 source A and 2 source B; the access meets the first or the
// last sector, which can be partial
task automatic descorder_access_once(bit is_write, int operand, int lead, output int offset);
  int unsigned lengths[4] = '{256, 512, 520, 1024};
  int unsigned length = lengths[$urandom%4];
  int unsigned sectors = (length + 255) / 256;
  logic [39:0] src_a = alloc(1024);
  logic [39:0] src_b = alloc(1024);
  logic [39:0] dst = alloc(1024);
  logic [39:0] addr;
  logic [511:0] desc = add_descriptor(src_a, src_b, dst, length);
  host_txn command;
  host_txn access;
  preload_random(src_a, 1024);
  preload_random(src_b, 1024);
  preload_random(dst, 1024);
  addr = operand == 0 ? dst : operand == 1 ? src_a : src_b;
  addr += 40'(256 * ($urandom % 2 ? sectors - 1 : 0) + 64 * ($urandom % 4));
  wait_queue_room();

  @(negedge clk_i);
  if (lead >= 0) begin
    command = descorder_send(desc);
    repeat (lead) @(negedge clk_i);
    access = is_write ? descorder_write(addr, 1) : host.read(addr, 1, DescorderReadId);
  end else begin
    access = is_write ? descorder_write(addr, 1) : host.read(addr, 1, DescorderReadId);
    repeat (-lead) @(negedge clk_i);
    command = descorder_send(desc);
  end
  wait_accepted(command);
  wait_accepted(access);
  offset = int'(access.accept_cycle) - int'(command.accept_cycle);
endtask

// every offset is reached on each operand, reads also in the descriptor's own cycle
task automatic test_descorder_host();
  string operands[3] = '{"destination", "source A", "source B"};
  descorder_begin();

  for (int is_write = 0; is_write < 2; is_write++) begin
    string access = is_write ? "write" : "read";
    for (int operand = 0; operand < 3; operand++) begin
      int wanted[$];
      bit reached[int];
      for (int offset = is_write ? -4 : -3; offset <= (is_write ? 4 : 3); offset++)
        if (!is_write || offset != 0) wanted.push_back(offset);
      foreach (wanted[i]) begin
        for (int attempt = 0; attempt < 3 && !reached.exists(wanted[i]); attempt++) begin
          int offset;
          descorder_access_once(is_write[0], operand, wanted[i], offset);
          reached[offset] = 1'b1;
        end
      end
      wait_host_idle();

      foreach (wanted[i])
      if (!reached.exists(wanted[i]))
        tb_error($sformatf("host %s of the %s never accepted %0d cycles from the descriptor",
                           access, operands[operand], wanted[i]));
      $display("host %s of the %s: %0d offsets reached", access, operands[operand], reached.size());
    end
  end
endtask

// status polls around one acceptance

// every poll from a descriptor's acceptance to the acknowledgement of its record must show BUSY,
// and every poll before the first acceptance of the round must not
int unsigned descorder_poll_wrong[int];
int descorder_busy_tail;

task automatic descorder_check_polls(string label, longint unsigned accepts[$], int seqs[$],
                                     longint unsigned origin, ref int unsigned covered[int]);
  int unsigned wrong = 0;
  longint unsigned counted[$];
  longint unsigned first = accepts[0];
  longint unsigned last_busy = 0;
  foreach (seqs[i]) begin
    counted.push_back(seqs[i] < 0 ? 0 : descorder_counted(seqs[i]));
    if (counted[i] == 0)
      tb_error($sformatf("%s: record of descriptor %0d never counted", label, i));
    if (accepts[i] < first) first = accepts[i];
  end
  first += DescorderBusyFrom;

  foreach (descorder_polls[poll]) begin
    bit busy = descorder_polls[poll][1];
    bit need_busy = 1'b0;
    int offset = int'(poll) - int'(origin);
    if (busy) last_busy = poll;
    foreach (accepts[i])
    if (poll >= accepts[i] + DescorderBusyFrom && poll <= counted[i]) need_busy = 1'b1;
    if (!need_busy && poll >= first) continue;
    if (offset >= DescorderFirstOffset && offset <= DescorderLastOffset)
      covered[offset] = covered.exists(offset) ? covered[offset] + 1 : 1;
    if (busy != need_busy) begin
      wrong++;
      descorder_poll_wrong[offset] = descorder_poll_wrong.exists(offset) ?
          descorder_poll_wrong[offset] + 1 : 1;
      if (wrong == 1)
        tb_error($sformatf("%s: STATUS %h set up at cycle %0d (%0d from the acceptance at %0d), BUSY expected %0d",
                           label, descorder_polls[poll], poll, offset, origin, need_busy));
    end
  end
  if (counted[$] != 0 && int'(last_busy) - int'(counted[$]) > descorder_busy_tail)
    descorder_busy_tail = int'(last_busy) - int'(counted[$]);
  if (verbose)
    $display("%s: accepted at %0d, record acknowledged at %0d, last BUSY poll at %0d", label,
             origin, counted[$], last_busy);
endtask

task automatic descorder_busy_round(string label, logic [511:0] desc, int unsigned delay,
                                    ref int unsigned covered[int]);
  host_txn txn;
  logic [15:0] tag;
  bit stop = 1'b0;
  longint unsigned accepts[$];
  int seqs[$];
  descorder_polls.delete();
  descorder_polling = 1'b1;
  fork
    while (!stop) begin
      logic [31:0] status;
      apb.read(RegStatus, status);
    end
    begin
      repeat (12 + delay) @(negedge clk_i);
      tag = next_tag;
      txn = descorder_send(desc);
      wait_host_idle();
      while (descorder_seq(tag) < 0 || descorder_counted(descorder_seq(tag)) == 0)
        @(posedge clk_i);
      repeat (12) @(posedge clk_i);
      stop = 1'b1;
    end
  join
  descorder_polling = 1'b0;
  accepts.push_back(txn.accept_cycle);
  seqs.push_back(descorder_seq(tag));
  descorder_check_polls(label, accepts, seqs, txn.accept_cycle, covered);
endtask

// the descriptor lands around the acknowledgement of the record ahead of it, whose B the vault
// keeps until the release
task automatic descorder_busy_near(int lead, ref int unsigned covered[int], output int distance);
  host_txn first;
  host_txn second;
  logic [15:0] first_tag;
  logic [15:0] second_tag;
  logic [39:0] slot;
  bit stop = 1'b0;
  longint unsigned accepts[$];
  int seqs[$];
  int first_seq = mpim_model_record_count();
  longint unsigned release_cycle;
  logic [39:0] dst = alloc(256);
  slot = ring_base_addr + 40'((first_seq % (1 << ring_size_log2)) * 32);
  preload_random(dst, 256);
  hold_responses(slot, 1, 1'b1);
  descorder_polls.delete();
  descorder_polling = 1'b1;
  fork
    while (!stop) begin
      logic [31:0] status;
      apb.read(RegStatus, status);
    end
    begin
      first_tag = next_tag;
      first = descorder_send(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(dst), random64()));
      while (!records_seen.exists(first_seq)) @(posedge clk_i);
      repeat (vault_latency_max + 4) @(posedge clk_i);
      @(negedge clk_i);
      if (lead < 0) begin
        second_tag = next_tag;
        second = descorder_send(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(dst), random64()));
        repeat (-lead) @(negedge clk_i);
        release_cycle = cycle;
        hold_responses(slot, 1, 1'b0);
      end else begin
        release_cycle = cycle;
        hold_responses(slot, 1, 1'b0);
        repeat (lead) @(negedge clk_i);
        second_tag = next_tag;
        second = descorder_send(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(dst), random64()));
      end
      wait_host_idle();
      while (descorder_seq(second_tag) < 0 || descorder_counted(descorder_seq(second_tag)) == 0)
        @(posedge clk_i);
      repeat (12) @(posedge clk_i);
      stop = 1'b1;
    end
  join
  descorder_polling = 1'b0;
  accepts.push_back(first.accept_cycle);
  accepts.push_back(second.accept_cycle);
  seqs.push_back(descorder_seq(first_tag));
  seqs.push_back(descorder_seq(second_tag));
  distance = int'(second.accept_cycle) - int'(descorder_counted(seqs[0]));
  descorder_check_polls($sformatf("after a record, lead %0d", lead), accepts, seqs,
                        second.accept_cycle, covered);
endtask

task automatic test_descorder_busy();
  string labels[4] = '{"FILL", "zero-length COPY", "INVALID and CANCELLED", "CONTEXT_DISABLED"};
  int unsigned covered[int];
  bit distances[int];
  logic [39:0] dst;
  if (!$test$plusargs("VAULT_STALL")) vault_stall_pct = 0;
  descorder_begin();
  dst = alloc(512);
  preload_random(dst, 512);

  for (int kind = 0; kind < 4; kind++) begin
    int unsigned kind_covered[int];
    logic [511:0] desc;
    case (kind)
      0: desc = make_descriptor(OpFill, TypeU32, 512, 0, 0, 64'(dst), random64());
      1: desc = make_descriptor(OpCopy, TypeU32, 0, 64'(dst), 0, 64'(dst));
      2: desc = make_descriptor(8'h3C, TypeU32, 256, 0, 0, 64'(dst));
      default: desc = make_descriptor(OpFill, TypeU32, 512, 0, 0, 64'(dst), random64(), 0, 0, 4'd5);
    endcase
    if (kind == 3) apb.write(RegCtxEnable, 32'hFFDF);
    for (int round = 0; round < 9; round++) begin
      bit complete = 1'b1;
      for (int offset = DescorderFirstOffset; offset <= DescorderLastOffset; offset++)
        if (!kind_covered.exists(offset)) complete = 1'b0;
      if (complete) break;
      wait_idle();
      descorder_busy_round(labels[kind], desc, round % 3, kind_covered);
    end
    if (kind == 2) clear_after_race();
    if (kind == 3) apb.write(RegCtxEnable, 32'hFFFF);
    foreach (kind_covered[offset])
      covered[offset] = kind_covered[offset] + (covered.exists(offset) ? covered[offset] : 0);
    for (int offset = DescorderFirstOffset; offset <= DescorderLastOffset; offset++)
      if (!kind_covered.exists(offset))
        tb_error($sformatf("%s: no STATUS poll %0d cycles from the acceptance", labels[kind],
                           offset));
  end

  for (int round = 0; round < 24; round++) begin
    int lead = round % 7 - 3;
    int distance;
    bit complete = 1'b1;
    for (int wanted = -3; wanted <= 3; wanted++) if (!distances.exists(wanted)) complete = 1'b0;
    if (complete) break;
    wait_idle();
    descorder_busy_near(lead, covered, distance);
    distances[distance] = 1'b1;
  end
  for (int wanted = -3; wanted <= 3; wanted++)
    if (!distances.exists(wanted))
      tb_error($sformatf("no descriptor accepted %0d cycles from the count of the record ahead",
                         wanted));

  for (int offset = DescorderFirstOffset; offset <= DescorderLastOffset; offset++)
    $display("STATUS polls %0d cycles from an acceptance: %0d checked, %0d with BUSY wrong", offset,
             covered.exists(offset) ? covered[offset] : 0,
             descorder_poll_wrong.exists(offset) ? descorder_poll_wrong[offset] : 0);
  foreach (descorder_poll_wrong[offset])
    tb_error($sformatf("BUSY wrong in %0d polls %0d cycles from an acceptance",
                       descorder_poll_wrong[offset], offset));
  $display("BUSY seen up to %0d cycles after the B handshake of the last record",
           descorder_busy_tail);
endtask

// apb writes between descriptors accepted back to back

function automatic logic [511:0] descorder_burst_descriptor(int index, logic [39:0] window);
  logic [39:0] dst = window + 40'(256 * (index % 16));
  if (index % 3 == 2)
    return make_descriptor(OpCopy, TypeU32, 0, 64'(dst), 0, 64'(dst), 0, 0, 0, 4'd5);
  return make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(dst), random64(), 0, 0, 4'd5);
endfunction

task automatic descorder_burst_once(race_kind_e kind, logic [39:0] window, int count, int lead,
                                    output int position);
  host_txn txns[$];
  longint unsigned setup_cycle;
  race_prepare(kind);
  wait_idle();

  fork
    begin
      @(negedge clk_i);
      repeat (lead < 0 ? -lead : 0) @(negedge clk_i);
      for (int i = 0; i < count; i++)
        txns.push_back(descorder_send(descorder_burst_descriptor(i, window)));
    end
    begin
      @(negedge clk_i);
      repeat (lead > 0 ? lead : 0) @(negedge clk_i);
      race_write(kind);
      setup_cycle = descorder_hold_setup;
    end
  join
  foreach (txns[i]) wait_accepted(txns[i]);
  wait_host_idle();

  position = 0;
  foreach (txns[i]) if (txns[i].accept_cycle <= setup_cycle) position++;
  clear_after_race();
  descorder_expect_statuses($sformatf("%s, lead %0d, apb write set up at %0d", kind.name(), lead,
                                      setup_cycle), txns);
endtask

task automatic test_descorder_burst();
  race_kind_e kinds[3] = '{RaceDisable, RaceEnable, RaceRevoke};
  int count = QueueDepth < 6 ? QueueDepth : 6;
  logic [39:0] window;
  descorder_begin();
  window = alloc(16 * 256, 16 * 256);
  preload_random(window, 16 * 256);
  race_regions(window);
  apb.write(RegRegions + 16 * 2 + 8, 32'hFFFF_0005);
  wait_idle();

  begin
    host_txn pace[$];
    string cycles = "";
    @(negedge clk_i);
    for (int i = 0; i < count; i++)
      pace.push_back(descorder_send(descorder_burst_descriptor(i, window)));
    foreach (pace[i]) wait_accepted(pace[i]);
    foreach (pace[i])
      cycles = {cycles, $sformatf(" %0d", pace[i].accept_cycle - pace[0].accept_cycle)};
    $display("descriptors alone accepted at%s cycles from the first", cycles);
    wait_idle();
  end

  foreach (kinds[k]) begin
    bit positions[int];
    for (int lead = -2; lead <= count + 2; lead++) begin
      int position;
      descorder_burst_once(kinds[k], window, count, lead, position);
      positions[position] = 1'b1;
    end
    for (int position = 1; position < count; position++)
      if (!positions.exists(position))
        tb_error($sformatf("%s: the apb write never fell after descriptor %0d of %0d",
                           kinds[k].name(), position, count));
    $display("%s: %0d positions of the apb write reached", kinds[k].name(), positions.size());
  end
  descorder_check_statuses();
  $display("most wait states of a held apb write: %0d", descorder_hold_waits_most);
endtask

// aw and w apart, around held apb writes

// aw lag, w lag
int unsigned descorder_skews[5][2] = '{'{0, 0}, '{1, 0}, '{3, 0}, '{0, 1}, '{0, 3}};

task automatic descorder_skew_items(int unsigned aw_lag, int unsigned w_lag, logic [39:0] dst,
                                    ref host_txn txns[$]);
  logic [511:0] fill = make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(dst), random64(), 0, 0,
                                       4'd5);
  logic [511:0] copy = make_descriptor(OpCopy, TypeU32, 256, 64'(dst), 0, 64'(dst + 40'h100), 0, 0,
                                       0, 4'd5);
  txns.push_back(descorder_send(fill, aw_lag, w_lag));
  void'(descorder_write(dst + 40'(64 * ($urandom % 3)), 2, aw_lag, w_lag));
  void'(descorder_write(ApertureBase + 40'h40, 1, aw_lag, w_lag, 1'b1));
  txns.push_back(descorder_send(copy, aw_lag, w_lag));
endtask

// statuses are compared once every record is written
string descorder_status_labels[$];
host_txn descorder_status_txns[$];

function automatic void descorder_expect_statuses(string label, host_txn txns[$]);
  foreach (txns[i]) begin
    descorder_status_labels.push_back($sformatf("%s, descriptor %0d", label, i));
    descorder_status_txns.push_back(txns[i]);
  end
endfunction

task automatic descorder_check_statuses();
  wait_idle();
  foreach (descorder_status_txns[i]) begin
    host_txn txn = descorder_status_txns[i];
    int seq = descorder_seq(txn.wdata[0][47:32]);
    if (seq < 0) tb_error($sformatf("%s: no record", descorder_status_labels[i]));
    else if (records_seen[seq][55:52] != 4'(txn.status))
      tb_error($sformatf("%s: accepted at %0d, status %0h, model %0h", descorder_status_labels[i],
                         txn.accept_cycle, records_seen[seq][55:52], txn.status));
  end
  descorder_status_labels.delete();
  descorder_status_txns.delete();
endtask


task automatic test_descorder_skew();
  logic [39:0] held_sector;
  int unsigned long_hold_rounds = 0;
  descorder_begin();
  held_sector = alloc(256);
  preload_random(held_sector, 256);

  // short holds: a descriptor, a write and a descriptor with the apb write among them
  foreach (descorder_skews[s]) begin
    for (int lead = 0; lead < 4; lead += 2) begin
      race_kind_e kind = (s + lead / 2) % 2 ? RaceEnable : RaceDisable;
      logic [39:0] dst = alloc(512);
      host_txn txns[$];
      string label = $sformatf("aw lag %0d, w lag %0d, apb lead %0d", descorder_skews[s][0],
                               descorder_skews[s][1], lead);
      preload_random(dst, 512);
      race_prepare(kind);
      wait_idle();
      fork
        begin
          @(negedge clk_i);
          descorder_skew_items(descorder_skews[s][0], descorder_skews[s][1], dst, txns);
        end
        begin
          @(negedge clk_i);
          repeat (lead) @(negedge clk_i);
          race_write(kind);
        end
      join
      descorder_expect_statuses(label, txns);
    end
  end

  // long holds: the apb write waits for a descriptor held behind write pieces
  foreach (descorder_skews[s]) begin
    race_kind_e kind = s % 2 ? RaceEnable : RaceDisable;
    logic [39:0] dst = alloc(512);
    host_txn first;
    host_txn txns[$];
    longint unsigned release_cycle;
    string label = $sformatf("held, aw lag %0d, w lag %0d", descorder_skews[s][0],
                             descorder_skews[s][1]);
    preload_random(dst, 512);
    race_prepare(kind);
    wait_idle();
    hold_host_pieces(held_sector);
    first = descorder_send(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(dst + 40'h100),
                                           random64(), 0, 0, 4'd5));
    wait_accepted(first);
    fork
      race_write(kind);
      begin
        while (!descorder_hold_open) @(posedge clk_i);
        repeat (2) @(negedge clk_i);
        descorder_skew_items(descorder_skews[s][0], descorder_skews[s][1], dst, txns);
        repeat (DescorderHoldCycles) @(posedge clk_i);
        @(negedge clk_i);
        release_cycle = cycle;
        hold_responses(held_sector, 1, 1'b0);
      end
    join
    if (descorder_hold_done < release_cycle)
      tb_error($sformatf("%s: apb write completed at %0d, before the held pieces were released at %0d",
                         label, descorder_hold_done, release_cycle));
    else long_hold_rounds++;
    txns.push_front(first);
    descorder_expect_statuses(label, txns);
  end
  descorder_check_statuses();
  $display("%0d rounds held an apb write past the release, most wait states %0d", long_hold_rounds,
           descorder_hold_waits_most);
  for (int other = 0; other < 2; other++)
    for (int aw_first = 0; aw_first < 2; aw_first++) begin
      string kind = other ? "write" : "aperture write";
      string channel = aw_first ? "aw" : "w";
      $display("%s with %s first: %0d cycles", kind, channel,
               descorder_apart_cycles[other][aw_first]);
      if (descorder_apart_cycles[other][aw_first] == 0)
        tb_error($sformatf("no %s presented with %s first", kind, channel));
    end
endtask

`MPIM_TB_TEST(descorder_host)
`MPIM_TB_TEST(descorder_busy)
`MPIM_TB_TEST(descorder_burst)
`MPIM_TB_TEST(descorder_skew)
