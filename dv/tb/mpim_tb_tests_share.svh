// return share sweep

localparam int unsigned StreamShare = 48;
localparam logic [39:0] ShareWindow = HostBase + 40'hA0_0000;
localparam int unsigned SharePages = 16;
localparam int unsigned ShareSectors = 16 * SharePages;
localparam int unsigned ShareLengths[6] = '{1, 2, 4, 8, 16, 64};
localparam int unsigned ShareRates[4] = '{1, 2, 3, 0};
localparam longint unsigned ShareNever = 64'hFFFF_FFFF_FFFF_FFFF;
localparam logic [39:0] ShareNone = '1;

class share_read;
  string role;
  logic [39:0] addr;
  int unsigned beats;
  logic [7:0] id;
  int offset;
  bit measured;
  host_txn txn;
endclass

// one vault piece of a read, held at the vault until its stream lets it go
typedef struct {
  logic [31:0] sector;
  int unsigned stream;
  longint unsigned release_cycle;
  bit at_vault;
  longint unsigned ar_order;
  logic [5:0] vault_id;
  bit done;
} share_piece_t;

bit share_pace_on;
share_piece_t share_pieces[NumPorts][$];
int unsigned share_period[NumPorts];
int unsigned share_gap[NumPorts];
longint unsigned share_beat_start[NumPorts];
bit share_valid_seen[NumPorts];
bit share_taken_seen[NumPorts];
longint unsigned share_ar_count;
tb_random share_random = stream_random(StreamShare);

