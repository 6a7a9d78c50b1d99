module mpim_opbuf_lookup_xbar
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  localparam int unsigned NumLaneLookups = 2
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic             [NumLaneLookups-1:0] lane_valid_i,
  input  slot_lookup_t     [NumLaneLookups-1:0] lane_i,
  output logic             [NumLaneLookups-1:0] lane_ready_o,
  output logic             [NumLaneLookups-1:0] lane_rsp_valid_o,
  output slot_lookup_rsp_t [NumLaneLookups-1:0] lane_rsp_o,

  input  logic             [NumPorts-1:0] wb_valid_i,
  input  slot_lookup_t     [NumPorts-1:0] wb_i,
  output logic             [NumPorts-1:0] wb_ready_o,
  output logic             [NumPorts-1:0] wb_rsp_valid_o,
  output slot_lookup_rsp_t [NumPorts-1:0] wb_rsp_o,

  // bank side, key one cycle after the grant, answer one cycle later
  output logic             [NumPorts-1:0] bank_valid_o,
  output cmd_idx_t         [NumPorts-1:0] bank_cmd_o,
  output operand_e         [NumPorts-1:0] bank_operand_o,
  output round_t           [NumPorts-1:0] bank_round_o,
  input  slot_lookup_rsp_t [NumPorts-1:0] bank_rsp_i
);

  localparam int unsigned NumRequesters = NumLaneLookups + NumPorts;
  localparam int unsigned BankW = $clog2(NumPorts);

  typedef struct packed {
    cmd_idx_t cmd;
    logic [$bits(operand_e)-1:0] operand;
    round_t round;
  } lookup_key_t;

  // lanes first, then writeback
  logic [NumRequesters-1:0] requester_valid;
  slot_lookup_t [NumRequesters-1:0] requester_key;
  logic [NumRequesters-1:0] requester_ready;

  assign requester_valid = {wb_valid_i, lane_valid_i};
  assign requester_key = {wb_i, lane_i};
  assign lane_ready_o = requester_ready[NumLaneLookups-1:0];
  assign wb_ready_o = requester_ready[NumRequesters-1:NumLaneLookups];

  // arbitration per bank
  logic [NumPorts-1:0][NumRequesters-1:0] bank_grant;

  for (genvar bank = 0; bank < NumPorts; bank++) begin : g_bank
    logic [NumLaneLookups-1:0] lane_req;
    logic [NumLaneLookups-1:0] lane_arb_grant;
    logic [NumPorts-1:0] wb_req;
    logic [NumPorts-1:0] wb_arb_grant;
    logic lane_any;
    logic wb_any;

    for (genvar requester = 0; requester < NumRequesters; requester++) begin : g_req
      logic hit;
      assign hit = requester_valid[requester]
                && (requester_key[requester].bank == port_idx_t'(bank));
      if (requester < NumLaneLookups) begin : g_lane
        assign lane_req[requester] = hit;
      end else begin : g_wb
        assign wb_req[requester-NumLaneLookups] = hit;
      end
    end

    mpim_rr_arb #(
      .NumReq(NumLaneLookups)
    ) u_lane_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(lane_req),
      .advance_i(lane_any),
      .grant_o(lane_arb_grant),
      /* verilator lint_off PINCONNECTEMPTY */  // only the one-hot grant is used
      .grant_idx_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_valid_o(lane_any)
    );

    mpim_rr_arb #(
      .NumReq(NumPorts)
    ) u_wb_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(wb_req),
      .advance_i(!lane_any),
      .grant_o(wb_arb_grant),
      /* verilator lint_off PINCONNECTEMPTY */  // only the one-hot grant is used
      .grant_idx_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_valid_o(wb_any)
    );

    assign bank_grant[bank] = {lane_any ? '0 : wb_arb_grant, lane_arb_grant};

    // key of the winner, registered for the map read
    lookup_key_t grant_key;

    always_comb begin
      grant_key = '0;
      for (int unsigned requester = 0; requester < NumRequesters; requester++) begin
        if (bank_grant[bank][requester]) begin
          grant_key.cmd |= requester_key[requester].cmd;
          grant_key.operand |= requester_key[requester].operand;
          grant_key.round |= requester_key[requester].round;
        end
      end
    end

    logic valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= lane_any || wb_any;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lane_any || wb_any) begin
        bank_cmd_o[bank] <= grant_key.cmd;
        bank_operand_o[bank] <= operand_e'(grant_key.operand);
        bank_round_o[bank] <= grant_key.round;
      end
    end

    assign bank_valid_o[bank] = valid_q;
  end

  always_comb begin
    requester_ready = '0;
    for (int unsigned bank = 0; bank < NumPorts; bank++) begin
      requester_ready |= bank_grant[bank];
    end
  end

  // answer return, bank index carried alongside the map and state reads
  logic [NumRequesters-1:0] rsp_valid_s1_q;
  logic [NumRequesters-1:0] rsp_valid_q;
  logic [NumRequesters-1:0][BankW-1:0] rsp_bank_s1_q;
  logic [NumRequesters-1:0][BankW-1:0] rsp_bank_q;
  slot_lookup_rsp_t [NumRequesters-1:0] requester_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_s1_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_s1_q <= requester_ready;
      rsp_valid_q <= rsp_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned requester = 0; requester < NumRequesters; requester++) begin
      if (requester_ready[requester]) begin
        rsp_bank_s1_q[requester] <= requester_key[requester].bank[BankW-1:0];
      end
      if (rsp_valid_s1_q[requester]) begin
        rsp_bank_q[requester] <= rsp_bank_s1_q[requester];
      end
    end
  end

  always_comb begin
    for (int unsigned requester = 0; requester < NumRequesters; requester++) begin
      requester_rsp[requester] = bank_rsp_i[rsp_bank_q[requester]];
    end
  end

  assign lane_rsp_valid_o = rsp_valid_q[NumLaneLookups-1:0];
  assign lane_rsp_o = requester_rsp[NumLaneLookups-1:0];
  assign wb_rsp_valid_o = rsp_valid_q[NumRequesters-1:NumLaneLookups];
  assign wb_rsp_o = requester_rsp[NumRequesters-1:NumLaneLookups];

endmodule
