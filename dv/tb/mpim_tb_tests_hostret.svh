// host RREADY patterns
typedef enum int {
  RreadyHigh,
  RreadyToggle,
  RreadyRandom,
  RreadyLongStalls
} rready_mode_e;

localparam int unsigned StreamRready = 40;

rready_mode_e rready_mode = RreadyHigh;
bit rready_driver_on;
bit rready_driver_started;
tb_random rready_random = stream_random(StreamRready);

function automatic string rready_name(rready_mode_e mode);
  case (mode)
    RreadyHigh: return "high";
    RreadyToggle: return "toggling";
    RreadyRandom: return "random";
    default: return "long_stalls";
  endcase
endfunction

// the host agent draws RREADY at every edge against stall_pct, so 0 holds it high and 100 low.
// The knob is written at the falling edge to stay clear of that draw.
task automatic drive_rready();
  bit low = 1'b0;
  int unsigned run = 0;
  forever begin
    @(negedge clk_i);
    if (!rready_driver_on) continue;
    case (rready_mode)
      RreadyHigh: low = 1'b0;
      RreadyToggle: low = !low;
      RreadyRandom: low = rready_random.next() % 2 == 0;
      default: begin
        if (run == 0) begin
          low = !low;
          run = low ? 30 + rready_random.next() % 61 : 1 + rready_random.next() % 40;
        end
        run--;
      end
    endcase
    host.stall_pct = low ? 100 : 0;
  end
endtask

task automatic start_rready(rready_mode_e mode);
  if (!rready_driver_started) begin
    rready_driver_started = 1'b1;
    fork
      drive_rready();
    join_none
  end
  @(negedge clk_i);
  rready_mode = mode;
  rready_driver_on = 1'b1;
endtask

task automatic stop_rready();
  @(negedge clk_i);
  rready_driver_on = 1'b0;
  host.stall_pct = 0;
endtask

// short vault latency and no vault stalls unless the test line sets them
function automatic void fast_vault(int unsigned latency_min, int unsigned latency_max);
  if (!$test$plusargs("LAT_MIN")) vault_latency_min = latency_min;
  if (!$test$plusargs("LAT_MAX")) vault_latency_max = latency_max;
  if (!$test$plusargs("VAULT_STALL")) vault_stall_pct = 0;
  if (!$test$plusargs("HOST_GAP")) host.gap_max = 0;
  host.stall_pct = 0;
endfunction

// stop at a hang here, because the watchdog would only report it later and without the reads
task automatic wait_reads_bounded(host_txn reads[$], int unsigned limit, string phase);
  longint unsigned start = cycle;
  int unsigned open = 0;
  foreach (reads[i]) while (!reads[i].done && cycle < start + limit) @(posedge clk_i);
  foreach (reads[i]) begin
    if (reads[i].done) continue;
    open++;
    if (open <= 4)
      tb_error($sformatf("%s: read id %0h addr %h beats %0d not answered %0d cycles after %0d, %0d beats in",
                         phase, reads[i].id, reads[i].addr, int'(reads[i].len) + 1, limit, start,
                         reads[i].rdata.size()));
  end
  if (open > 0) begin
    $display("FAIL %s seed %0d: %0d host reads unanswered in %s, %0d errors", test_name, seed,
             open, phase, errors);
    $finish;
  end
endtask

// R channel seen from the host port
longint unsigned return_last_beat_cycle;
logic [7:0] return_last_beat_id;
bit return_beat_seen;
int unsigned return_id_switches;
int unsigned return_beats;
longint unsigned return_open_beat_cycle[logic [7:0]];
bit return_open[logic [7:0]];
int unsigned return_longest_gap;
bit return_gap_watch;

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    return_beat_seen = 1'b0;
    return_open.delete();
  end else if (s_axi_rvalid && s_axi_rready) begin
    return_beats++;
    if (return_beat_seen && return_last_beat_cycle + 1 == cycle && return_last_beat_id != s_axi_rid)
      return_id_switches++;

    // gaps inside a burst read alone, while RREADY is held high
    if (return_open.exists(s_axi_rid) && return_open[s_axi_rid] && return_gap_watch &&
        rready_driver_on && rready_mode == RreadyHigh &&
        int'(cycle - return_open_beat_cycle[s_axi_rid]) > int'(return_longest_gap)) begin
      return_longest_gap = int'(cycle - return_open_beat_cycle[s_axi_rid]);
    end
    return_open[s_axi_rid] = !s_axi_rlast;
    return_open_beat_cycle[s_axi_rid] = cycle;
    return_beat_seen = 1'b1;
    return_last_beat_cycle = cycle;
    return_last_beat_id = s_axi_rid;
  end
