module mpim_vault_port_tags
  import mpim_pkg::*;
#(
  parameter int unsigned TagW = VaultIdW - 1,
  localparam int unsigned Tags = 1 << TagW
) (
  input logic clk_i,
  input logic rst_ni,

  // the next free tag, offered from registered state
  output logic [TagW-1:0] next_tag_o,
  output logic            next_valid_o,
  input  logic            keep_i,
  input  logic            take_i,
  input  host_piece_t     take_piece_i,

  // a tag comes back with its last response
  input logic            free_i,
  input logic [TagW-1:0] free_tag_i,

  // piece of a returning tag
  input  logic [TagW-1:0] lookup_tag_i,
  output host_piece_t     lookup_piece_o
);

  logic [Tags-1:0] free_q;
  logic [Tags-1:0] free_d;
  logic [Tags-1:0] spare;
  logic [TagW-1:0] next_q;
  logic next_valid_q;
  host_piece_t piece_q[Tags];

  // lowest set bit as a tree of two-way choices
  function automatic logic [TagW-1:0] lowest_set(logic [Tags-1:0] vector);
    logic [Tags-1:0] found;
    logic [TagW-1:0] index[Tags];
    found = vector;
    for (int node = 0; node < Tags; node++) begin
      index[node] = '0;
    end
    for (int level = 0; level < TagW; level++) begin
      for (int node = 0; node < (Tags >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1] | TagW'(1 << level);
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return index[0];
  endfunction

  always_comb begin
    free_d = free_q;
    if (take_i) begin
      free_d[next_q] = 1'b0;
    end
    if (free_i) begin
      free_d[free_tag_i] = 1'b1;
    end
  end

  // a tag freed in this cycle is offered from the next one
  assign spare = free_q & ~(Tags'(1) << next_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      next_q <= '0;
      next_valid_q <= 1'b1;
    end else begin
      free_q <= free_d;
      if (take_i) begin
        next_q <= lowest_set(spare);
        next_valid_q <= spare != '0;
      end else if (!keep_i) begin
        next_q <= lowest_set(free_q);
        next_valid_q <= free_q != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      piece_q[next_q] <= take_piece_i;
    end
  end

  assign next_tag_o = next_q;
  assign next_valid_o = next_valid_q;
  assign lookup_piece_o = piece_q[lookup_tag_i];

endmodule