// Each port presents a new read beat at most once per period (0 draws 1 to 4 cycles per beat),
// and the pieces of one read on a port go out in address order. The holds are set at the
// falling edge for the vault's pick at the next rising edge, where the valid and ready values
// seen here are the ones the vault samples.
always @(negedge clk_i) begin
  if (share_pace_on && rst_ni) begin
    for (int port = 0; port < NumPorts; port++) begin
      automatic bit taken = m_axi_rvalid[port] && m_axi_rready[port];
      automatic bit fresh = m_axi_rvalid[port] &&
          (!share_valid_seen[port] || share_taken_seen[port]);
      automatic bit allowed;
      if (fresh) begin
        if (cycle < share_beat_start[port] + longint'(share_gap[port]))
          tb_error($sformatf("vault %0d presented a beat %0d cycles after the last, period %0d",
                             port, cycle - share_beat_start[port], share_gap[port]));
        share_beat_start[port] = cycle;
        share_gap[port] = share_period[port] == 0 ? 1 + share_random.next() % 4 :
            share_period[port];
      end
      share_valid_seen[port] = m_axi_rvalid[port];
      share_taken_seen[port] = taken;
      allowed = cycle + 1 >= share_beat_start[port] + longint'(share_gap[port]);

      // piece taken on ar
      if (m_axi_arvalid[port] && m_axi_arready[port]) begin
        foreach (share_pieces[port][i]) begin
          if (!share_pieces[port][i].at_vault &&
              share_pieces[port][i].sector == m_axi_araddr[port][39:8]) begin
            share_pieces[port][i].at_vault = 1'b1;
            share_pieces[port][i].vault_id = m_axi_arid[port];
            share_pieces[port][i].ar_order = share_ar_count++;
            break;
          end
        end
      end

      // last beat of the oldest piece of its vault id
      if (taken && m_axi_rlast[port]) begin
        automatic int oldest = -1;
        foreach (share_pieces[port][i]) begin
          if (share_pieces[port][i].at_vault && !share_pieces[port][i].done &&
              share_pieces[port][i].vault_id == m_axi_rid[port] &&
              (oldest < 0 || share_pieces[port][i].ar_order < share_pieces[port][oldest].ar_order))
            oldest = i;
        end
        if (oldest >= 0) share_pieces[port][oldest].done = 1'b1;
      end

      foreach (share_pieces[port][i]) begin
        automatic bit first_open = 1'b1;
        automatic logic [31:0] sector = share_pieces[port][i].sector;
        if (share_pieces[port][i].done) begin
          vault_hold_read_sector.delete(sector);
          continue;
        end
        for (int j = 0; j < i; j++)
        if (share_pieces[port][j].stream == share_pieces[port][i].stream &&
            !share_pieces[port][j].done)
          first_open = 1'b0;
        if (first_open && allowed && cycle + 1 >= share_pieces[port][i].release_cycle)
          vault_hold_read_sector.delete(sector);
        else vault_hold_read_sector[sector] = 1'b1;
      end
    end
  end
end

// results
typedef struct {
  string group;
  string name;
  int terms[3];
  int added;
} share_result_t;

share_result_t share_results[$];
string share_groups[$];
bit share_group_seen[string];
host_txn share_txns[$];

function automatic string share_rate_name(int unsigned period);
  if (period == 0) return "random";
  return $sformatf("1/%0d", period);
endfunction

function automatic int unsigned share_port(logic [31:0] sector);
  return int'(sector % NumPorts);
endfunction

function automatic void share_mark(logic [39:0] addr, int unsigned beats,
                                   ref bit used[int unsigned],
                                   ref int unsigned port_vault_beats[NumPorts]);
  logic [39:0] last = addr + 40'(64 * beats - 1);
  for (logic [31:0] sector = addr[39:8]; sector <= last[39:8]; sector++) begin
    logic [39:0] low = {sector, 8'h00} > addr ? {sector, 8'h00} : addr;
    logic [39:0] high = {sector, 8'hFF} < last ? {sector, 8'hFF} : last;
    used[int'(sector-ShareWindow[39:8])] = 1'b1;
    port_vault_beats[share_port(sector)] += int'((high - low + 1) / 32);
  end
endfunction

function automatic bit share_free(logic [39:0] addr, int unsigned beats,
                                  ref bit used[int unsigned]);
  logic [39:0] last = addr + 40'(64 * beats - 1);
  for (logic [31:0] sector = addr[39:8]; sector <= last[39:8]; sector++)
  if (used.exists(int'(sector - ShareWindow[39:8]))) return 1'b0;
  return 1'b1;
endfunction

// a long read at a sector start, never crossing its page
function automatic logic [39:0] share_long_addr(int unsigned beats, ref bit used[int unsigned]);
  int unsigned sectors = (beats + 3) / 4;
  for (int attempt = 0; attempt < 200; attempt++) begin
    int unsigned page = $urandom % SharePages;
    int unsigned first = sectors >= 16 ? 0 : $urandom % (16 - sectors + 1);
    logic [39:0] addr = ShareWindow + 40'(4096 * page + 256 * first);
    if (share_free(addr, beats, used)) return addr;
  end
  return ShareNone;
endfunction

// a short read inside one sector, on none of the ports to avoid, and on a port that no long
// read uses where one is left
function automatic logic [39:0] share_short_addr(int unsigned beats, ref bit used[int unsigned],
                                                 input int unsigned port_vault_beats[NumPorts],
                                                 input bit avoid[NumPorts]);
  bit idle_left = 1'b0;
  foreach (port_vault_beats[port])
  if (port_vault_beats[port] == 0 && !avoid[port]) idle_left = 1'b1;
  for (int attempt = 0; attempt < 400; attempt++) begin
    int unsigned sector = $urandom % ShareSectors;
    int unsigned port = share_port(32'(sector));
    logic [39:0] addr = ShareWindow + 40'(256 * sector + 64 * ($urandom % (5 - beats)));
    if (avoid[port] || (idle_left && port_vault_beats[port] != 0)) continue;
    if (share_free(addr, beats, used)) return addr;
  end
  return ShareNone;
endfunction

function automatic share_read share_make(string role, logic [39:0] addr, int unsigned beats,
                                         logic [7:0] id, int offset, bit measured);
  share_read read = new();
  read.role = role;
  read.addr = addr;
  read.beats = beats;
  read.id = id;
  read.offset = offset;
  read.measured = measured;
  return read;
endfunction

function automatic void share_forget(logic [39:0] addr);
  watch_host_read.delete(addr);
  host_ar_cycle.delete(addr);
  host_valid_cycle.delete(addr);
  piece_arvalid_cycle.delete(addr);
  piece_ar_cycle.delete(addr);
  piece_stalls_at_ar.delete(addr);
  needed_valid_cycle.delete(addr);
  needed_stalls.delete(addr);
endfunction

// one case: hold every piece at its vault, let the reads go at their offsets from t0, and take
// the added latency of each measured read
task automatic share_case(string group, string name, share_read reads[$],
                          int unsigned period[NumPorts], bit record, bit back_to_back = 1'b0);
  host_txn txns[$];
  longint unsigned start;
  longint unsigned t0;
  int earliest = 0;
  bit all_there;
  string row;
  foreach (reads[r]) begin
    if (reads[r].addr == ShareNone) begin
      tb_error($sformatf("%s %s: no free address for read %s", group, name, reads[r].role));
      return;
    end
  end
  if (!share_group_seen.exists(group)) begin
    share_group_seen[group] = 1'b1;
    share_groups.push_back(group);
  end

  @(negedge clk_i);
  foreach (period[port]) share_period[port] = period[port];
  foreach (reads[r]) begin
    logic [39:0] last = reads[r].addr + 40'(64 * reads[r].beats - 1);
    for (logic [31:0] sector = reads[r].addr[39:8]; sector <= last[39:8]; sector++) begin
      share_piece_t piece;
      piece.sector = sector;
      piece.stream = r;
      piece.release_cycle = ShareNever;
      piece.at_vault = 1'b0;
      piece.ar_order = 0;
      piece.vault_id = '0;
      piece.done = 1'b0;
      share_pieces[share_port(sector)].push_back(piece);
      vault_hold_read_sector[sector] = 1'b1;
    end
    if (reads[r].offset < earliest) earliest = reads[r].offset;
  end

  // Unless the case asks for back-to-back ARs, a read is sent once the pieces of the reads
  // before it are at their ports, so that its request term is that of an idle host port.
  start = cycle;
  foreach (reads[r]) begin
    if (reads[r].measured) watch_host_read[reads[r].addr] = 1'b1;
    reads[r].txn = host.read(reads[r].addr, reads[r].beats, reads[r].id);
    txns.push_back(reads[r].txn);
    share_txns.push_back(reads[r].txn);
    if (back_to_back && r + 1 < reads.size()) continue;
    do begin
      @(negedge clk_i);
      all_there = 1'b1;
      foreach (share_pieces[port])
      foreach (share_pieces[port][i])
      if (share_pieces[port][i].stream <= r && !share_pieces[port][i].at_vault) all_there = 1'b0;
    end while (!all_there && cycle < start + 2000);
  end
  if (!all_there)
    tb_error($sformatf("%s %s: pieces not at the vault after 2000 cycles", group, name));
  t0 = cycle + 3 + longint'(-earliest);
  foreach (share_pieces[port])
  foreach (share_pieces[port][i])
  share_pieces[port][i].release_cycle = t0 + longint'(reads[share_pieces[port][i].stream].offset);

  wait_reads_bounded(txns, 20000, $sformatf("%s %s", group, name));
  @(negedge clk_i);
  foreach (share_pieces[port]) begin
    foreach (share_pieces[port][i]) vault_hold_read_sector.delete(share_pieces[port][i].sector);
    share_pieces[port].delete();
  end

  row = $sformatf("share %s %s:", group, name);
  foreach (reads[r]) begin
    share_result_t result;
    if (!reads[r].measured) continue;
    if (read_latency(reads[r].addr, result.terms)) begin
      result.added = result.terms[0] + result.terms[1] + result.terms[2];
      result.group = group;
      result.name = $sformatf("%s id %0h %0d beats at %h, %s", reads[r].role, reads[r].id,
                              reads[r].beats, reads[r].addr, name);
      if (record) share_results.push_back(result);
      row = {row, $sformatf(" %s %0d (%0d+%0d+%0d, needed beat at t0 %0s%0d)", reads[r].role,
                            result.added, result.terms[0], result.terms[1], result.terms[2],
                            needed_valid_cycle[reads[r].addr] < t0 ? "-" : "+",
                            needed_valid_cycle[reads[r].addr] < t0 ?
                                t0 - needed_valid_cycle[reads[r].addr] :
                                needed_valid_cycle[reads[r].addr] - t0)};
    end
    share_forget(reads[r].addr);
  end
  $display("%s", row);
  repeat (4) @(posedge clk_i);
endtask

// cycles of the stream: vault beats on the busiest port at the rate, or the host beats
function automatic int unsigned share_span(int unsigned port_vault_beats[NumPorts],
                                           int unsigned host_beats, int unsigned rate);
  int unsigned most = 0;
  foreach (port_vault_beats[port])
  if (port_vault_beats[port] > most) most = port_vault_beats[port];
  most = rate == 0 ? (most * 5 + 1) / 2 : most * rate;
  return most > host_beats ? most : host_beats;
endfunction

// d from first to last in steps of stride, from a random phase
function automatic void share_offsets(ref int offsets[$], input int first, input int last,
                                      input int unsigned stride);
  offsets.delete();
  for (int d = first + int'($urandom % stride); d <= last; d += int'(stride)) offsets.push_back(d);
endfunction

// a comma-separated list of numbers from a plusarg, or the defaults
function automatic void share_list(string name, ref int unsigned values[$]);
  string text;
  int unsigned value = 0;
  bit digits = 1'b0;
  if (!$value$plusargs({name, "=%s"}, text)) return;
  values.delete();
  for (int i = 0; i <= text.len(); i++) begin
    if (i < text.len() && text[i] >= "0" && text[i] <= "9") begin
      value = value * 10 + int'(text[i] - "0");
      digits = 1'b1;
    end else begin
      if (digits) values.push_back(value);
      value = 0;
      digits = 1'b0;
    end
  end
  if (values.size() == 0) tb_error($sformatf("+%s=%s names no number", name, text));
endfunction

// a long read X and a short read Y of another id whose data comes d cycles after X's
task automatic share_single(int unsigned lengths[$], int unsigned rates[$],
                            int unsigned y_lengths[$], int unsigned stride, bit record);
  foreach (lengths[l]) begin
    foreach (rates[k]) begin
      foreach (y_lengths[y]) begin
        int unsigned length = lengths[l];
        int unsigned rate = rates[k];
        int unsigned period[NumPorts];
        int unsigned port_vault_beats[NumPorts];
        bit used[int unsigned];
        bit avoid[NumPorts];
        logic [39:0] x_addr;
        int offsets[$];
        string group = $sformatf("single X%0d rate %s Y%0d", length, share_rate_name(rate),
                                 y_lengths[y]);
        used.delete();
        foreach (port_vault_beats[port]) begin
          port_vault_beats[port] = 0;
          period[port] = rate;
          avoid[port] = 1'b0;
        end
        x_addr = share_long_addr(length, used);
        share_mark(x_addr, length, used, port_vault_beats);
        avoid[share_port(x_addr[39:8])] = 1'b1;
        share_offsets(offsets, -3, int'(share_span(port_vault_beats, length, rate)) + 3, stride);
        foreach (offsets[i]) begin
          share_read reads[$];
          logic [7:0] x_id = 8'($urandom);
          logic [7:0] y_id = 8'(x_id + 8'd1 + 8'($urandom % 255));
          reads.push_back(share_make("X", x_addr, length, x_id, 0, 1'b1));
          reads.push_back(share_make("Y", share_short_addr(y_lengths[y], used, port_vault_beats,
                                                           avoid), y_lengths[y], y_id,
                                     offsets[i], 1'b1));
          share_case(group, $sformatf("d %0d", offsets[i]), reads, period, record);
        end
      end
    end
  end
endtask

// two long reads streaming at once from two ports, and a short read arriving during them
task automatic share_pair(int unsigned rounds, int unsigned stride, bit record);
  int unsigned long_lengths[4] = '{4, 8, 16, 64};
  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned rate = ShareRates[round%4];
    int unsigned period[NumPorts];
    int unsigned port_vault_beats[NumPorts];
    bit used[int unsigned];
    bit avoid[NumPorts];
    int unsigned length[2];
    logic [39:0] addr[2];
    int lag = int'($urandom % 3);
    int offsets[$];
    string group;
    used.delete();
    foreach (port_vault_beats[port]) begin
      port_vault_beats[port] = 0;
      period[port] = rate;
      avoid[port] = 1'b0;
    end
    length[0] = long_lengths[$urandom%4];
    addr[0] = share_long_addr(length[0], used);
    share_mark(addr[0], length[0], used, port_vault_beats);
    avoid[share_port(addr[0][39:8])] = 1'b1;
    addr[1] = ShareNone;
    for (int attempt = 0; attempt < 100; attempt++) begin
      length[1] = long_lengths[$urandom%4];
      addr[1] = share_long_addr(length[1], used);
      if (addr[1] != ShareNone && !avoid[share_port(addr[1][39:8])]) break;
      addr[1] = ShareNone;
    end
    if (addr[1] == ShareNone) begin
      tb_error($sformatf("pair round %0d: no second long read on another port", round));
      continue;
    end
    share_mark(addr[1], length[1], used, port_vault_beats);
    avoid[share_port(addr[1][39:8])] = 1'b1;
    group = $sformatf("pair X%0d X%0d lag %0d rate %s", length[0], length[1], lag,
                      share_rate_name(rate));
    share_offsets(offsets, lag + 2,
                  lag + int'(share_span(port_vault_beats, length[0] + length[1], rate)) + 3,
                  stride);
    foreach (offsets[i]) begin
      share_read reads[$];
      int unsigned y_length = 1 + $urandom % 2;
      logic [7:0] id = 8'($urandom);
      reads.push_back(share_make("X", addr[0], length[0], id, 0, 1'b1));
      reads.push_back(share_make("X2", addr[1], length[1], 8'(id + 8'd1), lag, 1'b1));
      reads.push_back(share_make("Y", share_short_addr(y_length, used, port_vault_beats, avoid),
                                 y_length, 8'(id + 8'd2), offsets[i], 1'b1));
      share_case(group, $sformatf("Y%0d d %0d", y_length, offsets[i]), reads, period, record);
    end
  end
endtask

// the order of the problem report: Y's AR in the cycle after X's, so that Y's pieces queue
// behind X's in the host port, with Y's data after X's stream, apart from it, or together
task automatic share_order(int unsigned lengths[$], int unsigned y_lengths[$]);
  foreach (lengths[l]) begin
    foreach (y_lengths[y]) begin
      int unsigned period[NumPorts];
      int unsigned port_vault_beats[NumPorts];
      bit used[int unsigned];
      bit avoid[NumPorts];
      logic [39:0] x_addr;
      int unsigned span;
      int offsets[3];
      string group = $sformatf("order X%0d Y%0d", lengths[l], y_lengths[y]);
      used.delete();
      foreach (port_vault_beats[port]) begin
        port_vault_beats[port] = 0;
        period[port] = 1;
        avoid[port] = 1'b0;
      end
      x_addr = share_long_addr(lengths[l], used);
      share_mark(x_addr, lengths[l], used, port_vault_beats);
      avoid[share_port(x_addr[39:8])] = 1'b1;
      span = share_span(port_vault_beats, lengths[l], 1);
      offsets = '{0, 1, int'(span) + 16};
      foreach (offsets[i]) begin
        share_read reads[$];
        logic [7:0] x_id = 8'($urandom);
        reads.push_back(share_make("X", x_addr, lengths[l], x_id, 0, 1'b1));
        reads.push_back(share_make("Y", share_short_addr(y_lengths[y], used, port_vault_beats,
                                                         avoid), y_lengths[y], 8'(x_id + 8'd1),
                                   offsets[i], 1'b1));
        share_case(group, $sformatf("d %0d", offsets[i]), reads, period, 1'b1, 1'b1);
      end
    end
  end
endtask

// rounds of reads of random lengths and starts on many ids, some sharing an id, every port at
// a rate of its own. A read with an id of its own in the round is measured, and the measured
// reads are let go at least four cycles apart, so that at most two first beats can meet.
task automatic share_mix(int unsigned rounds, bit record);
  int unsigned mix_lengths[9] = '{1, 2, 3, 4, 5, 8, 16, 32, 64};
  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned period[NumPorts];
    int unsigned port_vault_beats[NumPorts];
    int unsigned port_pieces[NumPorts];
    bit used[int unsigned];
    share_read reads[$];
    logic [7:0] ids[$];
    int slots[$];
    int unsigned target = 5 + $urandom % 6;
    int unsigned granules = 0;
    int unsigned measured = 0;
    logic [7:0] base_id = 8'($urandom);
    used.delete();
    foreach (period[port]) begin
      period[port] = ShareRates[$urandom%4];
      port_vault_beats[port] = 0;
      port_pieces[port] = 0;
    end
    for (int attempt = 0; attempt < 200 && reads.size() < target; attempt++) begin
      int unsigned beats = mix_lengths[$urandom%9];
      int unsigned page = $urandom % SharePages;
      int unsigned first = $urandom % (64 - beats + 1);
      logic [39:0] addr = ShareWindow + 40'(4096 * page + 64 * first);
      logic [39:0] last = addr + 40'(64 * beats - 1);
      bit fits = 1'b1;
      bit shared;
      logic [7:0] id;
      if (!share_free(addr, beats, used) || granules + beats > 128) continue;
      for (logic [31:0] sector = addr[39:8]; sector <= last[39:8]; sector++)
      if (port_pieces[share_port(sector)] >= 12) fits = 1'b0;
      if (!fits) continue;
      for (logic [31:0] sector = addr[39:8]; sector <= last[39:8]; sector++)
      port_pieces[share_port(sector)]++;
      share_mark(addr, beats, used, port_vault_beats);
      granules += beats;
      shared = ids.size() > 0 && $urandom % 4 == 0;
      id = shared ? ids[$urandom%ids.size()] : 8'(base_id + 8'(ids.size()));
      if (!shared) ids.push_back(id);
      reads.push_back(share_make(shared ? "S" : $sformatf("M%0d", measured), addr, beats, id, 0,
                                 !shared));
      if (!shared) measured++;
    end

    // measured reads four to eight cycles apart in random order, the others anywhere among them
    for (int m = 0; m < int'(measured); m++) slots.push_back(6 * m + int'($urandom % 3));
    slots.shuffle();
    foreach (reads[r]) begin
      if (reads[r].measured) reads[r].offset = slots.pop_front();
      else reads[r].offset = int'($urandom % (6 * measured + 1));
    end
    share_case("mix", $sformatf("round %0d, %0d reads", round, reads.size()), reads, period,
               record);
  end
endtask

function automatic void share_report(bit check);
  share_result_t worst;
  int unsigned over = 0;
  worst.added = -1000;
  foreach (share_groups[g]) begin
    int unsigned count = 0;
    longint sum = 0;
    share_result_t most;
    most.added = -1000;
    foreach (share_results[i]) begin
      if (share_results[i].group != share_groups[g]) continue;
      count++;
      sum += longint'(share_results[i].added);
      if (share_results[i].added > most.added) most = share_results[i];
    end
    if (count == 0) continue;
    $display("MEASURE host_return_share %s: %0d reads, added mean %0.2f max %0d (%s: %0d+%0d+%0d)",
             share_groups[g], count, real'(sum) / count, most.added, most.name, most.terms[0],
             most.terms[1], most.terms[2]);
  end
  foreach (share_results[i]) begin
    if (share_results[i].added > HostAddedLimit) over++;
    if (share_results[i].added > worst.added) worst = share_results[i];
  end
  if (!check) return;
  if (share_results.size() == 0) begin
    tb_error("host_return_share measured no read");
    return;
  end
  $display("MEASURE host_return_share all: %0d reads, %0d above %0d, worst %0d",
           share_results.size(), over, HostAddedLimit, worst.added);
  if (over > 0)
    tb_error($sformatf("%0d of %0d reads gained more than %0d cycles, worst %0d for %s in %s (request %0d, back-pressure %0d, response %0d)",
                       over, share_results.size(), HostAddedLimit, worst.added, worst.name,
                       worst.group, worst.terms[0], worst.terms[1], worst.terms[2]));
endfunction

task automatic test_host_return_share();
  string part = "single";
  int unsigned value;
  int unsigned lengths[$];
  int unsigned rates[$];
  int unsigned y_lengths[$];
  int unsigned stride = 1;
  int unsigned rounds = 12;
  bit random_rready;
  foreach (ShareLengths[l]) lengths.push_back(ShareLengths[l]);
  foreach (ShareRates[k]) rates.push_back(ShareRates[k]);
  y_lengths = '{1, 2};
  void'($value$plusargs("SHARE=%s", part));
  share_list("SHARE_X", lengths);
  share_list("SHARE_RATE", rates);
  share_list("SHARE_Y", y_lengths);
  if ($value$plusargs("SHARE_STRIDE=%d", value)) stride = value == 0 ? 1 : value;
  if ($value$plusargs("SHARE_ROUNDS=%d", value)) rounds = value;
  foreach (lengths[l])
  if (lengths[l] != 1 && lengths[l] != 2 && lengths[l] != 4 && lengths[l] != 8 &&
      lengths[l] != 16 && lengths[l] != 64)
    tb_error($sformatf("+SHARE_X: %0d beats is not a sweep length", lengths[l]));
  foreach (rates[k]) if (rates[k] > 3) tb_error($sformatf("+SHARE_RATE: %0d", rates[k]));
  foreach (y_lengths[y])
  if (y_lengths[y] < 1 || y_lengths[y] > 2) tb_error($sformatf("+SHARE_Y: %0d", y_lengths[y]));
  random_rready = part == "rready";
  fast_vault(1, 1);
  host.stall_pct = random_rready ? 30 : 0;
  $display("host_return_share %s: RREADY %s, X %p beats, rates %p (0 random), Y %p beats, d stride %0d, %0d rounds",
           part, random_rready ? "high in 70% of cycles, latency not checked" : "high", lengths,
           rates, y_lengths, stride, rounds);
  setup();
  preload_random(ShareWindow, 4096 * SharePages);
  wait_host_idle();
  share_pace_on = 1'b1;

  case (part)
    "single": share_single(lengths, rates, y_lengths, stride, 1'b1);
    "pair": share_pair(rounds, stride, 1'b1);
    "mix": share_mix(rounds, 1'b1);
    "order": share_order(lengths, y_lengths);
    "rready": begin
      share_single(lengths, rates, y_lengths, stride, 1'b0);
      share_pair(rounds, stride, 1'b0);
      share_mix(rounds, 1'b0);
    end
    default: tb_error($sformatf("unknown +SHARE=%s", part));
  endcase

  share_pace_on = 1'b0;
  host.stall_pct = 0;
  require_checked(share_txns);
  $display("MEASURE host_return_share reads issued %0d", share_txns.size());
  share_report(!random_rready);
endtask
