// a 1 KiB host write whose first two sectors a command still owes, and two short writes on
// owed sectors, wait while a write, a read and a descriptor behind them that overlap nothing
// held go ahead. The command's first source sector is kept at the vault for HoldPieceCycles,
// so everything that must wait is still waiting when the later accesses are checked.
localparam int unsigned HoldPieceCycles = 3000;

longint unsigned hold_first_host_write[logic [31:0]];

always @(posedge clk_i) begin
  if (rst_ni) begin
    for (int port = 0; port < NumPorts; port++) begin
      automatic logic [31:0] sector = m_axi_awaddr[port][39:8];
      if (m_axi_awvalid[port] && m_axi_awready[port] && m_axi_awid[port] >= 6'h20 &&
          !hold_first_host_write.exists(sector))
        hold_first_host_write[sector] = cycle;
    end
  end
end

function automatic host_txn hold_write(logic [39:0] addr, int unsigned beats, logic [7:0] id);
  logic [511:0] data[$];
  logic [ 63:0] strb[$];
  for (int unsigned beat = 0; beat < beats; beat++) begin
    data.push_back({16{$urandom}});
    strb.push_back('1);
  end
  return host.write(addr, data, strb, id);
endfunction

task automatic test_host_hold_pieces();
  logic [39:0] long_src;
  logic [39:0] page;
  logic [39:0] later_dst;
  logic [39:0] copy_src;
  logic [39:0] copy_dst;
  host_txn waiting[$];
  host_txn later[$];
  longint unsigned start;
  longint unsigned release_cycle;
  host.stall_pct = 0;
  host.gap_max   = 0;
  setup();
  long_src = alloc(2048);
  page = alloc(4096, 4096);
  later_dst = alloc(512);
  copy_src = alloc(1024);
  copy_dst = alloc(1024);
  preload_random(long_src, 2048);
  preload_random(page, 4096);
  preload_random(later_dst, 512);
  preload_random(copy_src, 1024);
  preload_random(copy_dst, 1024);
  wait_idle();
  clear_order_monitors();
  hold_first_host_write.delete();

  // the copy owes sectors 0 to 7 of the page until its held source sector returns
  vault_hold_read_sector[long_src[39:8]] = 1'b1;
  issue(copy_descriptor(long_src, page, 2048));
  wait_host_idle();
  repeat (50) @(posedge clk_i);
  start = cycle;

  // sectors 6 and 7 of the long write wait, 8 and 9 do not
  waiting.push_back(hold_write(page + 40'h600, 16, 8'h41));
  waiting.push_back(hold_write(page + 40'h140, 1, 8'h42));
  waiting.push_back(hold_write(page + 40'h280, 2, 8'h43));

  later.push_back(hold_write(later_dst, 8, 8'h44));
  later.push_back(host.read(later_dst, 8, 8'h45));
  begin
    logic [511:0] data[$];
    logic [ 63:0] strb[$];
    data.push_back(copy_descriptor(copy_src, copy_dst, 1024));
    data[0][47:32] = next_tag++;
    strb.push_back('1);
    mark_touched(copy_dst, 1024);
    later.push_back(host.write(ApertureBase + 40'h40, data, strb, 8'h46));
  end

  // the later accesses finish, and the clear sectors are written, while the hold is on
  while (cycle < start + HoldPieceCycles) @(posedge clk_i);
  foreach (later[i])
  if (!later[i].done)
    tb_error($sformatf("later access id %0h at %h did not pass the waiting writes", later[i].id,
                       later[i].addr));
  foreach (waiting[i])
  if (waiting[i].done)
    tb_error($sformatf("write id %0h at %h completed before the command it waits for",
                       waiting[i].id, waiting[i].addr));
  for (int sector = 8; sector < 10; sector++)
  if (!hold_first_host_write.exists(page[39:8] + 32'(sector)))
    tb_error($sformatf("sector %0d of the long write waited although nothing owed it", sector));
  for (int sector = 6; sector < 8; sector++)
  if (hold_first_host_write.exists(page[39:8] + 32'(sector)))
    tb_error($sformatf("sector %0d of the long write was written while the command owed it",
                       sector));
  if (!order_first_source_read.exists(copy_src[39:8]))
    tb_error("the later command read nothing while the writes waited");

  release_cycle = cycle;
  vault_hold_read_sector.delete(long_src[39:8]);
  wait_host_idle();
  $display("hold released %0d cycles after the writes were sent", release_cycle - start);

  // the page as a whole, against the model
  void'(host.read(page, 64, 8'h47));
  wait_host_idle();
  finish_test();
endtask
