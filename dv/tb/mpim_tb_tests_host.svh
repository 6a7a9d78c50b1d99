// host read return order across ids
longint unsigned host_read_bytes_open;
longint unsigned host_read_bytes_peak;
int unsigned host_r_interleaves;
bit host_r_open;
logic [7:0] host_r_open_id;

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    host_read_bytes_open = 0;
    host_r_open = 1'b0;
  end else begin
    if (s_axi_arvalid && s_axi_arready && burst_legal(
            s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst
        ))
      host_read_bytes_open += (longint'(s_axi_arlen) + 1) * 64;
    if (verbose && s_axi_arvalid && s_axi_arready)
      $display("%0d: host ar id %0h addr %h beats %0d", cycle, s_axi_arid, s_axi_araddr,
               int'(s_axi_arlen) + 1);
    if (s_axi_rvalid && s_axi_rready) begin
      if (host_r_open && s_axi_rid != host_r_open_id) host_r_interleaves++;
      host_r_open = !s_axi_rlast;
      host_r_open_id = s_axi_rid;
      if (host_read_bytes_open >= 64) host_read_bytes_open -= 64;
    end
    if (host_read_bytes_open > host_read_bytes_peak) host_read_bytes_peak = host_read_bytes_open;
  end
end

// reads that finished while a read of another id accepted before them was still open
function automatic int unsigned reads_overtaken(host_txn reads[$]);
  int unsigned count = 0;
  foreach (reads[later]) begin
    foreach (reads[earlier]) begin
      if (reads[earlier].id != reads[later].id &&
          reads[earlier].accept_cycle < reads[later].accept_cycle &&
          reads[earlier].done_cycle > reads[later].done_cycle) begin
        count++;
        break;
      end
    end
  end
  return count;
endfunction

function automatic int unsigned reads_behind_own_id(host_txn reads[$]);
  int unsigned count = 0;
  foreach (reads[later]) begin
    foreach (reads[earlier]) begin
      if (earlier != later && reads[earlier].id == reads[later].id &&
          reads[earlier].accept_cycle < reads[later].accept_cycle &&
          reads[earlier].done_cycle > reads[later].accept_cycle) begin
        count++;
        break;
      end
    end
  end
  return count;
endfunction

function automatic void require_checked(host_txn reads[$]);
  int unsigned missing = 0;
  foreach (reads[i]) begin
    if (!reads[i].checked) begin
      missing++;
      if (missing <= 4)
        tb_error(
            $sformatf(
            "host read id %0h addr %h never compared with the model", reads[i].id, reads[i].addr));
    end
  end
endfunction

// engine stream of 16 KiB copies and adds whose destinations host reads may meet
logic [39:0] engine_destinations[$];
bit engine_stream_stop;
host_txn multi_id_reads[$];

task automatic engine_stream();
  while (!engine_stream_stop) begin
    logic [39:0] src_a = alloc(16384);
    logic [39:0] src_b = alloc(16384);
    logic [39:0] dst = alloc(16384);
    bit add = $urandom % 3 == 0;
    preload_random(src_a, 16384);
    if (add) preload_random(src_b, 16384);
    preload_random(dst, 16384);
    engine_destinations.push_back(dst);
    if (engine_destinations.size() > 4) void'(engine_destinations.pop_front());
    if (add) issue(add_descriptor(src_a, src_b, dst, 16384));
    else issue(copy_descriptor(src_a, dst, 16384));
  end
endtask

// one read of a drawn size: 64 B, 256 B, a burst of up to 4 KiB, or 16 KiB as four 4 KiB bursts
function automatic void multi_id_read(logic [39:0] window, int unsigned span, logic [7:0] id);
  int unsigned kind = $urandom % 20;
  if (kind < 8) begin
    multi_id_reads.push_back(host.read(window + 40'(64 * ($urandom % (span / 64))), 1, id));
  end else if (kind < 14) begin
    multi_id_reads.push_back(host.read(window + 40'(256 * ($urandom % (span / 256))), 4, id));
  end else if (kind < 18) begin
    logic [39:0] addr = window + 40'(64 * ($urandom % (span / 64)));
    int unsigned room = (4096 - int'(addr[11:0])) / 64;
    int unsigned beats = 2 + $urandom % 63;
    multi_id_reads.push_back(host.read(addr, beats > room ? room : beats, id));
  end else begin
    logic [39:0] addr = window + 40'(4096 * ($urandom % (span / 4096 - 3)));
    for (int page = 0; page < 4; page++)
    multi_id_reads.push_back(host.read(addr + 40'(4096 * page), 64, id));
  end
endfunction

// many ids of reads of 64 B to 16 KiB and of writes beside a continuous engine stream, with
// vault latency spread, reordering, interleaving and backpressure drawn from the seed
task automatic test_host_multi_id();
  logic [39:0] window = HostBase;
  int unsigned span = 65536;
  logic [39:0] next_write = HostBase + 40'h10_0000;
  int unsigned accesses = 400;
  int unsigned read_tags_choice[] = '{15, 15, 8, 24};
  int unsigned read_tags = read_tags_choice[$urandom%read_tags_choice.size()];
  int unsigned id_count = 8 + $urandom % 25;
  int unsigned value;
  if (!$test$plusargs("LAT_MIN")) vault_latency_min = 1 + $urandom % 100;
  if (!$test$plusargs("LAT_MAX")) vault_latency_max = vault_latency_min + 20 + $urandom % 200;
  if (!$test$plusargs("VAULT_STALL")) vault_stall_pct = $urandom % 25;
  if (!$test$plusargs("HOST_STALL")) host.stall_pct = $urandom % 40;
  if ($value$plusargs("ACCESSES=%d", value)) accesses = value;
  $display(
      "latency %0d to %0d, vault stall %0d%%, host stall %0d%%, ENGINE_READ_TAGS %0d, %0d ids",
      vault_latency_min, vault_latency_max, vault_stall_pct, host.stall_pct, read_tags, id_count);
  setup();
  set_read_tags(read_tags);
  preload_random(window, span);
  wait_host_idle();
  host_read_bytes_peak = 0;
  host_r_interleaves   = 0;
  engine_stream_stop   = 1'b0;

  fork
    engine_stream();
    begin
      for (int n = 0; n < int'(accesses); n++) begin
        logic [7:0] id = 8'(17 * ($urandom % id_count) + 3);
        int unsigned kind = $urandom % 16;

        // a few host reads meet an engine destination or a host write and wait
        if (kind == 0 && engine_destinations.size() > 0) begin
          logic [39:0] dst = engine_destinations[$urandom%engine_destinations.size()];
          multi_id_reads.push_back(host.read(dst + 40'(256 * ($urandom % 64)), 4, id));
        end else if (kind < 3) begin
          host_write_beats(window + 40'(256 * ($urandom % (span / 256))), 1 + $urandom % 4, id);
        end else if (kind < 5) begin
          host_write_beats(next_write, 1 + $urandom % 16, id, 3'd6, 2'b01, $urandom % 4 != 0);
          next_write += 40'd1024;
        end else begin
          multi_id_read(window, span, id);
        end
        while (host.read_queue.size() > 8 || host.write_queue.size() > 4) @(posedge clk_i);
        if ($urandom % 8 == 0) repeat ($urandom % 16) @(posedge clk_i);
      end
      wait_host_idle();
      engine_stream_stop = 1'b1;
    end
  join
  wait_idle();
  set_read_tags(EngineReadTags);

  require_checked(multi_id_reads);
  $display(
      "MEASURE host_multi_id reads %0d, overtaken by another id %0d, behind their own id %0d, interleaved r beats %0d, peak read bytes open %0d",
      multi_id_reads.size(), reads_overtaken(multi_id_reads), reads_behind_own_id(multi_id_reads),
      host_r_interleaves, host_read_bytes_peak);
  if (reads_behind_own_id(multi_id_reads) == 0)
    tb_error("no read waited behind a read of its own id");
endtask
