module mpim_seq_drain
  import mpim_pkg::*;
#(
    parameter int unsigned QueueDepth = DefQueueDepth,
    localparam int unsigned IdxW = $clog2(QueueDepth),
    localparam int unsigned PtrW = IdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // queue state
    input logic [      PtrW-1:0] head_i,
    input logic [QueueDepth-1:0] write_entry_i,
    input logic [QueueDepth-1:0] visible_i,
    input logic [QueueDepth-1:0] ran_i,
    input logic [QueueDepth-1:0] run_i,

    // progress of the units
    input logic     [QueueDepth-1:0] src_done_i,
    input logic     [QueueDepth-1:0] wb_read_busy_i,
    input cmd_ptr_t                  lanes_done_ptr_i,

    // slot flush, one entry per pulse
    output logic     [QueueDepth-1:0] flushed_o,
    output logic                      flush_valid_o,
    output cmd_idx_t                  flush_cmd_o
);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [PtrW-1:0] ptr_t;

  // entries that the lanes have passed, from a pointer one cycle old
  ptr_t lanes_offset;
  logic [QueueDepth-1:0] lanes_passed;
  logic [QueueDepth-1:0] lanes_passed_q;

  assign lanes_offset = PtrW'(lanes_done_ptr_i) - head_i;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      idx_t offset;
      offset = idx_t'(entry) - head_i[IdxW-1:0];
      lanes_passed[entry] = (lanes_offset <= PtrW'(QueueDepth)) && ({1'b0, offset} < lanes_offset);
    end
  end

  // owed flushes
  logic [QueueDepth-1:0] flushed_q;
  logic [QueueDepth-1:0] owed;
  logic [QueueDepth-1:0] ready_q;
  logic [QueueDepth-1:0] candidates;
  logic [QueueDepth-1:0] lower;
  logic [QueueDepth-1:0] pick;
  logic flush_valid_q;
  idx_t flush_index_q;

  assign owed = visible_i & ran_i & ~run_i & ~flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_passed_q <= '0;
      ready_q <= '0;
    end else begin
      lanes_passed_q <= lanes_passed;
      ready_q <= owed & src_done_i & lanes_passed_q;
    end
  end

  // lowest index first. The ready vector is a cycle old, so it is masked with the owed
  // flushes of this cycle to avoid a second pulse for the entry picked last cycle. A
  // writeback read of the entry that is not yet granted holds its flush.
  assign candidates = ready_q & owed & ~wb_read_busy_i;

  always_comb begin
    lower = candidates << 1;
    for (int step = 1; step < QueueDepth; step = step * 2) begin
      lower = lower | (lower << step);
    end
    pick = candidates & ~lower;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= '0;
      flush_valid_q <= 1'b0;
      flush_index_q <= '0;
    end else begin
      flush_valid_q <= (candidates != '0);
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (write_entry_i[entry]) begin
          flushed_q[entry] <= 1'b0;
        end else if (pick[entry]) begin
          flushed_q[entry] <= 1'b1;
        end
        if (pick[entry]) begin
          flush_index_q <= idx_t'(entry);
        end
      end
    end
  end

  assign flushed_o = flushed_q;
  assign flush_valid_o = flush_valid_q;
  assign flush_cmd_o = cmd_idx_t'(flush_index_q);

endmodule
