module mpim_seq_overlap
  import mpim_pkg::*;
#(
    parameter int unsigned QueueDepth = DefQueueDepth,
    localparam int unsigned IdxW = $clog2(QueueDepth),
    localparam int unsigned NumSources = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // command leaving the accept pipeline
    input logic                                         accept_valid_i,
    input logic                                         accept_run_i,
    input sector_addr_t [NumSources-1:0]                accept_src_start_i,
    input logic         [NumSources-1:0][SectorAddrW:0] accept_src_end_i,
    input logic         [NumSources-1:0]                accept_src_check_i,
    input sector_addr_t                                 accept_dst_start_i,
    input logic         [ SectorAddrW:0]                accept_dst_end_i,

    // the same command one cycle later, as it enters the queue
    input logic            enter_valid_i,
    input logic [IdxW-1:0] enter_index_i,

    // queue state
    input sector_addr_t [QueueDepth-1:0] table_dst_i,
    input logic         [QueueDepth-1:0] visible_i,
    input logic         [QueueDepth-1:0] complete_i,
    input logic         [QueueDepth-1:0] host_wait_i,

    output logic [QueueDepth-1:0] src_wait_o
);

  typedef logic [SectorAddrW:0] sector_end_t;

  // destination ranges, kept in step with the command table
  sector_end_t [QueueDepth-1:0] dst_end_q;
  sector_addr_t enter_dst_start_q;
  sector_end_t enter_dst_end_q;

  always_ff @(posedge clk_i) begin
    if (accept_valid_i) begin
      enter_dst_start_q <= accept_dst_start_i;
      enter_dst_end_q   <= accept_dst_end_i;
    end
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (enter_valid_i && (enter_index_i == IdxW'(entry))) begin
        dst_end_q[entry] <= enter_dst_end_q;
      end
    end
  end

  // range compares against every entry. The command one stage ahead is not in the table yet,
  // so its own copy is compared in place of its entry.
  logic [QueueDepth-1:0] hit;
  logic [QueueDepth-1:0] hit_q;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      sector_addr_t dst_start;
      sector_end_t dst_end;
      logic bypass;
      bypass = enter_valid_i && (enter_index_i == IdxW'(entry));
      dst_start = bypass ? enter_dst_start_q : table_dst_i[entry];
      dst_end = bypass ? enter_dst_end_q : dst_end_q[entry];
      hit[entry] = 1'b0;
      for (int source = 0; source < NumSources; source++) begin
        if (accept_src_check_i[source]
            && ({1'b0, accept_src_start_i[source]} <= dst_end)
            && ({1'b0, dst_start} <= accept_src_end_i[source])) begin
          hit[entry] = 1'b1;
        end
      end
      hit[entry] = hit[entry] && accept_run_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_valid_i) begin
      hit_q <= hit;
    end
  end

  // wait masks, one row per entry. Every older entry is visible when a row is written, and a
  // column is cleared while its entry is data-complete, so a reused entry starts clean.
  logic [QueueDepth-1:0][QueueDepth-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (enter_valid_i && (enter_index_i == IdxW'(entry))) begin
          mask_q[entry] <= hit_q & visible_i & ~complete_i;
        end else begin
          mask_q[entry] <= mask_q[entry] & ~complete_i;
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      src_wait_o[entry] = ((mask_q[entry] & ~complete_i) != '0) || host_wait_i[entry];
    end
  end

endmodule
