module mpim_sequencer_checker
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = DefNumPorts,
    parameter int unsigned QueueDepth = DefQueueDepth,
    localparam int unsigned PtrW = $clog2(QueueDepth) + 1,
    localparam int unsigned CountW = $clog2(QueueDepth + 1),
    localparam int unsigned PortW = $clog2(NumPorts)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         push,
    input logic                         accept_valid,
    input logic                         record_fire,
    input logic                         record_posted,
    input logic        [      PtrW-1:0] head_q,
    input logic        [      PtrW-1:0] tail_q,
    input logic        [      PtrW-1:0] release_q,
    input logic        [      PtrW-1:0] complete_ptr_q,
    input logic        [      PtrW-1:0] load_ptr,
    input logic        [    CountW-1:0] used_q,
    input logic        [QueueDepth-1:0] run_q,
    input logic        [QueueDepth-1:0] visible_q,
    input logic        [QueueDepth-1:0] write_entry,
    input logic        [      SeqW-1:0] producer,
    input logic        [  NumPorts-1:0] seq_vp_rec_valid_o,
    input record_req_t                  seq_vp_rec_o
);

  function automatic logic [PtrW-1:0] distance(logic [PtrW-1:0] from, logic [PtrW-1:0] to);
    return to - from;
  endfunction

  // shadow counts of commands and records
  logic [SeqW-1:0] pushed_q;
  logic [SeqW-1:0] accepted_q;
  logic [SeqW-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q   <= '0;
      accepted_q <= '0;
      issued_q   <= '0;
    end else begin
      pushed_q   <= pushed_q + SeqW'(push);
      accepted_q <= accepted_q + SeqW'(accept_valid);
      issued_q   <= issued_q + SeqW'(record_fire);
    end
  end

  // queue order
  assert property (@(posedge clk_i) disable iff (!rst_ni) distance(
      head_q, tail_q
  ) <= PtrW'(QueueDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) distance(
      head_q, release_q
  ) <= distance(
      head_q, tail_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) distance(
      head_q, load_ptr
  ) <= distance(
      head_q, complete_ptr_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) distance(
      head_q, complete_ptr_q
  ) <= distance(
      head_q, tail_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_q != $past(
      release_q
  ) |-> distance(
      $past(release_q), release_q
  ) <= PtrW'(QueueDepth));

  // occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= CountW'(QueueDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pushed_q - issued_q == SeqW'(used_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) accepted_q - issued_q == SeqW'(distance(
      head_q, tail_q
  )));

  // run only falls while an entry is visible
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible_q[entry] && !write_entry[entry] |=> !run_q[entry] || $past(
        run_q[entry]
    ));
  end

  // records, in order and held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(seq_vp_rec_valid_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (seq_vp_rec_valid_o != '0) && !record_fire |=>
      $stable(
      seq_vp_rec_valid_o
  ) && $stable(
      seq_vp_rec_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire |-> seq_vp_rec_o.data[SeqW-1:0] == issued_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire |-> seq_vp_rec_o.tag == issued_q[RecordTagW-1:0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (seq_vp_rec_valid_o != '0) |->
      seq_vp_rec_valid_o == (NumPorts'(1) << seq_vp_rec_o.addr[SectorOffW+:PortW]));
  assert property (@(posedge clk_i) disable iff (!rst_ni) producer <= issued_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_posted |-> producer == $past(
      producer
  ) + 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !record_posted |-> producer == $past(
      producer
  ));

endmodule

bind mpim_sequencer mpim_sequencer_checker #(
    .NumPorts  (NumPorts),
    .QueueDepth(QueueDepth)
) u_mpim_sequencer_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push(push),
    .accept_valid(accept_valid),
    .record_fire(record_fire),
    .record_posted(record_posted),
    .head_q(head_q),
    .tail_q(tail_q),
    .release_q(release_q),
    .complete_ptr_q(complete_ptr_q),
    .load_ptr(load_ptr),
    .used_q(used_q),
    .run_q(run_q),
    .visible_q(visible_q),
    .write_entry(write_entry),
    .producer(producer),
    .seq_vp_rec_valid_o(seq_vp_rec_valid_o),
    .seq_vp_rec_o(seq_vp_rec_o)
);
