// cycles for which the vault keeps the response that the held write pieces wait for
localparam int unsigned AcceptHoldCycles = 300;
localparam logic [7:0] AcceptDescriptorId = 8'h09;

typedef enum int {
  RaceHaltClear,
  RaceEnable,
  RaceDisable,
  RaceGrant,
  RaceRevoke
} race_kind_e;

longint unsigned accept_apb_write_cycle;
int unsigned accept_race_addr;
logic [31:0] accept_status_polls[longint unsigned];
bit accept_polling;
longint unsigned accept_record_b_cycle;

always @(posedge clk_i) begin
  if (rst_ni) begin
    for (int port = 0; port < NumPorts; port++)
      if (m_axi_bvalid[port] && m_axi_bready[port] && m_axi_bid[port] == 6'h01)
        accept_record_b_cycle = cycle;
  end
  if (rst_ni && psel && penable && pready) begin
    if (pwrite && paddr == 12'(accept_race_addr)) accept_apb_write_cycle = cycle;
    if (!pwrite && accept_polling && paddr == 12'(RegStatus)) accept_status_polls[cycle] = prdata;
  end
end

function automatic host_txn accept_descriptor(logic [511:0] desc);
  logic [511:0] data[$];
  logic [ 63:0] strb[$];
  desc[47:32] = next_tag++;
  data.push_back(desc);
  strb.push_back('1);
  if (desc[7:0] == OpFill) mark_touched({desc[295:264], 8'b0}, sector_bytes(int'(desc[95:64])));
  return host.write(ApertureBase + 40'h80, data, strb, AcceptDescriptorId);
endfunction

task automatic wait_accepted(host_txn txn);
  while (txn.accept_cycle == 0) @(posedge clk_i);
endtask

// the first write reaches the vault, whose response is kept, and the six behind it must wait
task automatic hold_host_pieces(logic [39:0] sector_addr);
  host_txn pieces[$];
  hold_responses(sector_addr, 1, 1'b1);
  for (int id = 1; id <= 7; id++) pieces.push_back(hold_write(sector_addr, 1, 8'(id)));
  foreach (pieces[i]) wait_accepted(pieces[i]);
endtask

// written whether or not HALTED is set, so that a race the block got wrong leaves the model
// in step for the next one
task automatic clear_after_race();
  wait_idle();
  apb.write(RegControl, 32'h1);
endtask

// region 2 covers the racing destination, regions 0 and 1 grant everything around it
task automatic race_regions(logic [39:0] target);
  logic [31:0] first = target[39:8];
  set_region(0, 32'h0, first - 1, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  set_region(1, first + 16, 32'hFFFF_FFFF, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  set_region(2, first, first + 15, 1'b0, 1'b0, 1'b0, 16'h0);
endtask

task automatic race_prepare(race_kind_e kind);
  case (kind)
    RaceHaltClear: begin
      issue(make_descriptor(8'h00, TypeU32, 256, 0, 0, 0));
      wait_halted();
    end
    RaceEnable: apb.write(RegCtxEnable, 32'hFFDF);
    RaceDisable: apb.write(RegCtxEnable, 32'hFFFF);
    RaceGrant: apb.write(RegRegions + 16 * 2 + 8, 32'h0);
    RaceRevoke: apb.write(RegRegions + 16 * 2 + 8, 32'hFFFF_0005);
    default: ;
  endcase
endtask

function automatic int unsigned race_addr(race_kind_e kind);
  case (kind)
    RaceHaltClear: return RegControl;
    RaceEnable, RaceDisable: return RegCtxEnable;
    default: return RegRegions + 16 * 2 + 8;
  endcase
endfunction

task automatic race_write(race_kind_e kind);
  case (kind)
    RaceHaltClear: apb.write(RegControl, 32'h1);
    RaceEnable: apb.write(RegCtxEnable, 32'hFFFF);
    RaceDisable: apb.write(RegCtxEnable, 32'hFFDF);
    RaceGrant: apb.write(RegRegions + 16 * 2 + 8, 32'hFFFF_0005);
    RaceRevoke: apb.write(RegRegions + 16 * 2 + 8, 32'h0);
    default: ;
  endcase
endtask

// returns the cycle of the apb write's completion less that of the descriptor's acceptance
task automatic race_once(race_kind_e kind, logic [39:0] target, logic [39:0] held_sector, bit held,
                         int lead, output int offset);
  host_txn txn;
  logic [511:0] desc = make_descriptor(OpFill, TypeU32, 512, 0, 0, 64'(target), random64(), 0, 0,
                                       4'd5);
  logic [15:0] tag;
  race_prepare(kind);
  accept_race_addr = race_addr(kind);
  wait_host_idle();
  if (held) hold_host_pieces(held_sector);

  fork
    begin
      repeat (lead < 0 ? -lead : 0) @(posedge clk_i);
      tag = next_tag;
      txn = accept_descriptor(desc);
      wait_accepted(txn);
      if (held) begin
        repeat (AcceptHoldCycles) @(posedge clk_i);
        hold_responses(held_sector, 1, 1'b0);
      end
    end
    begin
      repeat (lead > 0 ? lead : 0) @(posedge clk_i);
      race_write(kind);
    end
  join

  offset = int'(accept_apb_write_cycle - txn.accept_cycle);
  clear_after_race();

  foreach (records_seen[n]) begin
    if (records_seen[n][47:32] != tag) continue;
    if (records_seen[n][55:52] != 4'(txn.status))
      tb_error($sformatf("%s, held %0d: apb write completed %0d cycles after the descriptor's acceptance, status %0h, model %0h",
                         kind.name(), held, offset, records_seen[n][55:52], txn.status));
  end
endtask

// the model orders the descriptor against the write by the cycles of both handshakes, so each
// status is predicted wherever the lead puts them
task automatic race_sweep(race_kind_e kind);
  logic [39:0] target;
  logic [39:0] held_sector;
  int most_before[2] = '{0, 0};
  int most_after[2] = '{0, 0};
  host.stall_pct = 0;
  host.gap_max   = 0;
  vault_stall_pct = 0;
  setup();
  target = alloc(16 * 256, 16 * 256);
  held_sector = alloc(256);
  preload_random(target, 16 * 256);
  preload_random(held_sector, 256);
  if (kind == RaceGrant || kind == RaceRevoke) race_regions(target);
  wait_idle();

  for (int held = 0; held < 2; held++) begin
    for (int lead = -8; lead <= (held ? 40 : 14); lead++) begin
      int offset;
      race_once(kind, target, held_sector, held[0], lead, offset);
      if (offset < most_before[held]) most_before[held] = offset;
      if (offset > most_after[held]) most_after[held] = offset;
    end
  end

  $display("%s: apb write completed from %0d to %0d cycles after the descriptor, %0d to %0d behind held pieces",
           kind.name(), most_before[0], most_after[0], most_before[1], most_after[1]);
  if (most_before[0] > -3 || most_after[0] < 10 || most_before[1] > -3 || most_after[1] < 30)
    tb_error("the sweep did not reach both sides of the descriptor's acceptance");
endtask

task automatic test_accept_halt_clear();
  race_sweep(RaceHaltClear);
endtask

task automatic test_accept_enable();
  race_sweep(RaceEnable);
  race_sweep(RaceDisable);
endtask

task automatic test_accept_region();
  race_sweep(RaceGrant);
  race_sweep(RaceRevoke);
endtask

// STATUS is polled through a descriptor's wait in the host port, and BUSY_CYCLES must lie
// between the busy polls and the idle polls around them
task automatic test_accept_busy();
  logic [39:0] target;
  logic [39:0] held_sector;
  host.stall_pct = 0;
  host.gap_max   = 0;
  setup();
  target = alloc(512);
  held_sector = alloc(256);
  preload_random(target, 512);
  preload_random(held_sector, 256);
  wait_idle();

  for (int round = 0; round < 4; round++) begin
    bit held = round % 2 == 0;
    host_txn txn;
    bit stop = 1'b0;
    longint unsigned busy_cycles;
    longint unsigned record_cycle = 0;
    longint unsigned first_busy = 0;
    longint unsigned last_busy = 0;
    longint unsigned idle_before = 0;
    longint unsigned idle_after = 0;
    int unsigned idle_polls = 0;

    apb.write(RegControl, 32'h2);
    accept_status_polls.delete();
    accept_polling = 1'b1;
    if (held) hold_host_pieces(held_sector);

    fork
      while (!stop) begin
        logic [31:0] status;
        apb.read(RegStatus, status);
      end
      begin
        repeat (10) @(posedge clk_i);
        txn = accept_descriptor(make_descriptor(OpFill, TypeU32, 512, 0, 0, 64'(target), random64()));
        wait_accepted(txn);
        if (held) begin
          repeat (AcceptHoldCycles) @(posedge clk_i);
          hold_responses(held_sector, 1, 1'b0);
        end
        wait_host_idle();
        while (records_acknowledged < descriptors_sent - descriptors_refused) @(posedge clk_i);
        repeat (40) @(posedge clk_i);
        stop = 1'b1;
      end
    join
    accept_polling = 1'b0;
    read_counter('h040, busy_cycles);

    if (accept_record_b_cycle > txn.accept_cycle) record_cycle = accept_record_b_cycle;
    if (record_cycle == 0) begin
      tb_error("the descriptor's record was never acknowledged");
      continue;
    end

    // every poll from acceptance to the record's acknowledgement sees BUSY
    foreach (accept_status_polls[poll]) begin
      bit busy = accept_status_polls[poll][1];
      if (poll > txn.accept_cycle + 1 && poll < record_cycle && !busy) begin
        if (idle_polls == 0)
          tb_error($sformatf("round %0d: STATUS %h at cycle %0d, descriptor accepted at %0d and its record acknowledged at %0d",
                             round, accept_status_polls[poll], poll, txn.accept_cycle, record_cycle));
        idle_polls++;
      end
      if (busy) begin
        if (first_busy == 0) first_busy = poll;
        last_busy = poll;
      end else if (first_busy == 0) begin
        idle_before = poll;
      end else if (idle_after == 0) begin
        idle_after = poll;
      end
    end
    if (idle_polls > 0)
      tb_error($sformatf("round %0d: %0d polls without BUSY while the descriptor was accepted",
                         round, idle_polls));
    if (first_busy == 0 || idle_after == 0 || idle_before == 0) begin
      tb_error($sformatf("round %0d: no busy stretch between idle polls", round));
      continue;
    end

    // a poll can sample STATUS a cycle away from the counter's view
    $display("round %0d: accepted at %0d, record acknowledged at %0d, BUSY polled from %0d to %0d, BUSY_CYCLES %0d",
             round, txn.accept_cycle, record_cycle, first_busy, last_busy, busy_cycles);
    if (busy_cycles + 2 < last_busy - first_busy + 1 || busy_cycles > idle_after - idle_before + 1)
      tb_error($sformatf("round %0d: BUSY_CYCLES %0d, polls give %0d to %0d", round, busy_cycles,
                         last_busy - first_busy + 1, idle_after - idle_before + 1));
    if (busy_cycles + 2 < record_cycle - txn.accept_cycle)
      tb_error($sformatf("round %0d: BUSY_CYCLES %0d, the record was acknowledged %0d cycles after the acceptance",
                         round, busy_cycles, record_cycle - txn.accept_cycle));
  end
endtask
