module mpim_min_tree #(
  parameter int unsigned NumIn = 4,
  parameter int unsigned KeyW  = 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [NumIn-1:0][KeyW-1:0] key_i,
  output logic [ KeyW-1:0]           key_o
);

  // four inputs per stage, two compare levels between registers
  localparam int unsigned Radix = 4;

  function automatic int unsigned stage_width(int unsigned stage);
    int unsigned width = NumIn;
    for (int unsigned level = 0; level < stage; level++) begin
      width = (width + Radix - 1) / Radix;
    end
    return width;
  endfunction

  function automatic int unsigned stage_count();
    int unsigned stages = 0;
    int unsigned width = NumIn;
    while (width > 1) begin
      width = (width + Radix - 1) / Radix;
      stages++;
    end
    return (stages == 0) ? 1 : stages;
  endfunction

  localparam int unsigned Stages = stage_count();

  typedef logic [KeyW-1:0] item_t;

  function automatic item_t pick(item_t first, item_t second);
    return (second < first) ? second : first;
  endfunction

  for (genvar stage = 1; stage <= Stages; stage++) begin : g_stage
    localparam int unsigned InWidth = stage_width(stage - 1);
    localparam int unsigned OutWidth = stage_width(stage);

    item_t [OutWidth-1:0] result_q;
    item_t [Radix*OutWidth-1:0] operands;

    for (genvar in = 0; in < Radix * OutWidth; in++) begin : g_operand
      if (in >= InWidth) begin : g_pad
        assign operands[in] = '1;
      end else if (stage == 1) begin : g_first
        assign operands[in] = key_i[in];
      end else begin : g_inner
        assign operands[in] = g_stage[stage-1].result_q[in];
      end
    end

    for (genvar group = 0; group < OutWidth; group++) begin : g_group
      item_t low_pair;
      item_t high_pair;

      assign low_pair  = pick(operands[Radix*group], operands[Radix*group+1]);
      assign high_pair = pick(operands[Radix*group+2], operands[Radix*group+3]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          result_q[group] <= '1;
        end else begin
          result_q[group] <= pick(low_pair, high_pair);
        end
      end
    end
  end

  assign key_o = g_stage[Stages].result_q[0];

endmodule
