module mpim_host_rbuf_store
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned Granules = DefHostReturnGranules,
  localparam int unsigned GranW = $clog2(Granules),
  localparam int unsigned PortW = $clog2(NumPorts),
  localparam int unsigned NumBanks = 8
) (
  input logic clk_i,
  input logic rst_ni,

  // piece data from the vault ports
  input  logic         [NumPorts-1:0] vp_host_r_valid_i,
  input  piece_rdata_t [NumPorts-1:0] vp_host_r_i,
  output logic         [NumPorts-1:0] host_vp_r_ready_o,

  // skid heads
  output logic         [NumPorts-1:0]            head_valid_o,
  output piece_rdata_t [NumPorts-1:0]            head_o,
  output logic         [NumPorts-1:0][GranW-1:0] head_gran_o,
  input  logic                                   cut_i,
  input  logic         [   PortW-1:0]            cut_port_i,

  // beats written, one per bank and cycle
  output logic [NumBanks-1:0]            fill_valid_o,
  output logic [NumBanks-1:0][GranW-1:0] fill_gran_o,
  output logic [NumBanks-1:0]            fill_err_o,
  output logic [NumBanks-1:0]            write_busy_o,

  // one host beat read from the two banks of its granule
  input  logic                      read_i,
  input  logic       [   GranW-1:0] read_gran_i,
  output beat_data_t [NumBanks-1:0] rdata_o
);

  localparam int unsigned BankW = 3;
  localparam int unsigned RowW = GranW - 2;
  localparam int unsigned BankDepth = Granules / 4;

  typedef logic [GranW-1:0] gran_t;
  typedef logic [RowW-1:0] row_t;

  if ((Granules < 8) || ((Granules & (Granules - 1)) != 0)) begin : g_bad_granules
    $error("Granules must be a power of two of at least 8");
  end

  // two-beat skid per port, so that the ready to the vault port is a flop
  logic [NumPorts-1:0] skid_head_valid_q;
  piece_rdata_t [NumPorts-1:0] skid_head_q;
  gran_t [NumPorts-1:0] skid_head_gran_q;
  logic [NumPorts-1:0] skid_spare_valid_q;
  logic [NumPorts-1:0] skid_spare_valid_d;
  piece_rdata_t [NumPorts-1:0] skid_spare_q;
  logic [NumPorts-1:0] skid_room_q;
  logic [NumPorts-1:0] skid_take;
  logic [NumPorts-1:0] skid_pop;
  logic [NumPorts-1:0] skid_head_load;

  // beats at the skid heads, placed by granule and half
  gran_t [NumPorts-1:0] spare_gran;
  gran_t [NumPorts-1:0] take_gran;
  logic [NumBanks-1:0][NumPorts-1:0] bank_req;
  logic [NumBanks-1:0][NumPorts-1:0] bank_grant;
  /* verilator lint_off UNUSED */
  // the one-hot grant selects the data, the index is not needed
  logic [NumBanks-1:0][PortW-1:0] bank_grant_port;
  /* verilator lint_on UNUSED */
  logic [NumBanks-1:0] wr_valid;
  gran_t [NumBanks-1:0] wr_gran;
  beat_data_t [NumBanks-1:0] wr_data;
  logic [NumBanks-1:0] wr_err;
  logic [NumBanks-1:0] ram_wr_valid_q;
  row_t [NumBanks-1:0] ram_wr_row_q;
  beat_data_t [NumBanks-1:0] ram_wr_data_q;

  logic [NumBanks-1:0] bank_req_en;
  row_t [NumBanks-1:0] bank_addr;

  // skid buffers. The room flops reset low, so rready is low while reset is asserted.
  assign host_vp_r_ready_o = skid_room_q;
  assign skid_take = vp_host_r_valid_i & skid_room_q;
  assign skid_head_load = ~skid_head_valid_q | skid_pop;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      if (skid_head_load[port]) begin
        skid_spare_valid_d[port] = 1'b0;
      end else begin
        skid_spare_valid_d[port] = skid_spare_valid_q[port] || skid_take[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_head_valid_q <= '0;
      skid_spare_valid_q <= '0;
      skid_room_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (skid_head_load[port]) begin
          skid_head_valid_q[port] <= skid_spare_valid_q[port] || skid_take[port];
        end
      end
      skid_spare_valid_q <= skid_spare_valid_d;
      skid_room_q <= ~skid_spare_valid_d;
    end
  end

  // granule of a beat, its piece ID plus half its beat number, kept beside the head
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      spare_gran[port] = skid_spare_q[port].piece[GranW-1:0] +
          GranW'(skid_spare_q[port].beat[BeatIdxW-1:1]);
      take_gran[port] = vp_host_r_i[port].piece[GranW-1:0] +
          GranW'(vp_host_r_i[port].beat[BeatIdxW-1:1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (skid_head_load[port] && skid_spare_valid_q[port]) begin
        skid_head_q[port] <= skid_spare_q[port];
        skid_head_gran_q[port] <= spare_gran[port];
      end else if (skid_head_load[port] && skid_take[port]) begin
        skid_head_q[port] <= vp_host_r_i[port];
        skid_head_gran_q[port] <= take_gran[port];
      end
      if (!skid_head_load[port] && skid_take[port]) begin
        skid_spare_q[port] <= vp_host_r_i[port];
      end
    end
  end

  // bank of a beat: the low granule bits and the half, so one host beat is one row of two banks
  always_comb begin
    bank_req = '0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        bank_req[bank][port] = skid_head_valid_q[port] &&
            ({skid_head_gran_q[port][1:0], skid_head_q[port].beat[0]} == BankW'(bank));
      end
    end
  end

  // one write per bank and cycle
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_arb
    mpim_rr_arb #(
      .NumReq(NumPorts)
    ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(bank_req[bank]),
      .advance_i(1'b1),
      .grant_o(bank_grant[bank]),
      .grant_idx_o(bank_grant_port[bank]),
      .grant_valid_o(wr_valid[bank])
    );

    // and-or selects on the one-hot grant, so no index is decoded on the data path
    always_comb begin
      wr_gran[bank] = '0;
      wr_data[bank] = '0;
      wr_err[bank]  = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        if (bank_grant[bank][port]) begin
          wr_gran[bank] = wr_gran[bank] | skid_head_gran_q[port];
          wr_data[bank] = wr_data[bank] | skid_head_q[port].data;
          wr_err[bank]  = wr_err[bank] | skid_head_q[port].err;
        end
      end
    end
  end

  // a head leaves with its bank write or as the high half of a cut-through beat, so a port
  // waits only on a bank conflict, never on host data
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      skid_pop[port] = skid_head_valid_q[port];
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (bank_req[bank][port] && !bank_grant[bank][port] &&
            !(cut_i && (cut_port_i == PortW'(port)))) begin
          skid_pop[port] = 1'b0;
        end
      end
    end
  end

  assign head_valid_o = skid_head_valid_q;
  assign head_o = skid_head_q;
  assign head_gran_o = skid_head_gran_q;
  assign fill_valid_o = wr_valid;
  assign fill_gran_o = wr_gran;
  assign fill_err_o = wr_err;
  assign write_busy_o = ram_wr_valid_q;

  // return ram, eight banks with fills first. A fill is written one cycle after
  // its arbitration so that the port mux ends in flops rather than at the macro.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_wr_valid_q <= '0;
    end else begin
      ram_wr_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (wr_valid[bank]) begin
        ram_wr_row_q[bank]  <= wr_gran[bank][GranW-1:2];
        ram_wr_data_q[bank] <= wr_data[bank];
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam logic [1:0] Pair = 2'(bank >> 1);

    assign bank_req_en[bank] = ram_wr_valid_q[bank] || (read_i && (read_gran_i[1:0] == Pair));
    assign bank_addr[bank] = ram_wr_valid_q[bank] ? ram_wr_row_q[bank] : read_gran_i[GranW-1:2];

    mpim_ram_1rw #(
      .Depth(BankDepth),
      .Width(VaultDataW)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (bank_req_en[bank]),
      .write_i(ram_wr_valid_q[bank]),
      .addr_i (bank_addr[bank]),
      .wdata_i(ram_wr_data_q[bank]),
      .rdata_o(rdata_o[bank])
    );
  end

endmodule
