module mpim_sequencer_checker
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = DefNumPorts,
    parameter int unsigned QueueDepth = DefQueueDepth,
    localparam int unsigned PtrW = $clog2(QueueDepth) + 1,
    localparam int unsigned CountW = $clog2(QueueDepth + 1),
    localparam int unsigned PortW = $clog2(NumPorts),
    localparam int unsigned IdxW = $clog2(QueueDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         push,
    input logic                         accept_valid,
    input logic                         unchecked_q,
    input logic                         accept_last_stage,
    input logic                         regs_seq_halt_clear_i,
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
    input record_req_t                  seq_vp_rec_o,

    input cmd_info_t [QueueDepth-1:0] info_q,
    input logic      [QueueDepth-1:0] complete_q,
    input logic      [QueueDepth-1:0] seq_src_wait_o,
    input src_producer_t [QueueDepth-1:0][1:0] seq_src_producer_o,
    input logic                       seq_opbuf_flush_valid_o,
    input cmd_idx_t                   seq_opbuf_flush_cmd_o,
    input logic      [QueueDepth-1:0] fetch_seq_src_done_i,
    input cmd_ptr_t                   lanes_seq_done_ptr_i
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

  // an entry is visible no earlier than the third cycle after its handshake, which leaves the
  // host port two cycles to compute its wait
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      pushed_q
  ) - accepted_q - SeqW'(accept_valid) <= SeqW'(QueueDepth));

  // a halt clear meets no descriptor in the accept pipeline, which holds no state for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_seq_halt_clear_i |-> !push && !unchecked_q && !accept_last_stage);

  // source waits, recomputed from the command table
  typedef logic [SectorAddrW:0] sector_end_t;

  function automatic logic meets(sector_addr_t first, logic [SectorCntW-1:0] first_sectors,
                                 sector_addr_t second, logic [SectorCntW-1:0] second_sectors);
    sector_end_t first_end;
    sector_end_t second_end;
    first_end  = {1'b0, first} + sector_end_t'(first_sectors) - 1'b1;
    second_end = {1'b0, second} + sector_end_t'(second_sectors) - 1'b1;
    return (first_sectors != '0) && (second_sectors != '0)
        && ({1'b0, first} <= second_end) && ({1'b0, second} <= first_end);
  endfunction

  function automatic logic [IdxW-1:0] offset(int entry);
    return IdxW'(entry) - head_q[IdxW-1:0];
  endfunction

  // An older writer that meets a source either sets the range wait, or is the sole writer of
  // that source and is recorded as its producer, so that the fetch decides per sector.
  // A recorded producer is also the only older running writer still in the queue,
  // data-complete or not, so no younger version of the source can be skipped by a link.
  logic [QueueDepth-1:0][1:0][QueueDepth-1:0] writer_meets;
  logic [QueueDepth-1:0][1:0][QueueDepth-1:0] writer_any;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      for (int older = 0; older < QueueDepth; older++) begin
        logic queued;
        queued = visible_q[older] && (offset(older) < offset(entry));
        writer_any[entry][0][older] = queued && op_reads_a(info_q[entry].opcode)
            && meets(info_q[older].dst, info_q[older].num_sectors, info_q[entry].src_a,
                     info_q[entry].num_sectors);
        writer_any[entry][1][older] = queued
            && op_reads_b_vector(info_q[entry].opcode, info_q[entry].b_scalar)
            && meets(info_q[older].dst, info_q[older].num_sectors, info_q[entry].src_b,
                     info_q[entry].num_sectors);
        writer_meets[entry][0][older] = writer_any[entry][0][older] && !complete_q[older];
        writer_meets[entry][1][older] = writer_any[entry][1][older] && !complete_q[older];
      end
    end
  end

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_src_wait
    for (genvar source = 0; source < 2; source++) begin : g_source
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        visible_q[entry] && run_q[entry] && (writer_meets[entry][source] != '0)
        |-> seq_src_wait_o[entry]
            || (seq_src_producer_o[entry][source].valid
                && (writer_meets[entry][source]
                    == (QueueDepth'(1) << seq_src_producer_o[entry][source].entry[IdxW-1:0]))));

      assert property (@(posedge clk_i) disable iff (!rst_ni)
        visible_q[entry] && run_q[entry] && seq_src_producer_o[entry][source].valid
        |-> (writer_any[entry][source] & run_q)
            == (QueueDepth'(1) << seq_src_producer_o[entry][source].entry[IdxW-1:0]));
    end
  end

  // slot flushes
  logic [QueueDepth-1:0] settled_run_q;
  logic [QueueDepth-1:0] owed_q;
  logic [QueueDepth-1:0] flushed_q;
  logic [QueueDepth-1:0] lanes_passed;
  logic [IdxW-1:0] flush_index;
  logic [PtrW-1:0] lanes_offset;

  assign flush_index  = seq_opbuf_flush_cmd_o[IdxW-1:0];
  assign lanes_offset = PtrW'(lanes_seq_done_ptr_i) - head_q;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      lanes_passed[entry] = (lanes_offset <= PtrW'(QueueDepth)) &&
          ({1'b0, offset(entry)} < lanes_offset);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_run_q <= '0;
      owed_q <= '0;
      flushed_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        settled_run_q[entry] <= run_q[entry] && visible_q[entry] && !write_entry[entry];
        if (write_entry[entry]) begin
          owed_q[entry] <= 1'b0;
          flushed_q[entry] <= 1'b0;
        end else if (seq_opbuf_flush_valid_o && (flush_index == IdxW'(entry))) begin
          owed_q[entry] <= 1'b0;
          flushed_q[entry] <= 1'b1;
        end else if (settled_run_q[entry] && !run_q[entry] && (info_q[entry].len != '0)) begin
          owed_q[entry] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_opbuf_flush_valid_o |-> owed_q[flush_index] && !flushed_q[flush_index]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_opbuf_flush_valid_o |-> fetch_seq_src_done_i[flush_index] && lanes_passed[flush_index]);
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_flush
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_entry[entry] |-> !owed_q[entry]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible_q[entry] && complete_q[entry] |-> !owed_q[entry]);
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
    .accept_valid(enter_valid_q),
    .unchecked_q(unchecked_q),
    .accept_last_stage(accept_valid),
    .regs_seq_halt_clear_i(regs_seq_halt_clear_i),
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
    .seq_vp_rec_o(seq_vp_rec_o),
    .info_q(info_q),
    .complete_q(complete_q),
    .seq_src_wait_o(seq_src_wait_o),
    .seq_src_producer_o(seq_src_producer_o),
    .seq_opbuf_flush_valid_o(seq_opbuf_flush_valid_o),
    .seq_opbuf_flush_cmd_o(seq_opbuf_flush_cmd_o),
    .fetch_seq_src_done_i(fetch_seq_src_done_i),
    .lanes_seq_done_ptr_i(lanes_seq_done_ptr_i)
);
