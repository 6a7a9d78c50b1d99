// return ring seen from the ports
// the testbench instances the block with the default HostReturnGranules, at every size
localparam int unsigned ReturnGranules = 256;

class return_burst;
  logic [7:0] id;
  int unsigned beats;
  int unsigned beats_seen;
  logic [47:0] piece_key[$];
  int unsigned piece_granules[$];
  int unsigned piece_last_beat[$];
  bit piece_offered[$];
  longint unsigned piece_offer_count[$];
endclass

bit return_watch_on;
return_burst return_bursts[$];
return_burst return_by_id[logic [7:0]][$];
return_burst return_by_key[logic [47:0]][$];
bit [NumPorts-1:0] return_ar_held;
longint unsigned return_granules_offered;
int unsigned return_lap_waits;
int unsigned return_split_waits;
int unsigned return_unmatched_pieces;

function automatic return_burst return_burst_of(logic [7:0] id, logic [39:0] addr,
                                                int unsigned beats);
  return_burst burst = new();
  logic [39:0] start = addr;
  logic [39:0] stop = addr + 40'(64 * beats);
  burst.id = id;
  burst.beats = beats;
  while (start < stop) begin
    logic [39:0] sector_end = {start[39:8] + 32'd1, 8'b0};
    logic [39:0] piece_end = sector_end < stop ? sector_end : stop;
    int unsigned bytes = int'(piece_end - start);
    burst.piece_key.push_back({start, 8'(bytes / 32 - 1)});
    burst.piece_granules.push_back(bytes / 64);
    burst.piece_last_beat.push_back(int'(piece_end - addr) / 64 - 1);
    burst.piece_offered.push_back(1'b0);
    burst.piece_offer_count.push_back(0);
    start = piece_end;
  end
  return burst;
endfunction

// a piece whose granules the ring head reached before its last beat left has made the next
// piece wait at the head for a granule of the previous lap
function automatic void return_piece_released(return_burst burst, int piece);
  longint unsigned since = return_granules_offered - burst.piece_offer_count[piece];
  if (since + burst.piece_granules[piece] < ReturnGranules) return;
  return_lap_waits++;
  foreach (return_bursts[i]) begin
    int unsigned offered = 0;
    foreach (return_bursts[i].piece_offered[k]) offered += return_bursts[i].piece_offered[k];
    if (offered == return_bursts[i].piece_offered.size()) continue;
    if (offered > 0) return_split_waits++;
    break;
  end
endfunction

always @(posedge clk_i) begin
  if (rst_ni && return_watch_on) begin
    if (s_axi_arvalid && s_axi_arready &&
        burst_legal(s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst)) begin
      automatic return_burst burst = return_burst_of(s_axi_arid, s_axi_araddr,
                                                     int'(s_axi_arlen) + 1);
      return_bursts.push_back(burst);
      return_by_id[s_axi_arid].push_back(burst);
      foreach (burst.piece_key[k]) return_by_key[burst.piece_key[k]].push_back(burst);
    end

    // pieces of equal address and length are matched to accepted reads oldest first
    for (int port = 0; port < NumPorts; port++) begin
      if (m_axi_arvalid[port] && m_axi_arid[port] >= 6'h20 && !return_ar_held[port]) begin
        automatic logic [47:0] key = {m_axi_araddr[port], m_axi_arlen[port]};
        if (!return_by_key.exists(key) || return_by_key[key].size() == 0) begin
          return_unmatched_pieces++;
        end else begin
          automatic return_burst burst = return_by_key[key].pop_front();
          foreach (burst.piece_key[k]) begin
            if (burst.piece_key[k] == key && !burst.piece_offered[k]) begin
              return_granules_offered += burst.piece_granules[k];
              burst.piece_offered[k] = 1'b1;
              burst.piece_offer_count[k] = return_granules_offered;
              break;
            end
          end
        end
      end
      return_ar_held[port] = m_axi_arvalid[port] && !m_axi_arready[port];
    end

    if (s_axi_rvalid && s_axi_rready && return_by_id.exists(s_axi_rid) &&
        return_by_id[s_axi_rid].size() > 0) begin
      automatic return_burst burst = return_by_id[s_axi_rid][0];
      foreach (burst.piece_last_beat[k])
      if (burst.piece_last_beat[k] == burst.beats_seen) return_piece_released(burst, k);
      burst.beats_seen++;
      if (burst.beats_seen == burst.beats) begin
        void'(return_by_id[s_axi_rid].pop_front());
        foreach (return_bursts[i]) begin
          if (return_bursts[i] == burst) begin
            return_bursts.delete(i);
            break;
          end
        end
      end
    end
  end
end

// reads of 1 to 8 beats over four sectors, up to 60 open, on a ring that laps many times
task automatic test_host_return_laps();
  logic [39:0] window = HostBase + 40'h8_0000;
  int unsigned reads = 3000;
  int unsigned id_count = 12 + $urandom % 9;
  host_txn sent[$];
  int unsigned value;
  if (!$test$plusargs("LAT_MIN")) vault_latency_min = 1;
  if (!$test$plusargs("LAT_MAX")) vault_latency_max = 320;
  if (!$test$plusargs("HOST_STALL")) host.stall_pct = 30;
  if ($value$plusargs("READS=%d", value)) reads = value;
  $display("latency %0d to %0d, vault stall %0d%%, host stall %0d%%, %0d ids", vault_latency_min,
           vault_latency_max, vault_stall_pct, host.stall_pct, id_count);
  setup();
  preload_random(window, 1024);
  wait_host_idle();
  return_watch_on = 1'b1;

  for (int n = 0; n < int'(reads); n++) begin
    logic [7:0] id = 8'(11 * ($urandom % id_count) + 5);
    int unsigned offset = 64 * ($urandom % 16);
    int unsigned beats = 1 + $urandom % 8;
    if (offset + 64 * beats > 1024) beats = (1024 - offset) / 64;
    sent.push_back(host.read(window + 40'(offset), beats, id));

    if (n % 200 == 199) begin
      int unsigned start_beat = $urandom % 4;
      host_write_beats(window + 40'(256 * ($urandom % 4) + 64 * start_beat),
                       1 + $urandom % (4 - start_beat), id, 3'd6, 2'b01, $urandom % 2 == 0);
    end

    while (host.outstanding >= 60) @(posedge clk_i);
  end
  wait_host_idle();
  return_watch_on = 1'b0;

  require_checked(sent);
  $display("MEASURE host_return_laps reads %0d, pieces released after the head reached them %0d, of them while a started read waited %0d, r beats interleaved %0d",
           sent.size(), return_lap_waits, return_split_waits, host_r_interleaves);
  if (return_unmatched_pieces > 0)
    tb_error($sformatf("%0d host read pieces matched no accepted read", return_unmatched_pieces));
  if (return_bursts.size() > 0)
    tb_error($sformatf("%0d reads still open in the ring watch", return_bursts.size()));
  if (return_split_waits == 0)
    tb_error("no read with a piece issued waited at the ring head for a granule of the previous lap");
endtask

// an error read between a long read that must wait and a short read of the same id
localparam int unsigned ErrorReadBound = 6000;

task automatic test_host_error_read_order();
  logic [39:0] source;
  logic [39:0] page;
  logic [39:0] others = HostBase + 40'h4_0000;
  host_txn own[$];
  host_txn passing[$];
  longint unsigned release_cycle;
  setup();
  source = alloc(2048);
  page = alloc(4096, 4096);
  preload_random(source, 2048);
  preload_random(page, 4096);
  preload_random(others, 56 * 256);
  wait_idle();

  // the copy owes the upper half of the page until its first source sector returns
  vault_hold_read_sector[source[39:8]] = 1'b1;
  issue(copy_descriptor(source, page + 40'h800, 2048));
  wait_host_idle();
  repeat (20) @(posedge clk_i);

  own.push_back(host.read(page, 64, 8'h00));
  own.push_back(host.read(page + 40'h308, 1, 8'h00));
  own.push_back(host.read(page + 40'h40, 2, 8'h00));
  while (host.read_queue.size() > 0) @(posedge clk_i);
  repeat (50) @(posedge clk_i);

  // 224 granules of other ids move the ring head to 30 granules short of the short read's
  // granules, so that the long read would need them if the short read had issued first
  for (int n = 0; n < 56; n++) passing.push_back(host.read(others + 40'(256 * n), 4, 8'(1 + n % 8)));
  foreach (passing[i]) while (!passing[i].done) @(posedge clk_i);
  repeat (50) @(posedge clk_i);
  foreach (own[i])
  if (own[i].done)
    tb_error($sformatf("read id 0 at %h answered before the command it waits for", own[i].addr));

  release_cycle = cycle;
  vault_hold_read_sector.delete(source[39:8]);
  while (cycle < release_cycle + ErrorReadBound && host.outstanding > 0) @(posedge clk_i);
  foreach (own[i])
  if (!own[i].done)
    tb_error($sformatf("read id 0 at %h beats %0d not answered %0d cycles after the release, %0d beats in",
                       own[i].addr, int'(own[i].len) + 1, ErrorReadBound, own[i].rdata.size()));
  if (host.outstanding > 0) begin
    // stop here, because the watchdog would only add a second report of the same hang
    $display("FAIL %s seed %0d: %0d host bursts unanswered, %0d errors", test_name, seed,
             host.outstanding, errors);
    $finish;
  end
  require_checked(own);
  require_checked(passing);
  $display("reads of id 0 answered %0d cycles after the release", cycle - release_cycle);
endtask

// eight reads that wait for one command, then a read, a write and a descriptor that overlap nothing
localparam int unsigned WaitingReadWindow = 1500;

task automatic test_host_waiting_reads();
  logic [39:0] source;
  logic [39:0] destination;
  logic [39:0] free_read;
  logic [39:0] free_write;
  logic [39:0] copy_source;
  logic [39:0] copy_destination;
  host_txn waiting[$];
  host_txn free[$];
  host_txn free_reads[$];
  host_txn descriptor;
  longint unsigned start;
  longint unsigned free_sent;
  int most = -1000;
  int unsigned first;
  if (!$test$plusargs("LAT_MIN")) vault_latency_min = 2;
  if (!$test$plusargs("LAT_MAX")) vault_latency_max = 6;
  host.stall_pct = 0;
  setup();
  source = alloc(2048);
  destination = alloc(2048);
  free_read = alloc(256);
  free_write = alloc(256);
  copy_source = alloc(256);
  copy_destination = alloc(256);
  preload_random(source, 2048);
  preload_random(destination, 2048);
  preload_random(free_read, 256);
  preload_random(free_write, 256);
  preload_random(copy_source, 256);
  preload_random(copy_destination, 256);
  wait_idle();
  clear_order_monitors();

  for (int sector = 0; sector < 8; sector++) vault_hold_read_sector[source[39:8] + 32'(sector)] = 1'b1;
  issue(copy_descriptor(source, destination, 2048));
  wait_host_idle();
  repeat (10) @(posedge clk_i);

  for (int sector = 0; sector < 8; sector++)
  waiting.push_back(host.read(destination + 40'(256 * sector), 1, 8'(sector + 1)));
  while (host.read_queue.size() > 0) @(posedge clk_i);
  repeat (20) @(posedge clk_i);

  // the free read is measured as in the latency tests
  first = measured_reads.size();
  watch_host_read[free_read] = 1'b1;
  measured_reads.push_back(free_read);
  free_sent = cycle;
  free_reads.push_back(host.read(free_read, 2, 8'd100));
  free.push_back(free_reads[0]);
  repeat (20) @(posedge clk_i);
  free.push_back(hold_write(free_write, 2, 8'd101));
  begin
    logic [511:0] data[$];
    logic [ 63:0] strb[$];
    data.push_back(copy_descriptor(copy_source, copy_destination, 256));
    data[0][47:32] = next_tag++;
    strb.push_back('1);
    mark_touched(copy_destination, 256);
    descriptor = host.write(ApertureBase + 40'h80, data, strb, 8'd102);
  end

  start = cycle;
  while (cycle < start + WaitingReadWindow) @(posedge clk_i);
  foreach (free[i])
  if (!free[i].done)
    tb_error($sformatf("access id %0d at %h not done %0d cycles after the eight reads waited",
                       free[i].id, free[i].addr, WaitingReadWindow));
  if (!descriptor.done)
    tb_error($sformatf("descriptor not answered %0d cycles after the eight reads waited",
                       WaitingReadWindow));
  if (!order_first_source_read.exists(copy_source[39:8]))
    tb_error("the later command read nothing while the eight reads waited");
  foreach (waiting[i])
  if (waiting[i].done)
    tb_error($sformatf("read id %0d at %h answered before the command it waits for",
                       waiting[i].id, waiting[i].addr));

  vault_hold_read_sector.delete();
  wait_host_idle();
  $display("MEASURE host_waiting_reads read of id 100 sent at %0d, accepted at %0d, done at %0d, hold released at %0d",
           free_sent, free_reads[0].accept_cycle, free_reads[0].done_cycle, start + WaitingReadWindow);
  require_checked(waiting);
  require_checked(free_reads);
  report_latency_phase("behind_eight_waiting", first, most);
endtask
