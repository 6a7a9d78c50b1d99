// a one-beat read of another id whose data is ready while a four-beat burst streams from its vault
localparam int unsigned InterleaveDataCycle = 39;
localparam int InterleaveDelayFirst = -2;
localparam int InterleaveDelayLast = 14;
localparam int unsigned InterleaveZLate = 160;
localparam int unsigned InterleaveZBehindY = 10;
localparam int unsigned InterleavePortZ = 0;
localparam int unsigned InterleavePortX = 1;
localparam int unsigned InterleavePortY = 2;
localparam logic [7:0] InterleaveIdX = 8'h01;
localparam logic [7:0] InterleaveIdY = 8'h02;
localparam logic [7:0] InterleaveIdZ = 8'h03;

typedef enum int {
  InterleaveAlone,
  InterleaveWithLateZ,
  InterleaveWithZBehindY
} interleave_variant_e;

function automatic string interleave_variant_name(interleave_variant_e variant);
  case (variant)
    InterleaveAlone: return "without Z";
    InterleaveWithLateZ: return "with Z 160 cycles after X";
    default: return "with Z 10 cycles after Y";
  endcase
endfunction

// first RVALID of a host piece on each port, and host R beats by id
bit interleave_watch;
bit interleave_presented[NumPorts];
longint unsigned interleave_presented_cycle[NumPorts];
longint unsigned interleave_host_beats[logic [7:0]][$];

