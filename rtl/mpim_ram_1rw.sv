module mpim_ram_1rw #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             write_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  if (Depth == 64 && Width == 256) begin : g_fakeram
    fakeram7_64x256 u_macro (
      .clk(clk_i),
      .ce_in(req_i),
      .we_in(write_i),
      .addr_in(addr_i),
      .wd_in(wdata_i),
      .rd_out(rdata_o)
    );
  end else begin : g_flops
    // small arrays stay in flops, the flow maps nothing else
    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && write_i) begin
        storage_q[addr_i] <= wdata_i;
      end
      if (req_i && !write_i) begin
        rdata_o <= storage_q[addr_i];
      end
    end
  end

endmodule
