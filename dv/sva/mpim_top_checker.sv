module mpim_top_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                 s_axi_awvalid,
  input logic                 s_axi_awready,
  input logic                 s_axi_wvalid,
  input logic                 s_axi_wready,
  input logic [HostIdW-1:0]   s_axi_bid,
  input logic [1:0]           s_axi_bresp,
  input logic                 s_axi_bvalid,
  input logic                 s_axi_bready,
  input logic                 s_axi_arready,
  input logic [HostIdW-1:0]   s_axi_rid,
  input logic [HostDataW-1:0] s_axi_rdata,
  input logic [1:0]           s_axi_rresp,
  input logic                 s_axi_rlast,
  input logic                 s_axi_rvalid,
  input logic                 s_axi_rready,

  input logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_awid,
  input logic [NumPorts-1:0][AddrW-1:0]      m_axi_awaddr,
  input logic [NumPorts-1:0][7:0]            m_axi_awlen,
  input logic [NumPorts-1:0][2:0]            m_axi_awsize,
  input logic [NumPorts-1:0][1:0]            m_axi_awburst,
  input logic [NumPorts-1:0]                 m_axi_awvalid,
  input logic [NumPorts-1:0]                 m_axi_awready,
  input logic [NumPorts-1:0][VaultDataW-1:0] m_axi_wdata,
  input logic [NumPorts-1:0][VaultStrbW-1:0] m_axi_wstrb,
  input logic [NumPorts-1:0]                 m_axi_wlast,
  input logic [NumPorts-1:0]                 m_axi_wvalid,
  input logic [NumPorts-1:0]                 m_axi_wready,
  input logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_bid,
  input logic [NumPorts-1:0]                 m_axi_bvalid,
  input logic [NumPorts-1:0]                 m_axi_bready,
  input logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_arid,
  input logic [NumPorts-1:0][AddrW-1:0]      m_axi_araddr,
  input logic [NumPorts-1:0][7:0]            m_axi_arlen,
  input logic [NumPorts-1:0][2:0]            m_axi_arsize,
  input logic [NumPorts-1:0][1:0]            m_axi_arburst,
  input logic [NumPorts-1:0]                 m_axi_arvalid,
  input logic [NumPorts-1:0]                 m_axi_arready,
  input logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_rid,
  input logic [NumPorts-1:0]                 m_axi_rlast,
  input logic [NumPorts-1:0]                 m_axi_rvalid,
  input logic [NumPorts-1:0]                 m_axi_rready,

  input logic [ApbAddrW-1:0] paddr,
  input logic                psel,
  input logic                penable,
  input logic                pwrite,
  input logic [ApbDataW-1:0] pwdata,
  input logic                pready,
  input logic                pslverr,

  input logic desc_accept,
  input logic desc_refused,
  input logic desc_checked
);

  localparam int unsigned NumIds = 2 ** VaultIdW;
  localparam int unsigned MaxReads = 32;
  localparam int unsigned CountW = $clog2(MaxReads + 2);

  // outputs low in reset
  logic outputs_active;

  assign outputs_active = s_axi_awready || s_axi_wready || s_axi_bvalid || s_axi_arready ||
                          s_axi_rvalid || (|m_axi_awvalid) || (|m_axi_wvalid) ||
                          (|m_axi_bready) || (|m_axi_arvalid) || (|m_axi_rready) || pready;

  assert property (@(posedge clk_i) !rst_ni |-> !outputs_active)
  else $error("valid or ready high in reset");

  // host responses
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable({s_axi_bid, s_axi_bresp}))
  else $error("host b dropped or changed before bready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}))
  else $error("host r dropped or changed before rready");

  // aw only together with a w beat
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_awvalid && s_axi_awready |-> s_axi_wvalid && s_axi_wready)
  else $error("host aw accepted without a w beat");

  // a write that the accept checks read completes only once every descriptor accepted before
  // it has been checked or refused
  logic [7:0] desc_accepted_q;
  logic [7:0] desc_resolved_q;
  logic [7:0] desc_resolved;
  logic ordered_write_done;

  assign desc_resolved = desc_resolved_q + 8'(desc_refused) + 8'(desc_checked);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_accepted_q <= '0;
      desc_resolved_q <= '0;
    end else begin
      desc_accepted_q <= desc_accepted_q + 8'(desc_accept);
      desc_resolved_q <= desc_resolved;
    end
  end

  assign ordered_write_done = psel && penable && pready && pwrite && !pslverr &&
      ((paddr == 12'h010) || ((paddr == 12'h00C) && pwdata[0]) ||
       ((paddr >= 12'h400) && (paddr <= 12'h7FC)));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ordered_write_done |-> desc_accepted_q == desc_resolved)
  else $error("apb write to %03h done with %0d descriptors accepted before it unchecked", paddr,
              desc_accepted_q - desc_resolved);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port

    // requests held until accepted
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid[port] && !m_axi_awready[port] |=> m_axi_awvalid[port] &&
        $stable({m_axi_awid[port], m_axi_awaddr[port], m_axi_awlen[port], m_axi_awsize[port],
                 m_axi_awburst[port]}))
    else $error("vault %0d aw dropped or changed before awready", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid[port] && !m_axi_wready[port] |=> m_axi_wvalid[port] &&
        $stable({m_axi_wdata[port], m_axi_wstrb[port], m_axi_wlast[port]}))
    else $error("vault %0d w dropped or changed before wready", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid[port] && !m_axi_arready[port] |=> m_axi_arvalid[port] &&
        $stable({m_axi_arid[port], m_axi_araddr[port], m_axi_arlen[port], m_axi_arsize[port],
                 m_axi_arburst[port]}))
    else $error("vault %0d ar dropped or changed before arready", port);

    // reads outstanding per id, in order within an id
    logic [CountW-1:0] reads_outstanding_q;
    logic [7:0] read_length[NumIds][$];
    logic [7:0] read_beat_q[NumIds];
    logic [NumIds-1:0] read_open;
    logic ar_fire;
    logic r_fire;
    logic r_unexpected;
    logic r_last_wrong;

    assign ar_fire = m_axi_arvalid[port] && m_axi_arready[port];
    assign r_fire = m_axi_rvalid[port] && m_axi_rready[port];

    always_comb begin
      for (int id = 0; id < NumIds; id++) read_open[id] = read_length[id].size() != 0;
    end

    assign r_unexpected = r_fire && !read_open[m_axi_rid[port]];
    assign r_last_wrong = r_fire && read_open[m_axi_rid[port]] &&
        (m_axi_rlast[port] != (read_beat_q[m_axi_rid[port]] == read_length[m_axi_rid[port]][0]));

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reads_outstanding_q <= '0;
        for (int id = 0; id < NumIds; id++) begin
          read_length[id].delete();
          read_beat_q[id] <= '0;
        end
      end else begin
        if (ar_fire) read_length[m_axi_arid[port]].push_back(m_axi_arlen[port]);
        if (r_fire && read_open[m_axi_rid[port]]) begin
          if (m_axi_rlast[port]) begin
            void'(read_length[m_axi_rid[port]].pop_front());
            read_beat_q[m_axi_rid[port]] <= '0;
          end else begin
            read_beat_q[m_axi_rid[port]] <= read_beat_q[m_axi_rid[port]] + 8'd1;
          end
        end
        reads_outstanding_q <= reads_outstanding_q + CountW'(ar_fire) -
            CountW'(r_fire && m_axi_rlast[port] && read_open[m_axi_rid[port]]);
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) !r_unexpected)
    else $error("vault %0d r id %0h with no read outstanding", port, m_axi_rid[port]);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !r_last_wrong)
    else $error("vault %0d r id %0h rlast does not match the burst length", port, m_axi_rid[port]);

    assert property (@(posedge clk_i) disable iff (!rst_ni) reads_outstanding_q <= MaxReads)
    else $error("vault %0d more than %0d reads outstanding", port, MaxReads);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire && m_axi_arid[port] < 6'h20 |-> !read_open[m_axi_arid[port]])
    else $error("vault %0d engine read tag %0h reused while outstanding", port, m_axi_arid[port]);

    // one b per aw
    logic [CountW+3:0] writes_outstanding_q[NumIds];
    logic aw_fire;
    logic b_fire;

    assign aw_fire = m_axi_awvalid[port] && m_axi_awready[port];
    assign b_fire = m_axi_bvalid[port] && m_axi_bready[port];

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int id = 0; id < NumIds; id++) writes_outstanding_q[id] <= '0;
      end else begin
        for (int id = 0; id < NumIds; id++) begin
          writes_outstanding_q[id] <= writes_outstanding_q[id] +
              (CountW + 4)'(aw_fire && m_axi_awid[port] == VaultIdW'(id)) -
              (CountW + 4)'(b_fire && m_axi_bid[port] == VaultIdW'(id) &&
                            writes_outstanding_q[id] != 0);
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_fire |-> writes_outstanding_q[m_axi_bid[port]] != 0 ||
                 (aw_fire && m_axi_awid[port] == m_axi_bid[port]))
    else $error("vault %0d b id %0h with no write outstanding", port, m_axi_bid[port]);
  end

endmodule

bind mpim_top mpim_top_checker #(
  .NumPorts(NumPorts)
) u_mpim_top_checker (
  .*,
  .desc_accept(u_host_port.desc_accept),
  .desc_refused(u_host_port.u_write.desc_refused),
  .desc_checked(u_sequencer.accept_valid)
);
