module mpim_vault_slave_formal
  import mpim_pkg::*;
#(
    parameter int unsigned ReadIds = 2,
    parameter int unsigned ServiceBound = 3,
    localparam int unsigned ReadIdW = (ReadIds > 1) ? $clog2(ReadIds) : 1,
    localparam int unsigned WriteIds = 2,
    localparam int unsigned WriteHistory = 16,
    localparam int unsigned HistoryW = $clog2(WriteHistory) + 1,
    localparam int unsigned TimerW = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fair_i,

    // the port's master side
    input  vault_ax_t vault_ar_i,
    input  logic      vault_ar_valid_i,
    output logic      vault_ar_ready_o,
    output vault_r_t  vault_r_o,
    output logic      vault_r_valid_o,
    input  logic      vault_r_ready_i,
    input  vault_ax_t vault_aw_i,
    input  logic      vault_aw_valid_i,
    output logic      vault_aw_ready_o,
    input  vault_w_t  vault_w_i,
    input  logic      vault_w_valid_i,
    output logic      vault_w_ready_o,
    output vault_b_t  vault_b_o,
    output logic      vault_b_valid_o,
    input  logic      vault_b_ready_i,

    // free choices of the vault
    input logic               ar_ready_i,
    input logic               r_valid_i,
    input logic [ReadIdW-1:0] r_id_i,
    input logic               r_err_i,
    input logic               aw_ready_i,
    input logic               w_ready_i,
    input logic               b_valid_i,
    input logic               b_id_i,
    input logic               b_err_i,

    // the sector of the burst that the vault answers
    output sector_addr_t r_sector_o,
    output logic         r_fire_o,
    output logic         r_last_fire_o
);

  typedef logic [HistoryW-1:0] history_t;
  typedef logic [TimerW-1:0] timer_t;

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_last_fire;
  logic b_fire;
  logic [ReadIdW-1:0] ar_id;

  assign ar_id = vault_ar_i.id[ReadIdW-1:0];
  assign ar_fire = vault_ar_valid_i && vault_ar_ready_o;
  assign r_fire = vault_r_valid_o && vault_r_ready_i;
  assign aw_fire = vault_aw_valid_i && vault_aw_ready_o;
  assign w_last_fire = vault_w_valid_i && vault_w_ready_o && vault_w_i.last;
  assign b_fire = vault_b_valid_o && vault_b_ready_i;

  // open read bursts
  logic [ReadIds-1:0] open_q;
  beat_idx_t [ReadIds-1:0] beat_q;
  sector_addr_t [ReadIds-1:0] sector_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      beat_q   <= '0;
      sector_q <= '0;
    end else begin
      if (r_fire) begin
        beat_q[r_id_i] <= beat_q[r_id_i] + 1'b1;
        if (vault_r_o.last) begin
          open_q[r_id_i] <= 1'b0;
        end
      end
      if (ar_fire) begin
        open_q[ar_id]   <= 1'b1;
        beat_q[ar_id]   <= '0;
        sector_q[ar_id] <= vault_ar_i.addr[AddrW-1:SectorOffW];
      end
    end
  end

  // data is a constant, the last beat follows the burst length
  always_comb begin
    vault_r_o = '0;
    vault_r_o.id = VaultIdW'(r_id_i);
    vault_r_o.resp = r_err_i ? AxiRespSlvErr : AxiRespOkay;
    vault_r_o.last = beat_q[r_id_i] == beat_idx_t'(BeatsPerSector - 1);
    vault_b_o = '0;
    vault_b_o.id = b_id_i ? VaultAwIdRecord : VaultAwIdEngine;
    vault_b_o.resp = b_err_i ? AxiRespSlvErr : AxiRespOkay;
  end

  assign vault_ar_ready_o = ar_ready_i;
  assign vault_r_valid_o = r_valid_i;
  assign vault_aw_ready_o = aw_ready_i;
  assign vault_w_ready_o = w_ready_i;
  assign vault_b_valid_o = b_valid_i;
  assign r_sector_o = sector_q[r_id_i];
  assign r_fire_o = r_fire;
  assign r_last_fire_o = r_fire && vault_r_o.last;

  // write bursts whose address and last beat were both taken, per id. W bursts follow their
  // addresses in order but may run ahead of them, so the n-th last beat closes the n-th address.
  // A run makes at most one engine write per command and one record write per command on a port.
  logic [WriteHistory-1:0] aw_history_q;
  history_t aw_total_q;
  history_t w_total_q;
  history_t [WriteIds-1:0] b_count_q;
  history_t closed;
  history_t [WriteIds-1:0] closed_count;
  logic [WriteIds-1:0] b_owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_history_q <= '0;
      aw_total_q <= '0;
      w_total_q <= '0;
      b_count_q <= '0;
    end else begin
      if (aw_fire && aw_total_q != history_t'(WriteHistory)) begin
        aw_history_q[aw_total_q[HistoryW-2:0]] <= vault_aw_i.id == VaultAwIdRecord;
        aw_total_q <= aw_total_q + 1'b1;
      end
      if (w_last_fire && w_total_q != history_t'(WriteHistory)) begin
        w_total_q <= w_total_q + 1'b1;
      end
      if (b_fire) begin
        b_count_q[b_id_i] <= b_count_q[b_id_i] + 1'b1;
      end
    end
  end

  always_comb begin
    closed = (aw_total_q < w_total_q) ? aw_total_q : w_total_q;
    closed_count = '0;
    for (int entry = 0; entry < WriteHistory; entry++) begin
      if (history_t'(entry) < closed) begin
        closed_count[aw_history_q[entry]] = closed_count[aw_history_q[entry]] + 1'b1;
      end
    end
    for (int id = 0; id < WriteIds; id++) begin
      b_owed[id] = closed_count[id] > b_count_q[id];
    end
  end

  // axi rules on the vault's side
  logic r_wait_q;
  logic [ReadIdW-1:0] r_id_q;
  logic r_err_q;
  logic b_wait_q;
  logic b_id_q;
  logic b_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_wait_q <= 1'b0;
      r_id_q   <= '0;
      r_err_q  <= 1'b0;
      b_wait_q <= 1'b0;
      b_id_q   <= 1'b0;
      b_err_q  <= 1'b0;
    end else begin
      r_wait_q <= vault_r_valid_o && !vault_r_ready_i;
      r_id_q   <= r_id_i;
      r_err_q  <= r_err_i;
      b_wait_q <= vault_b_valid_o && !vault_b_ready_i;
      b_id_q   <= b_id_i;
      b_err_q  <= b_err_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!r_valid_i || open_q[r_id_i]);
      assume (!r_wait_q || (r_valid_i && r_id_i == r_id_q && r_err_i == r_err_q));
      assume (!b_valid_i || b_owed[b_id_i]);
      assume (!b_wait_q || (b_valid_i && b_id_i == b_id_q && b_err_i == b_err_q));
    end
  end

  // the fastest vault, which answers at once and never fails, for the depth of a complete command
`ifdef MPIM_FORMAL_EAGER
  always_comb begin
    if (rst_ni) begin
      assume (ar_ready_i && aw_ready_i && w_ready_i && !r_err_i && !b_err_i);
      assume (r_valid_i == (open_q != '0));
      assume (!r_valid_i || !open_q[0] || r_id_i == '0);
      assume (b_valid_i == (b_owed != '0));
    end
  end
`endif

  // bounded service, used by the progress proof only
  timer_t ar_timer_q;
  timer_t aw_timer_q;
  timer_t w_timer_q;
  timer_t r_timer_q;
  timer_t b_timer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_timer_q <= '0;
      aw_timer_q <= '0;
      w_timer_q  <= '0;
      r_timer_q  <= '0;
      b_timer_q  <= '0;
    end else begin
      ar_timer_q <= (vault_ar_valid_i && !ar_fire) ? ar_timer_q + 1'b1 : '0;
      aw_timer_q <= (vault_aw_valid_i && !aw_fire) ? aw_timer_q + 1'b1 : '0;
      w_timer_q  <= (vault_w_valid_i && !vault_w_ready_o) ? w_timer_q + 1'b1 : '0;
      if (open_q == '0 || r_fire) begin
        r_timer_q <= '0;
      end else if (vault_r_ready_i) begin
        r_timer_q <= r_timer_q + 1'b1;
      end
      if (b_owed == '0 || b_fire) begin
        b_timer_q <= '0;
      end else if (vault_b_ready_i) begin
        b_timer_q <= b_timer_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && fair_i) begin
      assume (ar_timer_q < timer_t'(ServiceBound));
      assume (aw_timer_q < timer_t'(ServiceBound));
      assume (w_timer_q < timer_t'(ServiceBound));
      assume (r_timer_q < timer_t'(ServiceBound));
      assume (b_timer_q < timer_t'(ServiceBound));
    end
  end

endmodule