always @(posedge clk_i) begin
  if (rst_ni && interleave_watch) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (m_axi_rvalid[port] && m_axi_rid[port] >= 6'h20 && !interleave_presented[port]) begin
        interleave_presented[port] = 1'b1;
        interleave_presented_cycle[port] = cycle;
      end
    end
    if (s_axi_rvalid && s_axi_rready) interleave_host_beats[s_axi_rid].push_back(cycle);
  end
end

function automatic string interleave_beats(logic [7:0] id, longint unsigned origin);
  string text = "";
  if (!interleave_host_beats.exists(id)) return "-";
  foreach (interleave_host_beats[id][i]) begin
    if (i > 0) text = {text, " "};
    text = {text, $sformatf("%0d", longint'(interleave_host_beats[id][i] - origin))};
  end
  return text;
endfunction

// one case: X and Y, and Z in the variants that have it, each on sectors of its own
task automatic interleave_case(interleave_variant_e variant, int delay, int unsigned row,
                               ref host_txn all_reads[$], ref int worst, ref string worst_case,
                               ref string y_figures);
  logic [39:0] base = HostBase + 40'hC0_0000 + 40'(row * NumPorts * 256);
  logic [39:0] x_addr = base + 40'(InterleavePortX * 256);
  logic [39:0] y_addr = base + 40'(InterleavePortY * 256);
  logic [39:0] z_addr = base + 40'(InterleavePortZ * 256);
  bit with_z = variant != InterleaveAlone;
  host_txn x;
  host_txn y;
  host_txn z;
  host_txn reads[$];
  longint unsigned origin;
  longint unsigned due[NumPorts];
  bit held[NumPorts];
  int x_terms[3];
  int y_terms[3];
  int x_added;
  int y_added;
  string beats;
  string phase = $sformatf("%s d %0d", interleave_variant_name(variant), delay);

  preload_random(x_addr, 256);
  preload_random(y_addr, 256);
  if (with_z) preload_random(z_addr, 256);
  foreach (held[port]) held[port] = 1'b0;
  foreach (interleave_presented[port]) interleave_presented[port] = 1'b0;
  interleave_host_beats.delete();
  watch_host_read[x_addr] = 1'b1;
  watch_host_read[y_addr] = 1'b1;

  // every piece waits at its vault until the cycle its data is due
  @(negedge clk_i);
  vault_hold_read_sector[x_addr[39:8]] = 1'b1;
  vault_hold_read_sector[y_addr[39:8]] = 1'b1;
  held[InterleavePortX] = 1'b1;
  held[InterleavePortY] = 1'b1;
  if (with_z) begin
    vault_hold_read_sector[z_addr[39:8]] = 1'b1;
    held[InterleavePortZ] = 1'b1;
  end
  interleave_watch = 1'b1;
  if (with_z) begin
    z = host.read(z_addr, 1, InterleaveIdZ);
    reads.push_back(z);
  end
  x = host.read(x_addr, 4, InterleaveIdX);
  y = host.read(y_addr, 1, InterleaveIdY);
  reads.push_back(x);
  reads.push_back(y);

  // cycles count from the AR handshake of X
  begin
    longint unsigned start = cycle;
    while (!host_ar_cycle.exists(x_addr) && cycle < start + 200) @(negedge clk_i);
  end
  if (!host_ar_cycle.exists(x_addr)) begin
    tb_error($sformatf("%s: AR of X not accepted in 200 cycles", phase));
    vault_hold_read_sector.delete();
    wait_reads_bounded(reads, 2000, phase);
    interleave_watch = 1'b0;
    return;
  end
  origin = host_ar_cycle[x_addr];
  due[InterleavePortX] = origin + InterleaveDataCycle;
  due[InterleavePortY] = longint'(longint'(origin + InterleaveDataCycle) + delay);
  due[InterleavePortZ] = variant == InterleaveWithLateZ ? origin + InterleaveDataCycle +
      InterleaveZLate : due[InterleavePortY] + InterleaveZBehindY;

  // a sector let go at the falling edge of cycle n - 1 is presented in cycle n
  while (held[InterleavePortX] || held[InterleavePortY] || held[InterleavePortZ]) begin
    foreach (held[port]) begin
      if (held[port] && cycle + 1 >= due[port]) begin
        vault_hold_read_sector.delete(base[39:8] + 32'(port));
        held[port] = 1'b0;
      end
    end
    @(negedge clk_i);
  end
  wait_reads_bounded(reads, 2000, phase);
  repeat (4) @(posedge clk_i);
  interleave_watch = 1'b0;

  // the input as specified: AR order and the cycles each vault first presents its data
  if (y.accept_cycle != origin + 1)
    tb_error($sformatf("%s: AR of Y accepted in cycle %0d, expected 1", phase,
                       longint'(y.accept_cycle - origin)));
  if (with_z && z.accept_cycle + 1 != origin)
    tb_error($sformatf("%s: AR of Z accepted in cycle %0d, expected -1", phase,
                       longint'(z.accept_cycle) - longint'(origin)));
  foreach (due[port]) begin
    if (port == InterleavePortZ && !with_z) continue;
    if (port > InterleavePortY) break;
    if (!interleave_presented[port] || interleave_presented_cycle[port] != due[port])
      tb_error($sformatf("%s: vault %0d first presented its data in cycle %0d, due in %0d", phase,
                         port, interleave_presented[port] ?
                         longint'(interleave_presented_cycle[port]) - longint'(origin) : -1,
                         longint'(due[port]) - longint'(origin)));
  end

  foreach (reads[i]) all_reads.push_back(reads[i]);
  if (!read_latency(x_addr, x_terms) || !read_latency(y_addr, y_terms)) return;
  x_added = x_terms[0] + x_terms[1] + x_terms[2];
  y_added = y_terms[0] + y_terms[1] + y_terms[2];
  beats = {interleave_beats(InterleaveIdX, origin), " / ", interleave_beats(InterleaveIdY, origin)};
  if (with_z) beats = {beats, " / ", interleave_beats(InterleaveIdZ, origin)};
  $display("  %3d   %2d (%0d + %0d + %0d)   %2d (%0d + %0d + %0d)   %s", delay, x_added, x_terms[0],
           x_terms[1], x_terms[2], y_added, y_terms[0], y_terms[1], y_terms[2], beats);
  if (y_figures != "") y_figures = {y_figures, " "};
  y_figures = {y_figures, $sformatf("%0d", y_added)};
  if (y_added > worst) begin
    worst = y_added;
    worst_case = $sformatf("Y gains %0d cycles (%0d + %0d + %0d) at d %0d %s", y_added,
                           y_terms[0], y_terms[1], y_terms[2], delay,
                           interleave_variant_name(variant));
  end
  if (x_added > worst) begin
    worst = x_added;
    worst_case = $sformatf("X gains %0d cycles (%0d + %0d + %0d) at d %0d %s", x_added,
                           x_terms[0], x_terms[1], x_terms[2], delay,
                           interleave_variant_name(variant));
  end
endtask

task automatic test_host_return_interleave();
  interleave_variant_e variants[3] = '{InterleaveAlone, InterleaveWithLateZ, InterleaveWithZBehindY};
  host_txn all_reads[$];
  int worst = -1000;
  string worst_case = "";
  int unsigned row = 0;

  // the case needs exact data cycles, so latency, stalls and gaps are not taken from the line
  vault_latency_min = 1;
  vault_latency_max = 1;
  vault_stall_pct = 0;
  host.gap_max = 0;
  setup();
  @(negedge clk_i);
  host.stall_pct = 0;
  wait_host_idle();
  repeat (20) @(posedge clk_i);

  foreach (variants[v]) begin
    int variant_worst = -1000;
    string variant_case = "";
    string y_figures = "";
    $display("host_return_interleave %s, cycles from the AR handshake of X", interleave_variant_name(variants[v]));
    if (variants[v] == InterleaveAlone)
      $display("    d   X added          Y added          host R beats of X / Y");
    else $display("    d   X added          Y added          host R beats of X / Y / Z");
    for (int delay = InterleaveDelayFirst; delay <= InterleaveDelayLast; delay++) begin
      interleave_case(variants[v], delay, row, all_reads, variant_worst, variant_case, y_figures);
      row++;
      repeat (20) @(posedge clk_i);
    end
    $display("MEASURE host_return_interleave %s: Y added for d %0d to %0d: %s; worst: %s",
             interleave_variant_name(variants[v]), InterleaveDelayFirst, InterleaveDelayLast,
             y_figures, variant_case);
    if (variant_worst > worst) begin
      worst = variant_worst;
      worst_case = variant_case;
    end
  end

  require_checked(all_reads);
  $display("TARGET host_read_added_cycles_interleave %0.4f %0.4f", real'(worst),
           real'(HostAddedLimit));
  if (worst == -1000) tb_error("no case of host_return_interleave measured");
  else if (worst > HostAddedLimit)
    tb_error($sformatf("target host_read_added_cycles_interleave missed: %s, against %0d",
                       worst_case, HostAddedLimit));
endtask
