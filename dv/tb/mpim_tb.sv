`ifdef MPIM_INTMOVE
`define MPIM_DUT mpim_intmove
`else
`define MPIM_DUT mpim_full
`endif

module mpim_tb;
  import mpim_tb_pkg::*;

  localparam realtime ClockPeriod = 1.74ns;
`ifdef MPIM_INTMOVE
  localparam bit FpEnable = 1'b0;
`else
  localparam bit FpEnable = 1'b1;
`endif

  // addresses used by the tests
  localparam logic [39:0] RingBase = 40'h00_0010_0000;
  localparam logic [39:0] DataBase = 40'h00_1000_0000;
  localparam logic [39:0] HostBase = 40'h00_2000_0000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  logic [7:0] s_axi_awid;
  logic [39:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [511:0] s_axi_wdata;
  logic [63:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [7:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [7:0] s_axi_arid;
  logic [39:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [7:0] s_axi_rid;
  logic [511:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;

  logic [NumPorts-1:0][5:0] m_axi_awid;
  logic [NumPorts-1:0][39:0] m_axi_awaddr;
  logic [NumPorts-1:0][7:0] m_axi_awlen;
  logic [NumPorts-1:0][2:0] m_axi_awsize;
  logic [NumPorts-1:0][1:0] m_axi_awburst;
  logic [NumPorts-1:0] m_axi_awvalid;
  logic [NumPorts-1:0] m_axi_awready;
  logic [NumPorts-1:0][255:0] m_axi_wdata;
  logic [NumPorts-1:0][31:0] m_axi_wstrb;
  logic [NumPorts-1:0] m_axi_wlast;
  logic [NumPorts-1:0] m_axi_wvalid;
  logic [NumPorts-1:0] m_axi_wready;
  logic [NumPorts-1:0][5:0] m_axi_bid;
  logic [NumPorts-1:0][1:0] m_axi_bresp;
  logic [NumPorts-1:0] m_axi_bvalid;
  logic [NumPorts-1:0] m_axi_bready;
  logic [NumPorts-1:0][5:0] m_axi_arid;
  logic [NumPorts-1:0][39:0] m_axi_araddr;
  logic [NumPorts-1:0][7:0] m_axi_arlen;
  logic [NumPorts-1:0][2:0] m_axi_arsize;
  logic [NumPorts-1:0][1:0] m_axi_arburst;
  logic [NumPorts-1:0] m_axi_arvalid;
  logic [NumPorts-1:0] m_axi_arready;
  logic [NumPorts-1:0][5:0] m_axi_rid;
  logic [NumPorts-1:0][255:0] m_axi_rdata;
  logic [NumPorts-1:0][1:0] m_axi_rresp;
  logic [NumPorts-1:0] m_axi_rlast;
  logic [NumPorts-1:0] m_axi_rvalid;
  logic [NumPorts-1:0] m_axi_rready;

  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq_o;

  always #(ClockPeriod / 2) clk_i = ~clk_i;

  `MPIM_DUT #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth)
  ) dut (
      .*
  );

  mpim_tb_host host (.*);

  mpim_tb_apb apb (.*);

  for (genvar port = 0; port < NumPorts; port++) begin : g_vault
    mpim_tb_vault vault (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .port_index_i(port),
        .awid        (m_axi_awid[port]),
        .awaddr      (m_axi_awaddr[port]),
        .awlen       (m_axi_awlen[port]),
        .awsize      (m_axi_awsize[port]),
        .awburst     (m_axi_awburst[port]),
        .awvalid     (m_axi_awvalid[port]),
        .awready     (m_axi_awready[port]),
        .wdata       (m_axi_wdata[port]),
        .wstrb       (m_axi_wstrb[port]),
        .wlast       (m_axi_wlast[port]),
        .wvalid      (m_axi_wvalid[port]),
        .wready      (m_axi_wready[port]),
        .bid         (m_axi_bid[port]),
        .bresp       (m_axi_bresp[port]),
        .bvalid      (m_axi_bvalid[port]),
        .bready      (m_axi_bready[port]),
        .arid        (m_axi_arid[port]),
        .araddr      (m_axi_araddr[port]),
        .arlen       (m_axi_arlen[port]),
        .arsize      (m_axi_arsize[port]),
        .arburst     (m_axi_arburst[port]),
        .arvalid     (m_axi_arvalid[port]),
        .arready     (m_axi_arready[port]),
        .rid         (m_axi_rid[port]),
        .rdata       (m_axi_rdata[port]),
        .rresp       (m_axi_rresp[port]),
        .rlast       (m_axi_rlast[port]),
        .rvalid      (m_axi_rvalid[port]),
        .rready      (m_axi_rready[port])
    );
  end

  // cycle count, ring acknowledgements, arrival order
  // the count is a nonblocking update, so that every monitor of one edge reads the same value
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    records_acknowledged_history[(cycle+1)%RefusalSlack] = records_acknowledged;
  end

  always @(negedge clk_i) begin
    while (apb_arrivals.size() > 0) arrivals.push_back(apb_arrivals.pop_front());
    apply_arrivals();
  end

  // reset outputs, from the second edge in reset
  int unsigned reset_edges;

  always @(posedge clk_i) begin
    reset_edges = rst_ni ? 0 : reset_edges + 1;
    if (reset_edges > 1) begin
      if (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid ||
          |m_axi_awvalid || |m_axi_wvalid || |m_axi_arvalid || |m_axi_bready || |m_axi_rready ||
          pready)
        tb_error("valid or ready output high in reset");
    end
  end

  // watchdog
  longint unsigned timeout_cycles = 400000;
  string test_name;
  int unsigned seed;

  always @(posedge clk_i) begin
    if (cycle > timeout_cycles) begin
      $display("%0d: error: watchdog expired", cycle);
      $display("FAIL %s seed %0d: hung after %0d cycles", test_name, seed, cycle);
      $finish;
    end
  end

  // software ring consumer
  bit consumer_enable = 1'b1;
  int unsigned consumer_period = 200;
  logic [31:0] ring_consumer = 0;

  initial begin
    forever begin
      repeat (consumer_period) @(posedge clk_i);
      if (consumer_enable && rst_ni) advance_consumer();
    end
  end

  task automatic advance_consumer();
    logic [31:0] producer;
    apb.read(RegRingProducer, producer);
    if (!rst_ni) return;
    if (producer - ring_consumer > (32'd1 << ring_size_log2))
      tb_error($sformatf(
               "RING_PRODUCER %0d overruns RING_CONSUMER %0d, ring of %0d",
               producer,
               ring_consumer,
               1 << ring_size_log2
               ));
    if (producer != ring_consumer) begin
      apb.write(RegRingConsumer, producer);
      ring_consumer = producer;
    end
  endtask

  // reset, asserted in mid-cycle
  task automatic reset_block(int unsigned cycles = 8);
    #(ClockPeriod / 4);
    rst_ni = 1'b0;
    host.abandon();
    reset_state();
    mpim_model_reset();
    ring_consumer  = 0;
    ring_base_addr = '0;
    ring_size_log2 = 4;
    foreach (image[beat]) mpim_model_mem_preload({beat, 5'b0}, image[beat]);
    repeat (cycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // end of test checks
  task automatic wait_host_idle();
    while (host.outstanding > 0 || arrivals.size() > 0 || apb_arrivals.size() > 0) @(posedge clk_i);
  endtask

  task automatic wait_idle();
    logic [31:0] value;
    wait_host_idle();
    do begin
      repeat (20) @(posedge clk_i);
      apb.read(RegStatus, value);
    end while (value[1]);
    @(negedge clk_i);
    do begin
      repeat (20) @(posedge clk_i);
      advance_consumer();
    end while (ring_consumer != mpim_model_record_count());
  endtask

  task automatic check_records();
    int count = mpim_model_record_count();
    for (int n = 0; n < count; n++) begin
      logic [255:0] expected;
      mpim_model_record(n, expected);
      if (!records_seen.exists(n)) tb_error($sformatf("record %0d never written", n));
      else if (records_seen[n] !== expected)
        tb_error($sformatf("record %0d: %h, expected %h", n, records_seen[n][103:0], expected[103:0]
                 ));
    end
    if (records_seen.size() != count)
      tb_error($sformatf("%0d records written, expected %0d", records_seen.size(), count));
  endtask

  task automatic check_image();
    int unsigned compared = 0;
    foreach (touched[beat]) begin
      logic [ 39:0] addr = {beat, 5'b0};
      logic [255:0] expected;
      logic [ 31:0] known;
      logic [255:0] actual = image_read(addr);
      if (unchecked(addr)) continue;
      mpim_model_mem_expect(addr, expected, known);
      for (int i = 0; i < 32; i++) begin
        if (known[i] && actual[i*8+:8] !== expected[i*8+:8]) begin
          tb_error($sformatf(
                   "memory %h byte %0d: %h, expected %h", addr, i, actual[i*8+:8], expected[i*8+:8]
                   ));
          break;
        end
      end
      compared++;
    end
    if (verbose) $display("%0d beats compared", compared);
  endtask

  task automatic finish_test();
    wait_idle();
    check_records();
    check_image();
  endtask

  `include "mpim_tb_tests.svh"
  `include "mpim_tb_fp_cases.svh"

  initial begin
    int unsigned value;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "copy";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("TIMEOUT=%d", value)) timeout_cycles = value;
    if ($value$plusargs("LAT_MIN=%d", value)) vault_latency_min = value;
    if ($value$plusargs("LAT_MAX=%d", value)) vault_latency_max = value;
    if ($value$plusargs("VAULT_STALL=%d", value)) vault_stall_pct = value;
    if ($value$plusargs("HOST_STALL=%d", value)) host.stall_pct = value;
    if ($value$plusargs("HOST_GAP=%d", value)) host.gap_max = value;
    verbose = $test$plusargs("VERBOSE");

    // a falling edge before the first clock edge resets every driver
    #(ClockPeriod / 8);
    rst_ni = 1'b0;
    void'($urandom(seed));
    mpim_model_init(NumPorts, QueueDepth, int'(FpEnable), ApertureBase);
    mpim_model_reset();
    reset_state();
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);

    run_test();
    finish_test();

    if (errors == 0) $display("PASS %s seed %0d: %0d cycles", test_name, seed, cycle);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
