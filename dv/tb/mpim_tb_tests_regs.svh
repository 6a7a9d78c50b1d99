// interrupt status against the model once every cause has settled
localparam logic [3:0] IrqCompletion = 4'b0001;
localparam logic [3:0] IrqFault = 4'b0010;
localparam logic [3:0] IrqWriteError = 4'b0100;
localparam logic [3:0] IrqRefused = 4'b1000;

logic [3:0] irq_enable_value;
logic [3:0] irq_seen;

task automatic drain_arrivals();
  while (arrivals.size() > 0 || apb_arrivals.size() > 0) @(posedge clk_i);
  @(posedge clk_i);
endtask

task automatic settle_model();
  wait_idle();
  drain_arrivals();
  mpim_model_settle();
endtask

task automatic set_irq_enable(logic [3:0] enable);
  apb.write(RegIrqEnable, 32'(enable));
  irq_enable_value = enable;
endtask

// the model compares the value when it arrives; this also makes sure the model could
task automatic check_irq(string step, logic [3:0] expected);
  logic [31:0] value;
  int predicted;
  drain_arrivals();
  if (mpim_model_apb_read_expect(RegIrqStatus, predicted) != 1)
    tb_error($sformatf("irq %s: model cannot predict IRQ_STATUS", step));
  else if (predicted[3:0] != expected)
    tb_error($sformatf("irq %s: model predicts %h, the step needs %h", step, predicted[3:0],
                       expected));
  apb.read(RegIrqStatus, value);
  repeat (2) @(posedge clk_i);
  if (irq_o !== |(value[3:0] & irq_enable_value))
    tb_error($sformatf("irq %s: irq_o %b with IRQ_STATUS %h and IRQ_ENABLE %h", step, irq_o,
                       value[3:0], irq_enable_value));
  irq_seen |= value[3:0];
endtask

// writes to other registers whose data has IRQ_STATUS bits set
task automatic write_other_registers(string step, logic [3:0] expected);
  apb.write(RegCtxEnable, 32'hFFFF);
  check_irq({step, " after CTX_ENABLE"}, expected);
  apb.write('h014, 32'd15);
  check_irq({step, " after ENGINE_READ_TAGS"}, expected);
  apb.write(RegControl, 32'h2);
  check_irq({step, " after COUNTER_CLEAR"}, expected);
  apb.write(RegRegions + 16 * 63, 32'hF);
  apb.write(RegRegions + 16 * 63 + 4, 32'hF);
  check_irq({step, " after a region write"}, expected);
  set_irq_enable(4'hF);
  check_irq({step, " after IRQ_ENABLE"}, expected);
endtask

task automatic test_irq_status();
  logic [39:0] a = alloc(256);
  logic [39:0] d = alloc(256);
  setup();
  preload_random(a, 256);
  set_irq_enable(4'h0);
  settle_model();
  check_irq("after reset", 4'h0);

  // completion, then writes elsewhere leave it set
  set_irq_enable(IrqCompletion);
  operation(OpCopy, TypeU32, 256);
  settle_model();
  check_irq("completion", IrqCompletion);
  write_other_registers("completion", IrqCompletion);

  // fault, and the halt clear does not touch the status
  issue(make_descriptor(8'h77, TypeU32, 256, 0, 0, 0));
  clear_fault();
  settle_model();
  check_irq("fault", IrqCompletion | IrqFault);
  apb.write(RegIrqStatus, 32'(IrqFault));
  check_irq("fault cleared alone", IrqCompletion);
  issue(make_descriptor(8'h77, TypeU32, 256, 0, 0, 0));
  clear_fault();
  settle_model();

  // write error
  inject_error(d[39:8], 1'b1);
  issue(make_descriptor(OpCopy, TypeU32, 256, 64'(a), 0, 64'(d)));
  settle_model();
  check_irq("write error", IrqCompletion | IrqFault | IrqWriteError);
  write_other_registers("write error", IrqCompletion | IrqFault | IrqWriteError);

  // refusal, with the queue filled behind slow reads
  vault_latency_min = 400;
  vault_latency_max = 600;
  for (int i = 0; i < 3 * QueueDepth; i++)
    issue(make_descriptor(OpCopy, TypeU32, 16384, 64'(alloc(16384)), 0, 64'(alloc(16384))), 1'b0);
  wait_host_idle();
  vault_latency_min = 20;
  vault_latency_max = 80;
  if (descriptors_refused == 0) tb_error("irq refused: no descriptor was refused");
  settle_model();
  check_irq("refused", 4'hF);
  write_other_registers("refused", 4'hF);

  // write one to clear, one bit at a time
  apb.write(RegIrqStatus, 32'h0);
  check_irq("zero written", 4'hF);
  apb.write(RegIrqStatus, 32'h8);
  check_irq("refused cleared", 4'h7);
  apb.write(RegIrqStatus, 32'h4);
  check_irq("write error cleared", 4'h3);
  set_irq_enable(IrqWriteError | IrqRefused);
  check_irq("enables without a set bit", 4'h3);
  apb.write(RegIrqStatus, 32'h1);
  check_irq("completion cleared", 4'h2);
  apb.write(RegIrqStatus, 32'hFFFF_FFFF);
  check_irq("all cleared", 4'h0);
  if (irq_seen != 4'hF) tb_error($sformatf("irq causes seen %b, expected all four", irq_seen));
endtask

// host share of every port with host writes only, under a continuous copy stream.
// The host offers HOST_LOAD percent of each port (20 by default) as 256-B writes, so a share
// below 1/8 means the arbiter held it back.
// With +HOT_PORT every write goes to port 0, more than the port can carry, and the
// arbiter alone sets the split on that port.
task automatic test_host_write_share();
  bit hot = $test$plusargs("HOT_PORT");
  int unsigned load = 20;
  int unsigned window = 4000;
  longint unsigned start;
  logic [39:0] next_write = HostBase + 40'h100_0000;
  bit window_done = 1'b0;
  real least = 1.0;
  vault_latency_min = 20;
  vault_latency_max = 40;
  vault_stall_pct = 0;
  host.stall_pct = 0;
  host.gap_max = 0;
  void'($value$plusargs("HOST_LOAD=%d", load));
  setup();
  fork
    while (!window_done) operation(OpCopy, TypeU32, 16384);
    begin
      repeat (1500) @(posedge clk_i);
      clear_measurements();
      measure_on = 1'b1;
      start = cycle;
      // about a fifth of each port offered to 256-B host writes
      while (cycle < start + window) begin
        while (hot && host.write_queue.size() < 16) begin
          host_write_beats(next_write, 4, 8'($urandom % 8));
          next_write += 40'(NumPorts * 256);
        end
        if (!hot && $urandom % 800 < load * NumPorts && host.write_queue.size() < 16) begin
          int unsigned port = $urandom % NumPorts;
          host_write_beats(next_write + 40'(port * 256), 4, 8'($urandom % 8));
          next_write += 40'(NumPorts * 256);
        end
        @(posedge clk_i);
      end
      measure_on  = 1'b0;
      window_done = 1'b1;
    end
  join
  for (int port = 0; port < (hot ? 1 : NumPorts); port++) begin
    real share = real'(port_host_beats[port]) /
        real'(port_host_beats[port] + port_engine_beats[port] + 1);
    $display("port %0d: %0d host beats, %0d engine beats, host share %0.4f", port,
             port_host_beats[port], port_engine_beats[port], share);
    if (port_engine_beats[port] < window / 4)
      tb_error($sformatf("port %0d engine beats %0d, no full engine load", port,
                         port_engine_beats[port]));
    if (share < least) least = share;
  end
  report_target("host_write_share", least, 0.125, 1'b1);
endtask

// added latency of a host read accepted in the first cycle after reset
task automatic test_first_read_latency();
  int added[2];
  int terms[3];
  vault_latency_min = 40;
  vault_latency_max = 40;
  vault_stall_pct = 0;
  host.stall_pct = 0;
  host.gap_max = 0;
  setup();
  preload_random(HostBase, 4096);
  wait_host_idle();
  for (int round = 0; round < 2; round++) begin
    logic [39:0] addr = HostBase + 40'(256 * round);
    consumer_enable = 1'b0;
    if (round == 0) begin
      reset_block();
      watch_host_read[addr] = 1'b1;
      void'(host.read(addr, 4, 8'h3));
      @(posedge clk_i);
      @(posedge clk_i);
      if (!(s_axi_arvalid && s_axi_arready))
        tb_error("host read not accepted in the first cycle after reset");
    end else begin
      repeat (100) @(posedge clk_i);
      watch_host_read[addr] = 1'b1;
      void'(host.read(addr, 4, 8'h3));
    end
    wait_host_idle();
    consumer_enable = 1'b1;
    if (!read_latency(addr, terms)) return;
    added[round] = terms[0] + terms[1] + terms[2];
    $display("host read %s: accepted at %0d, vault ar %0d, ar_to_arvalid %0d rready_low %0d r_to_host %0d added %0d",
             round == 0 ? "after reset" : "idle", host_ar_cycle[addr], piece_ar_cycle[addr],
             terms[0], terms[1], terms[2], added[round]);
  end
  report_target("first_read_added_cycles", real'(added[0]), real'(HostAddedLimit), 1'b0);
  report_target("idle_read_added_cycles", real'(added[1]), real'(HostAddedLimit), 1'b0);
endtask

// host reads of every ring slot while records are written to it
function automatic void read_ring_slots(logic [39:0] ring, int unsigned size_log2);
  int unsigned bytes = 32 << size_log2;
  int unsigned beats = bytes < 64 ? 1 : bytes / 64;
  logic [39:0] addr = ring + 40'(64 * ($urandom % beats));
  void'(host.read(addr, 1, 8'h40 + 8'($urandom % 4)));
endfunction

function automatic void require_ring_reads(int unsigned at_least);
  $display("%0d ring slot reads checked, %0d returned the new record, %0d a later one",
           ring_halves_checked, ring_halves_new, ring_halves_later);
  compare_ring_waiting(1'b1);
  foreach (ring_reads_waiting[i])
  tb_error($sformatf("record %0d read from the ring but never known to the model",
                     ring_reads_waiting[i].seq));
  if (ring_halves_checked < at_least)
    tb_error($sformatf("only %0d ring slot reads checked against a pending record, expected %0d",
                       ring_halves_checked, at_least));
endfunction

// tests that measure a target at the shipped size
function automatic bit size_assumed(string name, output string reason);
  string full_size[] = '{"target_lanes", "target_copy", "target_host_latency", "target_host_share"};
  foreach (full_size[i]) begin
    if (name == full_size[i] && (NumPorts != 32 || QueueDepth != 32)) begin
      reason = $sformatf("%s measures a target at 32 ports and 32 queue entries, this build has %0d ports and %0d entries",
                         name, NumPorts, QueueDepth);
      return 1'b1;
    end
  end
  if (name == "host_write_share" && NumPorts > 8) begin
    reason = $sformatf("host_write_share needs at most 8 ports, where 256-B host writes can offer more than 1/8 of every port, this build has %0d ports",
                       NumPorts);
    return 1'b1;
  end
  return 1'b0;
endfunction
