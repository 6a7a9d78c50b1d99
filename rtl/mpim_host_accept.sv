module mpim_host_accept #(
  parameter type data_t = logic,
  parameter int unsigned MaskW = 1,
  parameter int unsigned AheadW = 1,
  localparam int unsigned CountW = 2
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic               push_valid_i,
  input  data_t              push_data_i,
  input  logic  [ MaskW-1:0] push_mask_i,
  input  logic  [AheadW-1:0] push_ahead_i,
  output logic               push_ready_o,

  output logic               pop_valid_o,
  output data_t              pop_data_o,
  output logic  [ MaskW-1:0] pop_mask_o,
  output logic  [AheadW-1:0] pop_ahead_o,
  input  logic               pop_ready_i,

  // applied to stored entries, the pushed entry already includes this cycle
  input logic [MaskW-1:0] mask_clear_i,
  input logic [MaskW-1:0] ahead_mask_set_i,
  input logic             ahead_dec_i,

  output logic [CountW-1:0] count_o
);

  localparam int unsigned Depth = 2;

  // entry 0 is the head, so the outputs come straight from flops
  logic [Depth-1:0] valid_q;
  data_t [Depth-1:0] data_q;
  logic [Depth-1:0][MaskW-1:0] mask_q;
  logic [Depth-1:0][AheadW-1:0] ahead_q;
  logic [Depth-1:0][MaskW-1:0] mask_kept;
  logic [Depth-1:0][AheadW-1:0] ahead_kept;
  logic push;
  logic pop;

  assign push_ready_o = !valid_q[1];
  assign pop_valid_o = valid_q[0];
  assign pop_data_o = data_q[0];
  assign pop_mask_o = mask_q[0];
  assign pop_ahead_o = ahead_q[0];
  assign count_o = CountW'(valid_q[0]) + CountW'(valid_q[1]);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // stored entries see the clears, and the hand-offs while descriptors are ahead
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      mask_kept[entry]  = mask_q[entry] & ~mask_clear_i;
      ahead_kept[entry] = ahead_q[entry];
      if (ahead_q[entry] != '0) begin
        mask_kept[entry] = mask_kept[entry] | ahead_mask_set_i;
        if (ahead_dec_i) begin
          ahead_kept[entry] = ahead_q[entry] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (pop) begin
        valid_q[0] <= valid_q[1] || push;
        valid_q[1] <= valid_q[1] && push;
      end else if (push) begin
        valid_q[0] <= 1'b1;
        valid_q[1] <= valid_q[0];
      end
    end
  end

  // masks and counts are control state and are reset with the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q  <= '0;
      ahead_q <= '0;
    end else begin
      if (pop) begin
        mask_q[0]  <= valid_q[1] ? mask_kept[1] : push_mask_i;
        ahead_q[0] <= valid_q[1] ? ahead_kept[1] : push_ahead_i;
        mask_q[1]  <= push_mask_i;
        ahead_q[1] <= push_ahead_i;
      end else begin
        mask_q[0]  <= valid_q[0] ? mask_kept[0] : push_mask_i;
        ahead_q[0] <= valid_q[0] ? ahead_kept[0] : push_ahead_i;
        mask_q[1]  <= valid_q[1] ? mask_kept[1] : push_mask_i;
        ahead_q[1] <= valid_q[1] ? ahead_kept[1] : push_ahead_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      if (valid_q[1]) begin
        data_q[0] <= data_q[1];
      end else if (push) begin
        data_q[0] <= push_data_i;
      end
      if (push) begin
        data_q[1] <= push_data_i;
      end
    end else if (push) begin
      if (valid_q[0]) begin
        data_q[1] <= push_data_i;
      end else begin
        data_q[0] <= push_data_i;
      end
    end
  end

endmodule
