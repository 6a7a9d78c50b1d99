// copy and lane readers of one producer, with its result in the readers' banks or in others
localparam int unsigned LinkHoldCycles = 1500;

typedef enum int {
  LinkCopy,
  LinkFill,
  LinkShifted,
  LinkPartial,
  LinkOtherBank,
  LinkLaneReader,
  LinkRounds
} link_round_e;

task automatic test_forward_link();
  int unsigned length = 4096;
  int unsigned sectors = length / 256;
  int unsigned forwarded_total = 0;
  setup();
  for (int round = 0; round < LinkRounds; round++) begin
    link_round_e kind = link_round_e'(round);
    int unsigned producer_length = kind == LinkPartial ? length - 128 : length;
    int unsigned shift = kind == LinkShifted ? 3 : 0;
    int unsigned reader_sectors = kind == LinkShifted ? sectors / 2 : sectors;
    int unsigned expected_reads;
    int unsigned reads_held;
    int unsigned reads_seen;
    logic [39:0] x = alloc(length);
    logic [39:0] y = alloc(length);
    logic [39:0] s = alloc_on_port(length, 0);
    logic [39:0] d = alloc_on_port(length, kind == LinkOtherBank ? 1 : 0);
    logic [39:0] t = alloc(length);
    logic [39:0] e = alloc(length);
    preload_operand(x, length);
    preload_operand(s, length);
    preload_operand(t, length);
    preload_random(y, length);
    preload_random(d, length);
    preload_random(e, length);
    wait_idle();
    clear_order_monitors();

    // A held source read of an older copy keeps the release frontier in front of the
    // producer, so the producer cannot become data-complete while the reader is fetched.
    vault_hold_read_sector[x[39:8]] = 1'b1;
    issue(copy_descriptor(x, y, length));
    if (kind == LinkFill)
      issue(make_descriptor(OpFill, TypeU32, 40'(producer_length), 0, 0, 64'(d), random64()));
    else issue(copy_descriptor(s, d, producer_length));
    if (kind == LinkLaneReader) issue(lane_descriptor(d, t, e, length));
    else issue(copy_descriptor(d + 40'(256 * shift), e, 256 * reader_sectors));
    wait_host_idle();
    repeat (LinkHoldCycles) @(posedge clk_i);
    reads_held = engine_reads_of(d, sectors);
    vault_hold_read_sector.delete(x[39:8]);
    wait_idle();
    reads_seen = engine_reads_of(d, sectors);

    // every whole producer sector read as source a links in whichever bank it lies, and the
    // partial last sector is read once the producer is data-complete
    expected_reads = kind == LinkPartial ? 1 : 0;
    $display("round %s: %0d of %0d reader sectors read from the vault (%0d while held)",
             kind.name(), reads_seen, reader_sectors, reads_held);
    if (reads_held != 0)
      tb_error($sformatf("round %s: %0d reads of the producer's destination before it completed",
                         kind.name(), reads_held));
    if (reads_seen != expected_reads)
      tb_error($sformatf("round %s: %0d reader sectors read from the vault, expected %0d",
                         kind.name(), reads_seen, expected_reads));
    forwarded_total += reader_sectors > reads_seen ? reader_sectors - reads_seen : 0;
    check_records();
    check_image();
  end
  $display("MEASURE forwarded_sectors %0d", forwarded_total);
endtask

`MPIM_TB_TEST(forward_link)