end

function automatic void clear_return_counts();
  return_id_switches = 0;
  return_beats = 0;
  return_longest_gap = 0;
endfunction

// consecutive beats of one burst, a read at a time and back to back on few ids
localparam int unsigned CutLengths[8] = '{1, 2, 3, 4, 5, 8, 16, 64};

// a start at the given 64-B offset of a sector, or anywhere in the page when none fits
function automatic logic [39:0] cut_start(logic [39:0] window, int unsigned beats,
                                          int unsigned granule);
  logic [39:0] page = window + 40'(4096 * ($urandom % 16));
  int unsigned room = 64 - beats;
  int unsigned offset = $urandom % (room + 1);
  if (room >= granule) offset = granule + 4 * ($urandom % ((room - granule) / 4 + 1));
  return page + 40'(64 * offset);
endfunction

task automatic test_host_burst_cut_through();
  logic [39:0] window = HostBase + 40'h30_0000;
  rready_mode_e modes[4] = '{RreadyHigh, RreadyToggle, RreadyRandom, RreadyLongStalls};
  host_txn all_reads[$];
  fast_vault(1, 4);
  $display("latency %0d to %0d, vault stall %0d%%", vault_latency_min, vault_latency_max,
           vault_stall_pct);
  setup();
  preload_random(window, 65536);
  wait_host_idle();

  foreach (modes[m]) begin
    host_txn single[$];
    host_txn queued[$];
    int unsigned id_count = 1 + $urandom % 3;
    longint unsigned start_cycle = cycle;
    start_rready(modes[m]);
    clear_return_counts();

    // one read at a time, every length from three starts in a sector, aligned first
    return_gap_watch = 1'b1;
    foreach (CutLengths[l]) begin
      for (int start = 0; start < 3; start++) begin
        int unsigned granule = start == 0 ? 0 : 1 + $urandom % 3;
        host_txn txn = host.read(cut_start(window, CutLengths[l], granule), CutLengths[l],
                                 8'($urandom % 256));
        host_txn one[$];
        one.push_back(txn);
        single.push_back(txn);
        wait_reads_bounded(one, 30000, {"single ", rready_name(modes[m])});
      end
    end

    return_gap_watch = 1'b0;

    // back to back, so the next read of an id becomes the oldest as the last one leaves
    for (int n = 0; n < 16; n++) begin
      int unsigned beats = CutLengths[$urandom%8];
      queued.push_back(host.read(cut_start(window, beats, $urandom % 4), beats,
                                 8'(8'h40 + $urandom % id_count)));
    end
    wait_reads_bounded(queued, 60000, {"queued ", rready_name(modes[m])});
    stop_rready();

    $display("MEASURE host_burst_cut_through rready %s: %0d single and %0d queued reads on %0d ids, %0d beats in %0d cycles, longest gap between beats of a read alone with RREADY high %0d",
             rready_name(modes[m]), single.size(), queued.size(), id_count, return_beats,
             cycle - start_cycle, return_longest_gap);
    foreach (single[i]) all_reads.push_back(single[i]);
    foreach (queued[i]) all_reads.push_back(queued[i]);
  end
  require_checked(all_reads);
endtask

// one- and two-beat reads of many ids, held at the vault and let go in reverse order, with
// illegal reads between them
localparam int unsigned ReverseRounds = 12;

