module mpim_seq_release
  import mpim_pkg::*;
#(
    parameter int unsigned QueueDepth = DefQueueDepth,
    localparam int unsigned IdxW = $clog2(QueueDepth),
    localparam int unsigned PtrW = IdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // queue state
    input logic      [      PtrW-1:0] head_i,
    input logic      [      PtrW-1:0] tail_i,
    input logic                       record_fire_i,
    input logic      [QueueDepth-1:0] visible_i,
    input logic      [QueueDepth-1:0] complete_i,
    input status_e   [QueueDepth-1:0] status_i,
    input logic      [QueueDepth-1:0] run_i,
    input logic      [QueueDepth-1:0] len_zero_i,

    // progress of the reads and host waits
    input logic      [QueueDepth-1:0] src_done_i,
    input read_err_t [QueueDepth-1:0] read_err_i,
    input logic      [QueueDepth-1:0] host_wait_i,

    output logic [PtrW-1:0] release_o
);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [PtrW-1:0] ptr_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // the wrap bit only tells a full queue from an empty one
  function automatic idx_t idx_of(ptr_t ptr);
    return ptr[IdxW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [QueueDepth-1:0] first_set(logic [QueueDepth-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic idx_t encode(logic [QueueDepth-1:0] onehot);
    idx_t index;
    index = '0;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (onehot[entry]) begin
        index = index | idx_t'(entry);
      end
    end
    return index;
  endfunction

  // write-release frontier. It stops at an entry that carries a fault and is not yet drained, at
  // a running entry with reads open or failed, and at a running entry that waits for a host
  // access. Data-complete entries are skipped, so that a faulted entry waiting for ring room holds
  // back only records, which is safe because every entry after a fault up to the halt clear is
  // cancelled.
  logic [QueueDepth-1:0] blocker;
  logic [QueueDepth-1:0] blocker_q;
  ptr_t blocker_head_q;
  ptr_t blocker_tail_q;
  logic [QueueDepth-1:0] blocker_upper_q;
  logic [QueueDepth-1:0] blocker_all_q;
  ptr_t blocker_head2_q;
  ptr_t blocker_tail2_q;
  ptr_t release_candidate;
  ptr_t release_candidate_q;
  ptr_t release_candidate_head_q;
  ptr_t candidate_dist;
  ptr_t release_dist;
  ptr_t release_step;
  ptr_t head_next;
  ptr_t release_q;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      blocker[entry] = visible_i[entry] && !complete_i[entry]
                    && (status_i[entry][3]
                        || (run_i[entry] && !len_zero_i[entry]
                            && (!src_done_i[entry] || read_err_i[entry].err
                                || host_wait_i[entry])));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocker_q <= '0;
      blocker_head_q <= '0;
      blocker_tail_q <= '0;
      blocker_upper_q <= '0;
      blocker_all_q <= '0;
      blocker_head2_q <= '0;
      blocker_tail2_q <= '0;
      release_candidate_q <= '0;
      release_candidate_head_q <= '0;
    end else begin
      blocker_q <= blocker;
      blocker_head_q <= head_i;
      blocker_tail_q <= tail_i;
      blocker_upper_q <= blocker_q & ({QueueDepth{1'b1}} << idx_of(blocker_head_q));
      blocker_all_q <= blocker_q;
      blocker_head2_q <= blocker_head_q;
      blocker_tail2_q <= blocker_tail_q;
      release_candidate_q <= release_candidate;
      release_candidate_head_q <= blocker_head2_q;
    end
  end

  always_comb begin
    if (blocker_upper_q != '0) begin
      release_candidate = {blocker_head2_q[IdxW], encode(first_set(blocker_upper_q))};
    end else if (blocker_all_q != '0) begin
      release_candidate = {!blocker_head2_q[IdxW], encode(first_set(blocker_all_q))};
    end else begin
      release_candidate = blocker_tail2_q;
    end
  end

  // the pipeline may lag the head, so clamp to the next head and never move back, measuring
  // the candidate against the head it was found from to stay exact with a short queue
  assign head_next = head_i + PtrW'(record_fire_i);
  assign candidate_dist = release_candidate_q - head_next;
  assign release_dist = release_q - head_next;

  always_comb begin
    ptr_t candidate_step;
    ptr_t current_step;
    candidate_step = ((release_candidate_q - release_candidate_head_q)
                      >= (head_next - release_candidate_head_q)) ? candidate_dist : '0;
    current_step = (release_dist > PtrW'(QueueDepth)) ? '0 : release_dist;
    release_step = (candidate_step > current_step) ? candidate_step : current_step;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= head_next + release_step;
    end
  end

  assign release_o = release_q;

endmodule
