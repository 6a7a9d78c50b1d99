module mpim_host_write_buffer
  import mpim_pkg::*;
  import mpim_host_pkg::*;
#(
  parameter  int unsigned Beats  = 8,
  localparam int unsigned CountW = $clog2(Beats + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic        push_i,
  input  host_wbeat_t push_beat_i,
  output logic        ready_o,

  // the halves of the head beat leave one at a time, or together into a hold entry
  output logic                     head_valid_o,
  output host_wbeat_t              head_o,
  input  logic                     pop_low_i,
  input  logic                     pop_high_i,
  output logic        [CountW-1:0] low_count_o
);

  localparam int unsigned HalfDataW = HostDataW / 2;
  localparam int unsigned HalfStrbW = HostStrbW / 2;

  typedef struct packed {
    logic [HalfDataW-1:0] data;
    logic [HalfStrbW-1:0] strb;
  } half_beat_t;

  half_beat_t low_push;
  half_beat_t high_push;
  half_beat_t low;
  half_beat_t high;
  logic low_ready;
  logic high_ready;
  logic low_valid;
  logic high_valid;
  /* verilator lint_off UNUSED */
  // the halves fill together, so one count serves both
  logic [CountW-1:0] high_count;
  /* verilator lint_on UNUSED */

  // split in halves to stay below the flop array limit
  assign low_push = '{
          data: push_beat_i.data[HalfDataW-1:0],
          strb: push_beat_i.strb[HalfStrbW-1:0]
      };
  assign high_push = '{
          data: push_beat_i.data[HostDataW-1:HalfDataW],
          strb: push_beat_i.strb[HostStrbW-1:HalfStrbW]
      };

  mpim_fifo #(
    .data_t(half_beat_t),
    .Depth (Beats)
  ) u_low (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(push_i),
    .push_data_i(low_push),
    .push_ready_o(low_ready),
    .pop_valid_o(low_valid),
    .pop_data_o(low),
    .pop_ready_i(pop_low_i),
    .count_o(low_count_o)
  );

  mpim_fifo #(
    .data_t(half_beat_t),
    .Depth (Beats)
  ) u_high (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(push_i),
    .push_data_i(high_push),
    .push_ready_o(high_ready),
    .pop_valid_o(high_valid),
    .pop_data_o(high),
    .pop_ready_i(pop_high_i),
    .count_o(high_count)
  );

  assign ready_o = low_ready && high_ready;
  assign head_valid_o = low_valid && high_valid;
  assign head_o = '{data: {high.data, low.data}, strb: {high.strb, low.strb}};

endmodule
