module mpim_fetch_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned EngineReadTags = DefEngineReadTags,
  localparam int unsigned TagCountW = $clog2(VaultReadTags + 1),
  localparam int unsigned ClassW = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
  input cmd_ptr_t                   seq_head_ptr_i,
  input cmd_ptr_t                   seq_tail_ptr_i,
  input logic      [QueueDepth-1:0] seq_src_wait_i,
  input src_producer_t [QueueDepth-1:0][1:0] seq_src_producer_i,
  input logic      [QueueDepth-1:0] fetch_seq_src_done_o,
  input read_err_t [QueueDepth-1:0] fetch_seq_read_err_o,

  input logic          [NumPorts-1:0] fetch_vp_ar_valid_o,
  input engine_rreq_t  [NumPorts-1:0] fetch_vp_ar_o,
  input logic          [NumPorts-1:0] vp_fetch_ar_ready_i,
  input logic          [NumPorts-1:0] vp_fetch_r_valid_i,
  input engine_rdata_t [NumPorts-1:0] vp_fetch_r_i,
  input logic          [NumPorts-1:0] fetch_vp_r_ready_o,
  input tag_limit_t                   regs_fetch_tag_limit_i,

  input logic        [NumPorts-1:0] fetch_opbuf_alloc_valid_o,
  input slot_alloc_t [NumPorts-1:0] fetch_opbuf_alloc_o,
  input logic        [NumPorts-1:0] opbuf_fetch_alloc_ready_i,
  input logic        [NumPorts-1:0] fetch_opbuf_fill_valid_o,
  input logic        [NumPorts-1:0] fetch_opbuf_link_valid_o,
  input slot_link_t  [NumPorts-1:0] fetch_opbuf_link_o,
  input slot_fill_t  [NumPorts-1:0] fetch_opbuf_fill_o,
  input logic        [NumPorts-1:0] opbuf_fetch_fill_ready_i,

  input logic [NumPorts-1:0][TagCountW-1:0] walker_tags_held,
  input logic [NumPorts-1:0]                walker_tag_claim,

  // registered per-entry decode and the decode of the current table
  input logic [NumPorts-1:0][QueueDepth-1:0] entry_work,
  input logic [NumPorts-1:0][QueueDepth-1:0] entry_work_q,
  input logic [QueueDepth-1:0][ClassW-1:0]   entry_class,
  input logic [QueueDepth-1:0][ClassW-1:0]   entry_class_q
);

  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned QueuePtrW = QueueIdxW + 1;
  localparam int unsigned ReadQueueDepth = 8;
  localparam int unsigned ReadQueuePtrW = $clog2(ReadQueueDepth);

  typedef logic [QueuePtrW-1:0] ptr_t;
  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [TagCountW-1:0] tag_count_t;

  // the limit as the walkers see it, one cycle late
  tag_count_t tag_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_limit_q <= tag_count_t'(EngineReadTags);
    end else begin
      tag_limit_q <= tag_count_t'(regs_fetch_tag_limit_i);
    end
  end

  // progress of a visible entry never goes back, and the outputs lag the
  // pointers by one cycle at most
  logic [QueueDepth-1:0] entry_visible;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic visible_q;
    read_err_t err_q;

    assign entry_visible[entry] = ({1'b0, entry_t'(entry_t'(entry) - seq_head_ptr_i[QueueIdxW-1:0])}
                                   < ptr_t'(seq_tail_ptr_i - seq_head_ptr_i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        visible_q <= 1'b0;
        err_q <= '0;
      end else begin
        visible_q <= entry_visible[entry];
        err_q <= fetch_seq_read_err_o[entry];
      end
    end

    src_done_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_visible[entry] && fetch_seq_src_done_o[entry]
      |=> !entry_visible[entry] || fetch_seq_src_done_o[entry]);

    read_err_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_visible[entry] && fetch_seq_src_done_o[entry]
      |=> !entry_visible[entry] || (fetch_seq_read_err_o[entry] == err_q));

    src_done_visible :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_seq_src_done_o[entry] |-> entry_visible[entry] || visible_q);

    // the walkers read the registered decode while the entry stays visible
    logic [NumPorts-1:0] work;
    logic [NumPorts-1:0] work_q;

    for (genvar port = 0; port < NumPorts; port++) begin : g_work
      assign work[port] = entry_work[port][entry];
      assign work_q[port] = entry_work_q[port][entry];
    end

    decode_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible_q && entry_visible[entry]
      |-> (work_q == work) && (entry_class_q[entry] == entry_class[entry]));
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic [VaultReadTags-1:0] tag_busy_q;
    beat_idx_t [VaultReadTags-1:0] tag_beats_q;
    entry_t [VaultReadTags-1:0] tag_entry_q;
    tag_count_t tags_out;
    logic ar_fire;
    logic r_fire;
    logic alloc_fire;
    logic alloc_read;
    engine_tag_t r_tag;
    entry_t alloc_entry;

    // reads in allocation order, to name the entry of each ar
    entry_t [ReadQueueDepth-1:0] read_queue_q;
    logic [ReadQueuePtrW-1:0] read_push_ptr_q;
    logic [ReadQueuePtrW-1:0] read_pop_ptr_q;
    logic [ReadQueuePtrW:0] read_count_q;
    entry_t ar_entry;

    assign ar_fire = fetch_vp_ar_valid_o[port] && vp_fetch_ar_ready_i[port];
    assign r_fire = vp_fetch_r_valid_i[port] && fetch_vp_r_ready_o[port];
    assign r_tag = vp_fetch_r_i[port].tag;
    assign alloc_fire = fetch_opbuf_alloc_valid_o[port] && opbuf_fetch_alloc_ready_i[port];
    assign alloc_entry = entry_t'(fetch_opbuf_alloc_o[port].cmd);
    assign alloc_read = alloc_fire && (fetch_opbuf_alloc_o[port].operand != OperandD)
                        && seq_cmd_table_i[alloc_entry].run;
    assign ar_entry = read_queue_q[read_pop_ptr_q];

    always_comb begin
      tags_out = '0;
      for (int tag = 0; tag < VaultReadTags; tag++) begin
        tags_out += tag_count_t'(tag_busy_q[tag]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_busy_q <= '0;
        tag_beats_q <= '0;
        tag_entry_q <= '0;
        read_queue_q <= '0;
        read_push_ptr_q <= '0;
        read_pop_ptr_q <= '0;
        read_count_q <= '0;
      end else begin
        if (ar_fire) begin
          tag_busy_q[fetch_vp_ar_o[port].tag] <= 1'b1;
          tag_beats_q[fetch_vp_ar_o[port].tag] <= '0;
          tag_entry_q[fetch_vp_ar_o[port].tag] <= ar_entry;
        end
        if (r_fire) begin
          tag_beats_q[r_tag] <= tag_beats_q[r_tag] + 1'b1;
          if (vp_fetch_r_i[port].last) begin
            tag_busy_q[r_tag] <= 1'b0;
          end
        end
        if (alloc_read) begin
          read_queue_q[read_push_ptr_q] <= alloc_entry;
          read_push_ptr_q <= read_push_ptr_q + 1'b1;
        end
        if (ar_fire) begin
          read_pop_ptr_q <= read_pop_ptr_q + 1'b1;
        end
        read_count_q <= read_count_q + (ReadQueuePtrW + 1)'(alloc_read)
                      - (ReadQueuePtrW + 1)'(ar_fire);
      end
    end

    // handshakes
    ar_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_vp_ar_valid_o[port] && !vp_fetch_ar_ready_i[port]
      |=> fetch_vp_ar_valid_o[port] && $stable(fetch_vp_ar_o[port]));

    alloc_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_alloc_valid_o[port] && !opbuf_fetch_alloc_ready_i[port]
      |=> fetch_opbuf_alloc_valid_o[port] && $stable(fetch_opbuf_alloc_o[port]));

    fill_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_fill_valid_o[port] && !opbuf_fetch_fill_ready_i[port]
      |=> fetch_opbuf_fill_valid_o[port] && $stable(fetch_opbuf_fill_o[port]));

    // engine tags
    ar_tag_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> !tag_busy_q[fetch_vp_ar_o[port].tag]);

    tag_claim_below_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walker_tag_claim[port] |-> (walker_tags_held[port] < tag_limit_q));

    tags_out_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tags_out <= walker_tags_held[port]);

    tags_held_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walker_tags_held[port] <= tag_count_t'(VaultReadTags));

    // read data
    r_tag_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> tag_busy_q[r_tag]);

    r_last_on_eighth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> (vp_fetch_r_i[port].last == (tag_beats_q[r_tag] == beat_idx_t'(BeatsPerSector - 1))));

    // source waits and source completion
    read_queue_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> (read_count_q != '0));

    read_queue_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_count_q <= (ReadQueuePtrW + 1)'(ReadQueueDepth - 1));

    ar_no_src_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> !seq_src_wait_i[ar_entry]);

    alloc_no_src_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_alloc_valid_o[port] && (fetch_opbuf_alloc_o[port].operand != OperandD)
      |-> !seq_src_wait_i[alloc_entry]);

    // a sector that a live producer writes is never read from the vault
    logic ar_producer_writes;

    always_comb begin
      ar_producer_writes = 1'b0;
      for (int source = 0; source < 2; source++) begin
        src_producer_t producer;
        sector_addr_t first;
        sector_addr_t offset;
        producer = seq_src_producer_i[ar_entry][source];
        first = seq_cmd_table_i[producer.entry[$clog2(QueueDepth)-1:0]].dst;
        offset = fetch_vp_ar_o[port].sector - first;
        ar_producer_writes |= producer.valid
            && ({1'b0, offset} < (SectorAddrW + 1)'(
                seq_cmd_table_i[producer.entry[$clog2(QueueDepth)-1:0]].num_sectors));
      end
    end

    ar_not_produced :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> !ar_producer_writes);

    // links come only from the sole producer of their source, a linked source b belongs to a
    // lane operation with a vector b, and a lane operation's source a link asks for a result
    // slot while a copy's and every source b link do not
    link_from_producer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_link_valid_o[port]
      |-> ((fetch_opbuf_link_o[port].operand == OperandA)
           && (fetch_opbuf_link_o[port].producer
               == seq_src_producer_i[entry_t'(fetch_opbuf_link_o[port].cmd)][0].entry))
          || ((fetch_opbuf_link_o[port].operand == OperandB)
              && (fetch_opbuf_link_o[port].producer
                  == seq_src_producer_i[entry_t'(fetch_opbuf_link_o[port].cmd)][1].entry)
              && op_reads_b_vector(
                  seq_cmd_table_i[entry_t'(fetch_opbuf_link_o[port].cmd)].opcode,
                  seq_cmd_table_i[entry_t'(fetch_opbuf_link_o[port].cmd)].b_scalar
              )));

    link_result_of_lane_op :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_link_valid_o[port]
      |-> (fetch_opbuf_link_o[port].result
           == (op_is_lane(seq_cmd_table_i[entry_t'(fetch_opbuf_link_o[port].cmd)].opcode)
               && (fetch_opbuf_link_o[port].operand == OperandA)))
          && (op_is_lane(seq_cmd_table_i[entry_t'(fetch_opbuf_link_o[port].cmd)].opcode)
              || (seq_cmd_table_i[entry_t'(fetch_opbuf_link_o[port].cmd)].opcode == OpCopy)));

    // the walker allocates nothing while its link is answered, so a result slot never meets an
    // allocation in the bank
    link_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_link_valid_o[port] |-> !fetch_opbuf_alloc_valid_o[port]);

    alloc_not_src_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_alloc_valid_o[port] |-> !fetch_seq_src_done_o[alloc_entry]);

    logic read_done_early;

    always_comb begin
      read_done_early = 1'b0;
      for (int tag = 0; tag < VaultReadTags; tag++) begin
        read_done_early |= tag_busy_q[tag] && fetch_seq_src_done_o[tag_entry_q[tag]];
      end
    end

    read_not_src_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !read_done_early);

    // slots
    alloc_operand :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_alloc_valid_o[port] |-> (fetch_opbuf_alloc_o[port].operand != OperandNone));

    fill_last_on_eighth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_fill_valid_o[port]
      |-> (fetch_opbuf_fill_o[port].last
           == (fetch_opbuf_fill_o[port].beat == beat_idx_t'(BeatsPerSector - 1))));

    // one reserve holder at a time
    reserve_single :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_opbuf_alloc_valid_o[port] && fetch_opbuf_alloc_o[port].use_reserve
      |-> (fetch_opbuf_alloc_o[port].cmd
           == fetch_opbuf_alloc_o[(port+1)%NumPorts].cmd)
          || !(fetch_opbuf_alloc_valid_o[(port+1)%NumPorts]
               && fetch_opbuf_alloc_o[(port+1)%NumPorts].use_reserve));
  end

endmodule

bind mpim_fetch mpim_fetch_checker #(
  .NumPorts      (NumPorts),
  .QueueDepth    (QueueDepth),
  .EngineReadTags(EngineReadTags)
) u_fetch_checker (.*);
