module mpim_entry_reduce #(
  parameter int unsigned NumPorts = 32,
  parameter int unsigned QueueDepth = 32,
  parameter int unsigned KeyW = 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [QueueDepth-1:0]                           entry_visible_i,
  input logic [  NumPorts-1:0][QueueDepth-1:0]           port_done_i,
  input logic [  NumPorts-1:0][QueueDepth-1:0][KeyW-1:0] port_key_i,

  output logic [QueueDepth-1:0]           entry_done_o,
  output logic [QueueDepth-1:0][KeyW-1:0] entry_key_o,
  output logic [QueueDepth-1:0]           entry_settled_o
);

  // latency of mpim_min_tree: one register per four-to-one level
  localparam int unsigned TreeLatency = (NumPorts <= 4) ? 1 : (NumPorts <= 16) ? 2 : 3;
  localparam int unsigned SettleLatency = TreeLatency + 1;

  // per-entry reduction over ports. Done is reduced as a minimum too, so that
  // it matches the key tree in latency and never runs ahead of an error.
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic [NumPorts-1:0] done;
    logic [NumPorts-1:0][KeyW-1:0] key;

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      assign done[port] = port_done_i[port][entry];
      assign key[port]  = port_key_i[port][entry];
    end

    mpim_min_tree #(
      .NumIn(NumPorts),
      .KeyW (1)
    ) u_done_tree (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .key_i (done),
      .key_o (entry_done_o[entry])
    );

    mpim_min_tree #(
      .NumIn(NumPorts),
      .KeyW (KeyW)
    ) u_key_tree (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .key_i (key),
      .key_o (entry_key_o[entry])
    );
  end

  // an entry counts only once it was visible for the whole reduction, so a
  // reused entry never shows the result of its previous command
  logic [SettleLatency-1:0][QueueDepth-1:0] visible_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visible_history_q <= '0;
    end else begin
      visible_history_q[0] <= entry_visible_i;
      for (int stage = 1; stage < SettleLatency; stage++) begin
        visible_history_q[stage] <= visible_history_q[stage-1] & entry_visible_i;
      end
    end
  end

  assign entry_settled_o = visible_history_q[SettleLatency-1];

endmodule