function automatic host_txn illegal_read(logic [39:0] page, logic [7:0] id);
  logic [39:0] addr = page + 40'(64 * ($urandom % 48));
  case ($urandom % 5)
    0: return host.read(addr + 40'(8 * (1 + $urandom % 7)), 1 + $urandom % 2, id);
    1: return host.read(addr, 1 + $urandom % 2, id, 3'd5);
    2: return host.read(addr, 1 + $urandom % 2, id, 3'd6, 2'b00);
    3: return host.read(addr, 2, id, 3'd6, 2'b10);
    default: return host.read(page + 40'hFC0, 2 + $urandom % 2, id);
  endcase
endfunction

task automatic test_host_return_reverse();
  logic [39:0] window = HostBase + 40'h40_0000;
  int unsigned window_sectors = 512;
  int unsigned id_count = 16 + $urandom % 17;
  int unsigned error_reads = 0;
  int unsigned early_errors = 0;
  int unsigned switches = 0;
  int unsigned beats = 0;
  host_txn all_reads[$];
  fast_vault(1, 4);
  $display("latency %0d to %0d, vault stall %0d%%, %0d ids", vault_latency_min,
           vault_latency_max, vault_stall_pct, id_count);
  setup();
  preload_random(window, 256 * window_sectors);
  wait_host_idle();

  for (int round = 0; round < int'(ReverseRounds); round++) begin
    rready_mode_e mode = rready_mode_e'(round % 4);
    int unsigned port_pieces[NumPorts];
    int unsigned pieces = 0;
    int unsigned granules = 0;
    int unsigned target = 24 + $urandom % 40;
    bit used[int unsigned];
    logic [31:0] release_order[$];
    host_txn round_reads[$];
    host_txn errors_behind[$];
    bit id_waits[logic [7:0]];
    longint unsigned start;
    int unsigned at_vault = 0;
    foreach (port_pieces[port]) port_pieces[port] = 0;
    used.delete();
    release_order.delete();
    round_reads.delete();
    errors_behind.delete();
    id_waits.delete();

    // every legal read gets fresh sectors, all held until the release
    while (round_reads.size() < target) begin
      logic [7:0] id = 8'(7 * ($urandom % id_count) + 1);
      if ($urandom % 5 == 0) begin
        host_txn txn = illegal_read(window + 40'(4096 * ($urandom % (window_sectors / 16))), id);
        round_reads.push_back(txn);
        error_reads++;
        if (id_waits.exists(id)) errors_behind.push_back(txn);
      end else begin
        int unsigned sector = $urandom % (window_sectors - 1);
        int unsigned read_beats = 1 + $urandom % 2;
        int unsigned offset = 64 * ($urandom % (5 - read_beats));
        logic [39:0] addr;
        int unsigned spans;
        if ($urandom % 4 == 0) begin
          read_beats = 2;
          offset = 192;
        end
        spans = offset + 64 * read_beats > 256 ? 2 : 1;
        if (used.exists(sector) || used.exists(sector + 1)) continue;
        if (spans == 2 && sector % 16 == 15) continue;
        if (port_pieces[sector % NumPorts] >= 24 || port_pieces[(sector + 1) % NumPorts] >= 24 ||
            granules + read_beats > 200 || pieces + spans > 100)
          break;
        addr = window + 40'(256 * sector + offset);
        for (int s = 0; s < int'(spans); s++) begin
          used[sector+s] = 1'b1;
          port_pieces[(sector+s)%NumPorts]++;
          release_order.push_front(addr[39:8] + 32'(s));
        end
        pieces += spans;
        granules += read_beats;
        @(negedge clk_i);
        for (int s = 0; s < int'(spans); s++) vault_hold_read_sector[addr[39:8]+32'(s)] = 1'b1;
        round_reads.push_back(host.read(addr, read_beats, id));
        id_waits[id] = 1'b1;
      end
    end

    // every piece at the vault before the release
    start = cycle;
    while (host.read_queue.size() > 0 && cycle < start + 4000) @(posedge clk_i);
    while (cycle < start + 4000) begin
      at_vault = 0;
      foreach (vault_reads_outstanding[port]) at_vault += vault_reads_outstanding[port];
      if (at_vault == pieces) break;
      @(posedge clk_i);
    end
    if (at_vault != pieces)
      $display("round %0d: %0d of %0d pieces at the vault before the release", round, at_vault,
               pieces);
    repeat (8) @(posedge clk_i);
    foreach (round_reads[i]) begin
      if (round_reads[i].legal && round_reads[i].done)
        tb_error($sformatf("round %0d: read id %0h addr %h answered while its sectors were held",
                           round, round_reads[i].id, round_reads[i].addr));
      if (!round_reads[i].legal && round_reads[i].done) early_errors++;
    end
    foreach (errors_behind[i])
    if (errors_behind[i].done)
      tb_error($sformatf("round %0d: illegal read id %0h addr %h answered ahead of a held read of its id",
                         round, errors_behind[i].id, errors_behind[i].addr));

    // release the youngest first, one sector every one or two cycles
    start_rready(mode);
    clear_return_counts();
    begin
      int unsigned pace = 1 + $urandom % 2;
      foreach (release_order[i]) begin
        @(negedge clk_i);
        vault_hold_read_sector.delete(release_order[i]);
        repeat (pace - 1) @(negedge clk_i);
      end
    end
    wait_reads_bounded(round_reads, 20000, $sformatf("round %0d", round));
    stop_rready();
    $display("round %0d rready %s: %0d reads, %0d pieces, %0d beats, %0d id changes between consecutive cycles",
             round, rready_name(mode), round_reads.size(), pieces, return_beats,
             return_id_switches);
    switches += return_id_switches;
    beats += return_beats;
    foreach (round_reads[i]) all_reads.push_back(round_reads[i]);
  end

  require_checked(all_reads);
  $display("MEASURE host_return_reverse reads %0d, illegal %0d, illegal answered before the release %0d, beats %0d, id changes between consecutive cycles %0d",
           all_reads.size(), error_reads, early_errors, beats, switches);
  if (switches == 0) tb_error("no R beat followed a beat of another id in the next cycle");
endtask

// reads of 4 KiB and of one beat alternating, so that pieces keep waiting at the ring head and
// take granules as soon as older pieces leave
localparam int unsigned WrapGranules = 256;

bit wrap_watch_on;
return_burst wrap_by_id[logic [7:0]][$];
return_burst wrap_by_key[logic [47:0]][$];
return_burst wrap_vault_burst[NumPorts][64][$];
int unsigned wrap_vault_piece[NumPorts][64][$];
int unsigned wrap_vault_beat[NumPorts][64];
bit [NumPorts-1:0] wrap_ar_held;
longint unsigned wrap_offered;
int wrap_held;
int wrap_held_most;
longint unsigned wrap_held_most_cycle;
bit wrap_granule_full[WrapGranules];
bit wrap_granule_used[WrapGranules];
longint unsigned wrap_granule_left[WrapGranules];
int unsigned wrap_reuse[5];
int unsigned wrap_same_cycle_offers;
int unsigned wrap_unmatched;

// granules are numbered in the order in which pieces are first presented on AR, ports in index
// order within a cycle. The data of a granule leaves with its host beat, and a piece counts as
// held until its last host beat.
always @(posedge clk_i) begin
  if (rst_ni && wrap_watch_on) begin
    automatic int unsigned offers = 0;
    if (s_axi_arvalid && s_axi_arready &&
        burst_legal(s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst)) begin
      automatic return_burst burst = return_burst_of(s_axi_arid, s_axi_araddr,
                                                     int'(s_axi_arlen) + 1);
      wrap_by_id[s_axi_arid].push_back(burst);
      foreach (burst.piece_key[k]) wrap_by_key[burst.piece_key[k]].push_back(burst);
    end

    // host beat out
    if (s_axi_rvalid && s_axi_rready && wrap_by_id.exists(s_axi_rid) &&
        wrap_by_id[s_axi_rid].size() > 0) begin
      automatic return_burst burst = wrap_by_id[s_axi_rid][0];
      automatic int unsigned first_beat = 0;
      foreach (burst.piece_last_beat[k]) begin
        if (burst.beats_seen >= first_beat && burst.beats_seen <= burst.piece_last_beat[k] &&
            burst.piece_offered[k]) begin
          automatic int unsigned granule = int'((burst.piece_offer_count[k] +
                                                 longint'(burst.beats_seen - first_beat)) %
                                                WrapGranules);
          wrap_granule_full[granule] = 1'b0;
          wrap_granule_left[granule] = cycle;
          if (burst.beats_seen == burst.piece_last_beat[k]) wrap_held -= burst.piece_granules[k];
        end
        first_beat = burst.piece_last_beat[k] + 1;
      end
      burst.beats_seen++;
      if (burst.beats_seen == burst.beats) void'(wrap_by_id[s_axi_rid].pop_front());
    end

    for (int port = 0; port < NumPorts; port++) begin
      automatic logic [5:0] rid = m_axi_rid[port];

      // piece offered
      if (m_axi_arvalid[port] && m_axi_arid[port] >= 6'h20 && !wrap_ar_held[port]) begin
        automatic logic [47:0] key = {m_axi_araddr[port], m_axi_arlen[port]};
        offers++;
        if (!wrap_by_key.exists(key) || wrap_by_key[key].size() == 0) begin
          wrap_unmatched++;
        end else begin
          automatic return_burst burst = wrap_by_key[key].pop_front();
          foreach (burst.piece_key[k]) begin
            if (burst.piece_key[k] == key && !burst.piece_offered[k]) begin
              burst.piece_offered[k] = 1'b1;
              burst.piece_offer_count[k] = wrap_offered;
              wrap_offered += burst.piece_granules[k];
              wrap_held += burst.piece_granules[k];
              if (wrap_held > wrap_held_most) begin
                wrap_held_most = wrap_held;
                wrap_held_most_cycle = cycle;
              end
              wrap_vault_burst[port][m_axi_arid[port]].push_back(burst);
              wrap_vault_piece[port][m_axi_arid[port]].push_back(k);
              break;
            end
          end
        end
      end
      wrap_ar_held[port] = m_axi_arvalid[port] && !m_axi_arready[port];

      // first vault beat of each granule: before the previous beat of the granule left, or
      // the cycles since it left
      if (m_axi_rvalid[port] && m_axi_rready[port] && rid >= 6'h20 &&
          wrap_vault_burst[port][rid].size() > 0) begin
        automatic return_burst burst = wrap_vault_burst[port][rid][0];
        automatic int unsigned piece = wrap_vault_piece[port][rid][0];
        automatic int unsigned beat = wrap_vault_beat[port][rid];
        automatic int unsigned granule = int'((burst.piece_offer_count[piece] +
                                               longint'(beat / 2)) % WrapGranules);
        if (beat % 2 == 0) begin
          if (wrap_granule_full[granule]) begin
            wrap_reuse[0]++;
          end else if (wrap_granule_used[granule]) begin
            automatic longint unsigned distance = cycle - wrap_granule_left[granule];
            wrap_reuse[distance > 2 ? 4 : distance + 1]++;
          end
          wrap_granule_full[granule] = 1'b1;
          wrap_granule_used[granule] = 1'b1;
        end
        wrap_vault_beat[port][rid]++;
        if (m_axi_rlast[port]) begin
          wrap_vault_beat[port][rid] = 0;
          void'(wrap_vault_burst[port][rid].pop_front());
          void'(wrap_vault_piece[port][rid].pop_front());
        end
      end
    end
    if (offers > 1) wrap_same_cycle_offers++;
  end
end

task automatic test_host_return_wrap();
  logic [39:0] window = HostBase + 40'h80_0000;
  int unsigned pairs = 36;
  int unsigned open_limit = 8 + $urandom % 5;
  int unsigned value;
  host_txn all_reads[$];
  fast_vault(0, 2);
  if ($value$plusargs("PAIRS=%d", value)) pairs = value;
  $display("latency %0d to %0d, vault stall %0d%%, up to %0d reads open", vault_latency_min,
           vault_latency_max, vault_stall_pct, open_limit);
  setup();
  preload_random(window, 65536);
  wait_host_idle();
  wrap_watch_on = 1'b1;

  // RREADY high for the first two thirds, then toggling, then in long stalls
  start_rready(RreadyHigh);
  for (int n = 0; n < int'(pairs); n++) begin
    logic [39:0] page = window + 40'(4096 * ($urandom % 16));
    logic [7:0] long_id = 8'(8'h10 + $urandom % 3);
    logic [7:0] short_id = $urandom % 4 == 0 ? long_id : 8'(8'h20 + $urandom % 6);
    if (n == 2 * pairs / 3) start_rready(RreadyToggle);
    if (n == 5 * pairs / 6) start_rready(RreadyLongStalls);
    all_reads.push_back(host.read(page, 64, long_id));
    all_reads.push_back(host.read(window + 40'(64 * ($urandom % 1024)), 1, short_id));
    while (host.outstanding >= open_limit) @(posedge clk_i);
  end
  wait_reads_bounded(all_reads, 100000, "wrap");
  stop_rready();
  wrap_watch_on = 1'b0;

  require_checked(all_reads);
  $display("MEASURE host_return_wrap reads %0d, granules offered %0d (%0d laps), pieces presented in a cycle with another %0d",
           all_reads.size(), wrap_offered, wrap_offered / WrapGranules, wrap_same_cycle_offers);
  $display("MEASURE host_return_wrap first vault beats into a used granule: before its previous beat left %0d, in the same cycle %0d, one cycle later %0d, two %0d, more %0d",
           wrap_reuse[0], wrap_reuse[1], wrap_reuse[2], wrap_reuse[3], wrap_reuse[4]);
  $display("MEASURE host_return_wrap most granules of pieces offered and not yet answered in full %0d (cycle %0d), buffer %0d",
           wrap_held_most, wrap_held_most_cycle, WrapGranules);
  if (wrap_unmatched > 0)
    tb_error($sformatf("%0d host read pieces matched no accepted read", wrap_unmatched));
  if (wrap_offered < 4 * WrapGranules) tb_error("the return ring lapped fewer than four times");
  if (wrap_reuse[0] + wrap_reuse[1] + wrap_reuse[2] == 0)
    tb_error("no vault beat landed in a granule within one cycle of its previous beat leaving");
endtask

// added latency of single reads of 1, 2 and 8 beats on an idle engine
task automatic idle_latency_read(logic [39:0] addr, int unsigned beats, logic [7:0] id,
                                 bit rready_low);
  host_txn txn;
  host_txn one[$];
  watch_host_read[addr] = 1'b1;
  measured_reads.push_back(addr);
  if (rready_low) begin
    @(negedge clk_i);
    host.stall_pct = 100;
  end
  txn = host.read(addr, beats, id);
  one.push_back(txn);
  if (rready_low) begin
    longint unsigned start = cycle;
    while (!host_valid_cycle.exists(addr) && cycle < start + 5000) @(posedge clk_i);
    if (!host_valid_cycle.exists(addr))
      tb_error($sformatf("read id %0h addr %h: no RVALID in 5000 cycles while RREADY was low", id,
                         addr));
    @(negedge clk_i);
    host.stall_pct = 0;
  end
  wait_reads_bounded(one, 5000, "idle latency");
  measured_txns.push_back(txn);
  repeat (40 + $urandom % 40) @(posedge clk_i);
endtask

task automatic test_host_idle_latency();
  logic [39:0] window = HostBase + 40'h60_0000;
  int unsigned lengths[3] = '{1, 2, 8};
  int unsigned next_page = 0;
  logic [7:0] next_id = 8'h90;
  int most = -1000;
  if (!$test$plusargs("VAULT_STALL")) vault_stall_pct = 0;
  host.stall_pct = 0;
  $display("latency %0d to %0d, vault stall %0d%%", vault_latency_min, vault_latency_max,
           vault_stall_pct);
  setup();
  preload_random(window, 65536);
  wait_host_idle();

  // every read has an address and an id of its own, and starts at each 64-B offset of a sector
  foreach (lengths[l]) begin
    int unsigned first = measured_reads.size();
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      for (int offset = 0; offset < 4; offset++) begin
        logic [39:0] addr = window + 40'(4096 * (next_page % 16) + 1024 * (next_page / 16) +
                                         64 * offset);
        next_page++;
        idle_latency_read(addr, lengths[l], next_id++, 1'b0);
      end
    end
    report_latency_phase($sformatf("idle_%0d_beats", lengths[l]), first, most);
  end

  // RREADY held low until the first RVALID, which must not wait for it
  begin
    int unsigned first = measured_reads.size();
    foreach (lengths[l]) begin
      for (int offset = 0; offset < 4; offset++) begin
        logic [39:0] addr = window + 40'(4096 * (next_page % 16) + 1024 * (next_page / 16) +
                                         64 * offset);
        next_page++;
        idle_latency_read(addr, lengths[l], next_id++, 1'b1);
      end
    end
    report_latency_phase("idle_rready_low", first, most);
  end
  require_checked(measured_txns);
  $display("MEASURE host_idle_latency_added_cycles %0d", most);
endtask
