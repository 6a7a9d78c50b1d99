module mpim_lanes_checker
  import mpim_pkg::*;
#(
  parameter  int unsigned QueueDepth = DefQueueDepth,
  parameter  bit          FpEnable   = 1'b1,
  localparam int unsigned NumReaders = 2 * NumLaneSlices
) (
  input logic clk_i,
  input logic rst_ni,

  input cmd_ptr_t seq_head_ptr_i,
  input cmd_ptr_t seq_tail_ptr_i,

  input logic         [1:0] lanes_opbuf_lookup_valid_o,
  input slot_lookup_t [1:0] lanes_opbuf_lookup_o,
  input logic         [1:0] opbuf_lanes_lookup_ready_i,
  input logic         [1:0] opbuf_lanes_lookup_rsp_valid_i,

  input logic      [NumReaders-1:0] lanes_opbuf_rd_valid_o,
  input buf_rreq_t [NumReaders-1:0] lanes_opbuf_rd_o,
  input lane_read_key_t [NumReaders-1:0] lanes_opbuf_rd_key_o,
  input logic      [NumReaders-1:0] opbuf_lanes_rd_valid_i,

  input logic      [NumLaneSlices-1:0] lanes_opbuf_wr_valid_o,
  input buf_wreq_t [NumLaneSlices-1:0] lanes_opbuf_wr_o,

  input logic      lanes_opbuf_result_ready_valid_o,
  input slot_ref_t lanes_opbuf_result_ready_o,
  input logic      lanes_seq_flags_valid_o,
  input cmd_idx_t  lanes_seq_flags_cmd_o,

  input logic              dispatch_valid,
  input logic              dispatch_b_vector,
  input logic              dispatch_shared,
  input logic              dispatch_ghost,
  input logic              dispatch_b_late,
  input slot_ref_t         dispatch_a_ref,
  input slot_ref_t         dispatch_b_ref,
  input cmd_idx_t          dispatch_cmd,
  input logic              dispatch_last,
  input logic        [1:0] lookup_dispatch_valid,
  input cmd_ptr_t    [1:0] lookup_dispatch_ptr,
  input sector_idx_t [1:0] lookup_dispatch_sector,
  input logic        [1:0] dispatch_lookup_pop,

  input cmd_ptr_t dispatch_ptr,
  input cmd_ptr_t lanes_seq_done_ptr_o
);

  localparam int unsigned SinceResetW = 8;

  function automatic cmd_ptr_t age(cmd_ptr_t ptr);
    return (ptr >= seq_head_ptr_i) ? ptr - seq_head_ptr_i :
        ptr + cmd_ptr_t'(2 * QueueDepth) - seq_head_ptr_i;
  endfunction

  // answers of requests made before a reset are not expected after it
  logic [SinceResetW-1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // requests hold until granted
  for (genvar port = 0; port < 2; port++) begin : g_lookup_stable
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_opbuf_lookup_valid_o[port] && !opbuf_lanes_lookup_ready_i[port] |=>
        lanes_opbuf_lookup_valid_o[port] && $stable(
        lanes_opbuf_lookup_o[port]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q >= SinceResetW'(LookupLatency) |-> opbuf_lanes_lookup_rsp_valid_i[port] ==
        $past(
        lanes_opbuf_lookup_valid_o[port] && opbuf_lanes_lookup_ready_i[port], LookupLatency
    ));
  end

  // reads answer exactly LaneReadLatency cycles later, and the last beat alone ends a b use
  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_read_latency
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q >= SinceResetW'(LaneReadLatency) |-> opbuf_lanes_rd_valid_i[reader] ==
        $past(
        lanes_opbuf_rd_valid_o[reader], LaneReadLatency
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_opbuf_rd_valid_o[reader] && (reader >= NumLaneSlices) |->
        lanes_opbuf_rd_o[reader].release_use == (reader == NumReaders - 1));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_opbuf_rd_valid_o[reader] && lanes_opbuf_rd_o[reader].release_use |->
        (reader == NumReaders - 1) || (reader == NumLaneSlices - 1));
  end

  // each slice starts on its beat as the data arrives
  for (genvar slice = 0; slice < NumLaneSlices; slice++) begin : g_start
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_slice[slice].u_slice.start_valid_i |-> opbuf_lanes_rd_valid_i[slice]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_slice[slice].u_slice.start_valid_i && g_slice[slice].u_slice.start_b_vector_i
        && !g_slice[slice].u_slice.start_shared_i && !g_slice[slice].u_slice.start_b_late_i
        |-> opbuf_lanes_rd_valid_i[NumLaneSlices+slice]);
    // the b of a split sector arrived one cycle ahead, with its first entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_slice[slice].u_slice.start_valid_i && g_slice[slice].u_slice.start_b_late_i
        |-> $past(g_slice[slice].u_slice.start_b_capture_i)
            && $past(opbuf_lanes_rd_valid_i[NumLaneSlices+slice]));
  end

  // Requests reach the sub-banks two cycles after they leave the lanes, reads and writes
  // alike, so no two requests of one cycle may name one sub-bank of one bank. A reader names
  // the sub-bank of its beat, turned by two for a b slot, and the output register of its beat,
  // turned by two for every b reader.
  localparam int unsigned NumRequests = NumReaders + NumLaneSlices;

  logic [NumRequests-1:0] request_valid;
  logic [NumRequests-1:0][PortIdxW+1:0] request_place;
  logic [NumReaders-1:0][PortIdxW+1:0] output_place;

  always_comb begin
    for (int unsigned reader = 0; reader < NumReaders; reader++) begin
      request_valid[reader] = lanes_opbuf_rd_valid_o[reader];
      request_place[reader] = {
        lanes_opbuf_rd_o[reader].bank,
        2'(lanes_opbuf_rd_o[reader].beat
           + (((reader >= NumLaneSlices) && lanes_opbuf_rd_key_o[reader].shift) ? 3'd2 : 3'd0))
      };
      output_place[reader] = {
        lanes_opbuf_rd_o[reader].bank,
        2'(lanes_opbuf_rd_o[reader].beat + ((reader >= NumLaneSlices) ? 3'd2 : 3'd0))
      };
    end
    for (int unsigned slice = 0; slice < NumLaneSlices; slice++) begin
      request_valid[NumReaders+slice] = lanes_opbuf_wr_valid_o[slice];
      request_place[NumReaders+slice] = {
        lanes_opbuf_wr_o[slice].bank, 2'(lanes_opbuf_wr_o[slice].beat)
      };
    end
  end

  for (genvar first = 0; first < NumRequests; first++) begin : g_clash
    for (genvar second = first + 1; second < NumRequests; second++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(request_valid[first] && request_valid[second]
          && (request_place[first] == request_place[second])))
      else $error("lane requests %0d and %0d name one sub-bank", first, second);
    end
  end

  for (genvar first = 0; first < NumReaders; first++) begin : g_output_clash
    for (genvar second = first + 1; second < NumReaders; second++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(request_valid[first] && request_valid[second]
          && (output_place[first] == output_place[second])))
      else $error("lane reads %0d and %0d name one output register", first, second);
    end
  end

  // an a read never names a slot with the b mapping
  for (genvar slice = 0; slice < NumLaneSlices; slice++) begin : g_a_shift
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_opbuf_rd_valid_o[slice] |-> !lanes_opbuf_rd_key_o[slice].shift);
  end

  // fp lanes run in lockstep and finish with the integer stage
  if (FpEnable) begin : g_fp_checks
    for (genvar slice = 0; slice < NumLaneSlices; slice++) begin : g_slice_fp
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_slice[slice].u_slice.g_fp.pair_valid == '0 ||
          g_slice[slice].u_slice.g_fp.pair_valid == '1);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_slice[slice].u_slice.g_fp.pair_valid[0] |->
          g_slice[slice].u_slice.stage_valid_q[g_slice[slice].u_slice.LaneLatency]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(u_complete.push_valid_i && !u_complete.push_ready_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(u_complete.pop_ready_i && !u_complete.pop_valid_o));

  for (genvar port = 0; port < 2; port++) begin : g_found_queue
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_lookup[port].u_lookup.found_push |->
        (int'(g_lookup[port].u_lookup.found_count_q) < int'(g_lookup[port].u_lookup.FoundDepth)) ||
        g_lookup[port].u_lookup.found_pop);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_lookup_pop[port] |-> lookup_dispatch_valid[port]);
  end

  // the dispatcher stays inside the visible window and takes the sectors it expects
  assert property (@(posedge clk_i) disable iff (!rst_ni) age(
      u_dispatch.cmd_ptr_q
  ) <= age(
      seq_tail_ptr_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_lookup_pop[0] |->
      lookup_dispatch_ptr[0] == u_dispatch.cmd_ptr_q &&
      lookup_dispatch_sector[0] == u_dispatch.sector_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_lookup_pop[1] |->
      lookup_dispatch_ptr[1] == u_dispatch.cmd_ptr_q &&
      lookup_dispatch_sector[1] == u_dispatch.sector_q);

  // scoreboard of dispatched sectors, every slice reads and writes them in dispatch order, the
  // last b read of a sector alone carries release_use, and result-ready and flags keep the order.
  // A sector whose a and b name one slot has no b reads. A split sector makes its b reads with
  // its first entry and its a reads and writes with the second.
  logic a_entry;
  logic b_entry;

  assign a_entry = dispatch_valid && !dispatch_ghost;
  assign b_entry = dispatch_valid && dispatch_b_vector && !dispatch_shared && !dispatch_b_late;

  localparam int unsigned RingSize = 1024;
  localparam int unsigned RingW = $clog2(RingSize);

  slot_ref_t a_refs[RingSize];
  slot_ref_t b_refs[RingSize];
  logic last_flags[RingSize];
  cmd_idx_t cmds[RingSize];
  longint dispatched_q;
  longint b_dispatched_q;
  longint completed_q;
  longint a_reads_q[NumLaneSlices];
  longint b_reads_q[NumLaneSlices];
  longint writes_q[NumLaneSlices];

  function automatic logic [RingW-1:0] ring(longint count);
    return RingW'(count % RingSize);
  endfunction

  // reads name the read slot, which is the producer's for a linked source a, writes the slot
  function automatic logic is_expected(longint count, longint limit, slot_ref_t expected,
                                       port_idx_t bank, slot_idx_t slot, beat_idx_t beat,
                                       beat_idx_t slice, logic read);
    return (count < limit) && (bank == expected.bank)
        && (slot == (read ? expected.read_slot : expected.slot)) && (beat == slice);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatched_q   <= 0;
      b_dispatched_q <= 0;
    end else begin
      if (a_entry) begin
        a_refs[ring(dispatched_q)] <= dispatch_a_ref;
        last_flags[ring(dispatched_q)] <= dispatch_last;
        cmds[ring(dispatched_q)] <= dispatch_cmd;
        dispatched_q <= dispatched_q + 1;
      end
      if (b_entry) begin
        b_refs[ring(b_dispatched_q)] <= dispatch_b_ref;
        b_dispatched_q <= b_dispatched_q + 1;
      end
    end
  end

  for (genvar slice = 0; slice < NumLaneSlices; slice++) begin : g_slice_order
    localparam int unsigned BReader = NumLaneSlices + slice;
    localparam beat_idx_t Beat = beat_idx_t'(slice);

    logic a_read;
    logic b_read;
    logic write;
    logic a_expected;
    logic b_expected;
    logic write_expected;

    assign a_read = lanes_opbuf_rd_valid_o[slice];
    assign b_read = lanes_opbuf_rd_valid_o[BReader];
    assign write = lanes_opbuf_wr_valid_o[slice];
    // slice 0 reads a sector in the cycle it is dispatched, before the scoreboard has it
    assign a_expected = is_expected(
        a_reads_q[slice],
        dispatched_q + longint'(a_entry),
        (a_reads_q[slice] == dispatched_q) ? dispatch_a_ref : a_refs[ring(
            a_reads_q[slice]
        )],
        lanes_opbuf_rd_o[slice].bank,
        lanes_opbuf_rd_o[slice].slot,
        lanes_opbuf_rd_o[slice].beat,
        Beat,
        1'b1
    );
    assign b_expected = is_expected(
        b_reads_q[slice],
        b_dispatched_q + longint'(b_entry),
        (b_reads_q[slice] == b_dispatched_q) ? dispatch_b_ref : b_refs[ring(
            b_reads_q[slice]
        )],
        lanes_opbuf_rd_o[BReader].bank,
        lanes_opbuf_rd_o[BReader].slot,
        lanes_opbuf_rd_o[BReader].beat,
        Beat,
        1'b1
    );
    assign write_expected = is_expected(
        writes_q[slice],
        dispatched_q,
        a_refs[ring(
            writes_q[slice]
        )],
        lanes_opbuf_wr_o[slice].bank,
        lanes_opbuf_wr_o[slice].slot,
        lanes_opbuf_wr_o[slice].beat,
        Beat,
        1'b0
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a_reads_q[slice] <= 0;
        b_reads_q[slice] <= 0;
        writes_q[slice]  <= 0;
      end else begin
        if (a_read) begin
          assert (a_expected)
          else $error("slice %0d read a out of order", slice);
          a_reads_q[slice] <= a_reads_q[slice] + 1;
        end

        if (b_read) begin
          assert (b_expected)
          else $error("slice %0d read b out of order", slice);
          if (lanes_opbuf_rd_o[BReader].release_use) begin
            for (int other = 0; other < NumLaneSlices; other++) begin
              assert (other == slice || b_reads_q[other] > b_reads_q[slice])
              else $error("b slot released before slice %0d read it", other);
            end
          end
          b_reads_q[slice] <= b_reads_q[slice] + 1;
        end

        if (write) begin
          assert (write_expected)
          else $error("slice %0d wrote out of order", slice);
          writes_q[slice] <= writes_q[slice] + 1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= 0;
    end else if (lanes_opbuf_result_ready_valid_o) begin
      assert (completed_q < dispatched_q && lanes_opbuf_result_ready_o == a_refs[ring(completed_q)])
      else $error("result-ready out of dispatch order");
      for (int slice = 0; slice < NumLaneSlices; slice++) begin
        assert (writes_q[slice] > completed_q)
        else $error("result-ready before slice %0d wrote its beat", slice);
      end
      assert (lanes_seq_flags_valid_o == last_flags[ring(completed_q)])
      else $error("flags pulse does not match the last sector");
      assert (!lanes_seq_flags_valid_o || lanes_seq_flags_cmd_o == cmds[ring(completed_q)])
      else $error("flags pulse names the wrong command");
      completed_q <= completed_q + 1;
    end else begin
      assert (!lanes_seq_flags_valid_o)
      else $error("flags pulse without a completed sector");
    end
  end

  // done pointer, within the queue and never ahead of a sector entering the slices
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    age(lanes_seq_done_ptr_o) <= cmd_ptr_t'(QueueDepth) |->
      age(lanes_seq_done_ptr_o) <= age(seq_tail_ptr_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid && (age(lanes_seq_done_ptr_o) <= cmd_ptr_t'(QueueDepth)) |->
      age(dispatch_ptr) >= age(lanes_seq_done_ptr_o));

endmodule

bind mpim_lanes mpim_lanes_checker #(
  .QueueDepth(QueueDepth),
  .FpEnable  (FpEnable)
) u_mpim_lanes_checker (.*);
