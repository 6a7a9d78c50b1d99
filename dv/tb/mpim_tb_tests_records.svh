localparam int unsigned RegWriteErrors = 'h0A0;

// the vault answers every write to ring sectors 1 and 3 with an error
task automatic test_record_write_errors();
  longint unsigned write_errors;
  longint unsigned expected;
  int predicted;
  logic [31:0] value;
  consumer_period = 40;
  setup(5);
  inject_error(RingBase[39:8] + 1, 1'b1);
  inject_error(RingBase[39:8] + 3, 1'b1);
  wait_host_idle();
  apb.write(RegControl, 32'h2);
  apb.write(RegIrqStatus, 32'hF);

  repeat (100) begin
    if ($urandom % 2) operation(OpFill, TypeU32, 256 * (1 + $urandom % 2));
    else issue(make_descriptor(OpCopy, TypeU32, 0, 0, 0, 0));
  end
  settle_model();

  expected = mpim_model_write_errors();
  read_counter(RegWriteErrors, write_errors);
  $display("WRITE_ERRORS %0d, expected %0d", write_errors, expected);
  if (expected == 0) tb_error("no record write got an error");
  if (write_errors != expected)
    tb_error($sformatf("WRITE_ERRORS %0d, expected %0d", write_errors, expected));

  if (mpim_model_apb_read_expect(RegIrqStatus, predicted) != 1 || !predicted[2])
    tb_error("model does not predict IRQ_STATUS.WRITE_ERROR");
  apb.read(RegIrqStatus, value);
  if (!value[2]) tb_error($sformatf("IRQ_STATUS %h without WRITE_ERROR", value));
endtask

// every element overflows, so each computed sector raises OF and NX
function automatic void preload_largest(logic [39:0] addr, int unsigned bytes);
  for (int unsigned offset = 0; offset < bytes; offset += 32)
    preload(addr + 40'(offset), {8{32'h7F7F_FFFF}});
endfunction

task automatic expect_lanes_busy(string step);
  longint unsigned lanes_active;
  read_counter(RegLanesActive, lanes_active);
  if (lanes_active == 0) tb_error($sformatf("%s: no sector computed before the fault", step));
endtask

// an fmul whose read of a later sector fails after its earlier sectors were computed
task automatic fp_read_error_case(int unsigned length, int unsigned bad_offset, bit on_b,
                                  int unsigned hold_cycles);
  logic [39:0] a = alloc(length);
  logic [39:0] b = alloc(length);
  logic [39:0] d = alloc(length);
  logic [31:0] bad = (on_b ? b[39:8] : a[39:8]) + bad_offset;
  preload_largest(a, length);
  preload_largest(b, length);
  preload_random(d, length);
  wait_host_idle();
  apb.write(RegControl, 32'h2);
  inject_error(bad, 1'b0);
  vault_hold_read_sector[bad] = 1'b1;
  issue(make_descriptor(OpFmul, TypeF32, 40'(length), 64'(a), 64'(b), 64'(d)));
  repeat (hold_cycles) @(posedge clk_i);
  expect_lanes_busy("read error");
  vault_hold_read_sector.delete(bad);
  clear_fault();
  wait_idle();
endtask

task automatic test_record_fp_flags();
  logic [39:0] a;
  logic [39:0] b;
  logic [39:0] d;
  logic [39:0] copy_src = alloc(512);
  logic [39:0] copy_dst = alloc(512);
  if (!FpEnable) begin
    tb_error("record_fp_flags needs the floating-point lanes");
    return;
  end
  setup();
  preload_random(copy_src, 512);
  preload_random(copy_dst, 512);

  fp_read_error_case(512, 1, 1'b0, 150);
  fp_read_error_case(1024, 3, 1'b0, 300);
  fp_read_error_case(512, 1, 1'b1, 150);
  fp_read_error_case(2048, 5, 1'b1, 400);

  // an older copy faults while the multiply's sectors are computed
  a = alloc(512);
  b = alloc(512);
  d = alloc(512);
  preload_largest(a, 512);
  preload_largest(b, 512);
  preload_random(d, 512);
  wait_host_idle();
  apb.write(RegControl, 32'h2);
  inject_error(copy_src[39:8] + 1, 1'b0);
  vault_hold_read_sector[copy_src[39:8]+1] = 1'b1;
  issue(copy_descriptor(copy_src, copy_dst, 512));
  issue(make_descriptor(OpFmul, TypeF32, 512, 64'(a), 64'(b), 64'(d)));
  repeat (300) @(posedge clk_i);
  expect_lanes_busy("cancel");
  vault_hold_read_sector.delete(copy_src[39:8] + 1);
  clear_fault();

  // a clean multiply keeps its flags
  issue(make_descriptor(OpFmul, TypeF32, 512, 64'(a), 64'(b), 64'(alloc(512))));
endtask

// the ring holds one record and software does not consume it while commands wait
task automatic test_ring_full_hold();
  logic [31:0] producer;
  consumer_enable = 1'b0;
  consumer_period = 20;
  setup(0);
  wait_host_idle();

  // the first record fills the ring, and the others queue once it is acknowledged
  operation(OpFill, TypeU32, 512);
  wait_host_idle();
  while (records_acknowledged == 0) @(posedge clk_i);
  repeat (20) @(posedge clk_i);
  for (int n = 1; n < int'(QueueDepth); n++) begin
    if (n % 2) issue(make_descriptor(OpCopy, TypeU32, 0, 0, 0, 0));
    else operation(OpFill, TypeU32, 512);
  end
  wait_host_idle();
  repeat (600) @(posedge clk_i);
  apb.read(RegRingProducer, producer);
  if (producer != 1) tb_error($sformatf("RING_PRODUCER %0d with a ring of one record", producer));

  consumer_enable = 1'b1;
  repeat (8) operation(OpFill, TypeU32, 256);
endtask

// disabled commands interleaved with running ones on the same sectors, with records slowed by
// a ring of one record so that the disabled entries are still queued when the others write
task automatic test_ctx_disabled_overlap();
  logic [39:0] s;
  consumer_period = 60;
  setup(0);
  apb.write(RegCtxEnable, 32'h00FF);
  for (int round = 0; round < 12; round++) begin
    logic [39:0] t = alloc(1024);
    s = alloc(1024);
    preload_random(s, 1024);
    preload_random(t, 1024);
    wait_host_idle();
    issue(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(s), random64(), 0, 0, 4'd9));
    issue(make_descriptor(OpFill, TypeU32, 512, 0, 0, 64'(s), random64(), 0, 0, 4'd0));
    issue(make_descriptor(OpCopy, TypeU32, 512, 64'(s), 0, 64'(t), 0, 0, 0, 4'(8 + round % 8)));
    issue(make_descriptor(OpCopy, TypeU32, 768, 64'(s), 0, 64'(t), 0, 0, 0, 4'(round % 8)));
    issue(make_descriptor(OpFill, TypeU32, 256, 0, 0, 64'(t + 40'h100), random64(), 0, 0, 4'd12));
    issue(make_descriptor(OpAdd, TypeU32, 512, 64'(t), 64'(s), 64'(s + 40'h100), 0, 0, 0, 4'd1));
  end
endtask

// a fill cancelled by an older read error, then, after the clear, a command writing its sectors
task automatic test_cancel_then_write();
  consumer_period = 60;
  setup(0);
  for (int round = 0; round < 6; round++) begin
    logic [39:0] bad = alloc(256);
    logic [39:0] s = alloc(512);
    logic [39:0] t = alloc(512);
    preload_random(bad, 256);
    preload_random(s, 512);
    preload_random(t, 512);
    inject_error(bad[39:8], 1'b0);
    wait_host_idle();
    issue(copy_descriptor(bad, t, 256));
    issue(make_descriptor(OpFill, TypeU32, 512, 0, 0, 64'(s), random64()));
    clear_fault();
    if (round % 2) issue(make_descriptor(OpFill, TypeU32, 512, 0, 0, 64'(s), random64()));
    else issue(copy_descriptor(t, s, 512));
    issue(copy_descriptor(s, t, 512));
  end
endtask
