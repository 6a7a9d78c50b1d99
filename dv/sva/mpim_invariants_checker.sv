module mpim_invariants_checker
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = DefNumPorts,
    parameter int unsigned QueueDepth = DefQueueDepth,
    parameter int unsigned ServiceBound = 4,
    parameter int unsigned RetireBound = 40,
    parameter int unsigned DeliverBound = 3,
    localparam int unsigned IdxW = $clog2(QueueDepth),
    localparam int unsigned PtrW = IdxW + 1,
    localparam int unsigned EpochW = PtrW + 1,
    localparam int unsigned NumIds = 1 << VaultIdW,
    localparam int unsigned EngineTags = 1 << EngineTagW,
    localparam int unsigned OutstandingW = VaultIdW + 1,
    localparam int unsigned PendingDepth = 8,
    localparam int unsigned RequestDepth = 4,
    localparam int unsigned RequestCountW = 3,
    localparam int unsigned RecordTags = 1 << RecordTagW
) (
    input logic clk_i,
    input logic rst_ni,

    // sequencer boundary
    input logic                         host_seq_desc_valid,
    input descriptor_t                  host_seq_desc,
    input logic                         seq_host_desc_ready,
    input logic                         regs_seq_halt_clear,
    input logic                         seq_regs_halted,
    input logic        [          31:0] seq_regs_ring_producer,
    input logic        [          31:0] regs_seq_ring_consumer,
    input logic        [           4:0] regs_seq_ring_size_log2,
    input cmd_info_t   [QueueDepth-1:0] seq_cmd_table,
    input cmd_ptr_t                     seq_head_ptr,
    input cmd_ptr_t                     seq_tail_ptr,
    input cmd_ptr_t                     seq_release_ptr,
    input logic        [QueueDepth-1:0] seq_src_wait,
    input logic        [QueueDepth-1:0] host_seq_wait,
    input cmd_ptr_t                     lanes_seq_done_ptr,
    input logic        [QueueDepth-1:0] seq_data_complete,
    input logic        [QueueDepth-1:0] fetch_seq_src_done,
    input read_err_t   [QueueDepth-1:0] fetch_seq_read_err,
    input logic        [QueueDepth-1:0] wb_seq_write_done,
    input logic        [  NumPorts-1:0] seq_vp_rec_valid,
    input record_req_t                  seq_vp_rec,
    input logic        [  NumPorts-1:0] vp_seq_rec_ready,
    input logic        [  NumPorts-1:0] vp_seq_rec_done_valid,
    input record_rsp_t [  NumPorts-1:0] vp_seq_rec_done,

    // vault port boundaries
    input logic          [NumPorts-1:0]                  fetch_vp_ar_valid,
    input engine_rreq_t  [NumPorts-1:0]                  fetch_vp_ar,
    input logic          [NumPorts-1:0]                  vp_fetch_ar_ready,
    input logic          [NumPorts-1:0]                  vp_fetch_r_valid,
    input engine_rdata_t [NumPorts-1:0]                  vp_fetch_r,
    input logic          [NumPorts-1:0]                  fetch_vp_r_ready,
    input logic          [NumPorts-1:0]                  host_vp_ar_valid,
    input piece_req_t    [NumPorts-1:0]                  host_vp_ar,
    input logic          [NumPorts-1:0]                  vp_host_ar_ready,
    input logic          [NumPorts-1:0]                  vp_host_r_valid,
    input piece_rdata_t  [NumPorts-1:0]                  vp_host_r,
    input logic          [NumPorts-1:0]                  host_vp_r_ready,
    input logic          [NumPorts-1:0][VaultIdW-1:0]    m_axi_arid,
    input logic          [NumPorts-1:0][   AddrW-1:0]    m_axi_araddr,
    input logic          [NumPorts-1:0][         7:0]    m_axi_arlen,
    input logic          [NumPorts-1:0][         2:0]    m_axi_arsize,
    input logic          [NumPorts-1:0][         1:0]    m_axi_arburst,
    input logic          [NumPorts-1:0]                  m_axi_arvalid,
    input logic          [NumPorts-1:0]                  m_axi_arready,
    input logic          [NumPorts-1:0][VaultIdW-1:0]    m_axi_rid,
    input logic          [NumPorts-1:0][VaultDataW-1:0]  m_axi_rdata,
    input logic          [NumPorts-1:0][         1:0]    m_axi_rresp,
    input logic          [NumPorts-1:0]                  m_axi_rlast,
    input logic          [NumPorts-1:0]                  m_axi_rvalid,
    input logic          [NumPorts-1:0]                  m_axi_rready
);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [31:0] timer_t;

  // queue view
  ptr_t head;
  ptr_t tail;
  ptr_t visible_count;
  ptr_t release_count;
  idx_t head_index;
  logic [QueueDepth-1:0] visible;
  logic [QueueDepth-1:0] released;
  logic [QueueDepth-1:0] run;
  logic [QueueDepth-1:0] has_sectors;

  assign head = seq_head_ptr[PtrW-1:0];
  assign tail = seq_tail_ptr[PtrW-1:0];
  assign head_index = head[IdxW-1:0];
  assign visible_count = tail - head;
  assign release_count = seq_release_ptr[PtrW-1:0] - head;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      ptr_t age;
      age = ptr_t'(idx_t'(idx_t'(entry) - head_index));
      visible[entry] = age < visible_count;
      released[entry] = visible[entry] && (age < release_count);
      run[entry] = seq_cmd_table[entry].run;
      has_sectors[entry] = seq_cmd_table[entry].len != '0;
    end
  end

  // descriptors and records
  logic desc_fire;
  logic record_fire;
  ptr_t desc_ptr_q;
  ptr_t record_ptr_q;
  idx_t desc_index;
  idx_t record_index;
  logic [SeqW-1:0] record_count_q;
  record_t record_data;
  logic [QueueDepth-1:0][SwTagW-1:0] sw_tag_q;
  ctx_t [QueueDepth-1:0] ctx_q;

  assign desc_fire = host_seq_desc_valid && seq_host_desc_ready;
  assign record_fire = (seq_vp_rec_valid & vp_seq_rec_ready) != '0;
  assign desc_index = desc_ptr_q[IdxW-1:0];
  assign record_index = record_ptr_q[IdxW-1:0];
  assign record_data = record_t'(seq_vp_rec.data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_ptr_q <= '0;
      record_ptr_q <= '0;
      record_count_q <= '0;
    end else begin
      if (desc_fire) begin
        desc_ptr_q <= desc_ptr_q + 1'b1;
      end
      if (record_fire) begin
        record_ptr_q <= record_ptr_q + 1'b1;
        record_count_q <= record_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (desc_fire && desc_index == idx_t'(entry)) begin
        sw_tag_q[entry] <= host_seq_desc.sw_tag;
        ctx_q[entry] <= host_seq_desc.ctx;
      end
    end
  end

  // halt-clear epochs, faults and write release per entry
  logic halt_clear;
  logic record_faulted;
  epoch_t epoch_q;
  epoch_t [QueueDepth-1:0] entry_epoch_q;
  logic [QueueDepth-1:0] error_seen_q;
  logic [QueueDepth-1:0] released_run_q;
  logic [QueueDepth-1:0] doomed_q;
  logic fault_epoch_valid_q;
  epoch_t fault_epoch_q;

  assign halt_clear = regs_seq_halt_clear && seq_regs_halted;
  assign record_faulted = record_fire && record_data.status[3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      entry_epoch_q <= '0;
      error_seen_q <= '0;
      released_run_q <= '0;
      doomed_q <= '0;
      fault_epoch_valid_q <= 1'b0;
      fault_epoch_q <= '0;
    end else begin
      if (halt_clear) begin
        epoch_q <= epoch_q + 1'b1;
      end
      for (int entry = 0; entry < QueueDepth; entry++) begin
        ptr_t record_age;
        record_age = ptr_t'(idx_t'(idx_t'(entry) - record_index));
        if (desc_fire && desc_index == idx_t'(entry)) begin
          entry_epoch_q[entry] <= epoch_q + epoch_t'(halt_clear);
          error_seen_q[entry] <= 1'b0;
          released_run_q[entry] <= 1'b0;
          doomed_q[entry] <= fault_epoch_valid_q && !halt_clear && (epoch_q == fault_epoch_q);
        end else begin
          if (visible[entry] && run[entry] && fetch_seq_read_err[entry].err) begin
            error_seen_q[entry] <= 1'b1;
          end
          if (released[entry] && run[entry]) begin
            released_run_q[entry] <= 1'b1;
          end
          if (record_faulted && (record_age != '0)
              && (record_age < ptr_t'(desc_ptr_q - record_ptr_q))
              && (entry_epoch_q[entry] == entry_epoch_q[record_index])) begin
            doomed_q[entry] <= 1'b1;
          end
        end
      end
      if (halt_clear) begin
        fault_epoch_valid_q <= 1'b0;
      end else if (record_faulted && (entry_epoch_q[record_index] == epoch_q)) begin
        fault_epoch_valid_q <= 1'b1;
        fault_epoch_q <= epoch_q;
      end
    end
  end

  // write release
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      released[entry] && run[entry] && has_sectors[entry]
      |-> fetch_seq_src_done[entry] && !fetch_seq_read_err[entry].err);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      released[entry] && run[entry] && has_sectors[entry] |-> !host_seq_wait[entry]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      visible[entry] && host_seq_wait[entry] |-> seq_src_wait[entry]);

    // nothing accepted after a fault and before the halt clear runs
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      doomed_q[entry] |-> !released_run_q[entry] && !(visible[entry] && run[entry]));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_count <= visible_count);

  // one record per descriptor, in acceptance order
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(seq_vp_rec_valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (seq_vp_rec_valid != '0) && !record_fire |=> $stable(seq_vp_rec_valid) && $stable(seq_vp_rec));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptr_t'(desc_ptr_q - record_ptr_q) <= ptr_t'(QueueDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_fire |-> desc_ptr_q != record_ptr_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) head == record_ptr_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptr_t'(tail - head) <= ptr_t'(desc_ptr_q - head));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire |-> record_data.seq == record_count_q
                    && record_data.sw_tag == sw_tag_q[record_index]
                    && record_data.ctx == ctx_q[record_index]
                    && seq_vp_rec.tag == record_data.seq[RecordTagW-1:0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire && doomed_q[record_index] |-> record_data.status == StatusCancelled);

  // a read error record names what the fetch reported
  read_err_t record_read_err;
  sector_addr_t error_base;

  assign record_read_err = fetch_seq_read_err[record_index];

  always_comb begin
    case (record_read_err.operand)
      OperandA: error_base = seq_cmd_table[record_index].src_a;
      OperandB: error_base = seq_cmd_table[record_index].src_b;
      default:  error_base = seq_cmd_table[record_index].dst;
    endcase
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire && record_data.status == StatusReadError
    |-> error_seen_q[record_index]
        && record_data.fault_operand == record_read_err.operand
        && record_read_err.operand != OperandNone
        && record_data.fault_addr
           == {sector_addr_t'(error_base + sector_addr_t'(record_read_err.sector)),
               SectorOffW'(0)});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire && error_seen_q[record_index]
    |-> record_data.status inside {StatusReadError, StatusCancelled});

  // progress of the oldest entry, checked only while its environment answers in time
  localparam int unsigned NumOwed = 7;

  logic [RecordTags-1:0] record_owed_q;
  logic [RecordTags-1:0] record_acked;
  logic head_visible;
  logic [NumOwed-1:0] owed;
  timer_t [NumOwed-1:0] owed_timer_q;
  timer_t retire_timer_q;
  logic slow_q;

  always_comb begin
    record_acked = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (vp_seq_rec_done_valid[port]) begin
        record_acked[vp_seq_rec_done[port].tag] = 1'b1;
      end
    end
  end

  assign head_visible = visible_count != '0;
  assign owed[0] = head_visible && !fetch_seq_src_done[head_index] && !host_seq_wait[head_index]
                && !seq_src_wait[head_index];
  assign owed[1] = head_visible && host_seq_wait[head_index];
  assign owed[2] = head_visible && run[head_index] && released[head_index]
                && !wb_seq_write_done[head_index];
  assign owed[3] = head_visible && (lanes_seq_done_ptr[PtrW-1:0] == head)
                && (fetch_seq_src_done[head_index] || !run[head_index]);
  assign owed[4] = (seq_vp_rec_valid != '0) && !record_fire;
  assign owed[5] = record_owed_q[seq_regs_ring_producer[RecordTagW-1:0]]
                && !record_acked[seq_regs_ring_producer[RecordTagW-1:0]];
  // a finished head whose record finds the ring full waits for software to consume a record
  assign owed[6] = head_visible && seq_data_complete[head_index]
                && ((record_count_q - regs_seq_ring_consumer)
                    >= (SeqW'(1) << regs_seq_ring_size_log2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_owed_q <= '0;
      owed_timer_q <= '0;
      retire_timer_q <= '0;
      slow_q <= 1'b0;
    end else begin
      record_owed_q <= (record_owed_q & ~record_acked)
                     | ({RecordTags{record_fire}} & (RecordTags'(1) << seq_vp_rec.tag));
      for (int index = 0; index < NumOwed; index++) begin
        owed_timer_q[index] <= (owed[index] && (index >= 4 || !record_fire))
                             ? owed_timer_q[index] + 1'b1 : '0;
      end
      if (record_fire || desc_ptr_q == head) begin
        retire_timer_q <= '0;
        slow_q <= 1'b0;
      end else begin
        retire_timer_q <= retire_timer_q + 1'b1;
        for (int index = 0; index < NumOwed; index++) begin
          if (owed[index] && owed_timer_q[index] >= timer_t'(ServiceBound)) begin
            slow_q <= 1'b1;
          end
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !slow_q |-> retire_timer_q < timer_t'(RetireBound));

  // every vault port
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic ar_fire;
    logic r_fire;
    logic engine_ar_fire;
    logic host_ar_fire;
    logic fetch_beat;
    logic host_beat;
    logic [VaultIdW-1:0] r_id;
    logic [NumIds-1:0] id_open_q;
    beat_idx_t [NumIds-1:0] id_beat_q;
    logic [OutstandingW-1:0] outstanding_q;
    logic [EngineTags-1:0] tag_open_q;
    beat_idx_t [EngineTags-1:0] tag_beat_q;
    host_piece_t [NumIds/2-1:0] host_piece_q;

    assign ar_fire = m_axi_arvalid[port] && m_axi_arready[port];
    assign r_fire = m_axi_rvalid[port] && m_axi_rready[port];
    assign engine_ar_fire = fetch_vp_ar_valid[port] && vp_fetch_ar_ready[port];
    assign host_ar_fire = host_vp_ar_valid[port] && vp_host_ar_ready[port];
    assign fetch_beat = vp_fetch_r_valid[port] && fetch_vp_r_ready[port];
    assign host_beat = vp_host_r_valid[port] && host_vp_r_ready[port];
    assign r_id = m_axi_rid[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        id_open_q <= '0;
        id_beat_q <= '0;
        outstanding_q <= '0;
        tag_open_q <= '0;
        tag_beat_q <= '0;
      end else begin
        if (r_fire) begin
          id_beat_q[r_id] <= id_beat_q[r_id] + 1'b1;
          if (m_axi_rlast[port]) begin
            id_open_q[r_id] <= 1'b0;
          end
        end
        if (ar_fire) begin
          id_open_q[m_axi_arid[port]] <= 1'b1;
          id_beat_q[m_axi_arid[port]] <= '0;
        end
        outstanding_q <= outstanding_q + OutstandingW'(ar_fire)
                       - OutstandingW'(r_fire && m_axi_rlast[port]);
        if (fetch_beat) begin
          tag_beat_q[vp_fetch_r[port].tag] <= tag_beat_q[vp_fetch_r[port].tag] + 1'b1;
          if (vp_fetch_r[port].last) begin
            tag_open_q[vp_fetch_r[port].tag] <= 1'b0;
          end
        end
        if (engine_ar_fire) begin
          tag_open_q[fetch_vp_ar[port].tag] <= 1'b1;
          tag_beat_q[fetch_vp_ar[port].tag] <= '0;
        end
      end
    end

    // requests taken from the fetch and the host port, in order, until the vault takes them
    logic engine_ar_sent;
    logic host_ar_sent;
    engine_rreq_t [RequestDepth-1:0] engine_request_q;
    host_piece_t [RequestDepth-1:0] host_request_q;
    logic [RequestCountW-1:0] engine_request_count_q;
    logic [RequestCountW-1:0] host_request_count_q;
    engine_rreq_t engine_expect;
    host_piece_t host_expect_piece;

    assign engine_ar_sent = ar_fire && m_axi_arid[port][VaultIdW-1] == VaultIdEngine;
    assign host_ar_sent = ar_fire && m_axi_arid[port][VaultIdW-1] == VaultIdHost;
    assign engine_expect = (engine_request_count_q == '0) ? fetch_vp_ar[port]
                                                          : engine_request_q[0];
    assign host_expect_piece = (host_request_count_q == '0) ? host_vp_ar[port].piece
                                                            : host_request_q[0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        engine_request_q <= '0;
        host_request_q <= '0;
        engine_request_count_q <= '0;
        host_request_count_q <= '0;
      end else begin
        if (engine_ar_sent) begin
          for (int slot = 0; slot < RequestDepth - 1; slot++) begin
            engine_request_q[slot] <= engine_request_q[slot+1];
          end
        end
        if (engine_ar_fire) begin
          engine_request_q[engine_request_count_q - RequestCountW'(engine_ar_sent)]
            <= fetch_vp_ar[port];
        end
        engine_request_count_q <= engine_request_count_q + RequestCountW'(engine_ar_fire)
                                - RequestCountW'(engine_ar_sent);
        if (host_ar_sent) begin
          for (int slot = 0; slot < RequestDepth - 1; slot++) begin
            host_request_q[slot] <= host_request_q[slot+1];
          end
        end
        if (host_ar_fire) begin
          host_request_q[host_request_count_q - RequestCountW'(host_ar_sent)]
            <= host_vp_ar[port].piece;
        end
        host_request_count_q <= host_request_count_q + RequestCountW'(host_ar_fire)
                              - RequestCountW'(host_ar_sent);
      end
    end

    always_ff @(posedge clk_i) begin
      if (host_ar_sent) begin
        host_piece_q[m_axi_arid[port][VaultIdW-2:0]] <= host_expect_piece;
      end
    end

    // engine beats the vault sent and the fetch has not taken, oldest first
    logic [PendingDepth-1:0] pending_valid_q;
    engine_rdata_t [PendingDepth-1:0] pending_q;
    logic [PendingDepth-1:0] pending_match;
    logic [PendingDepth-1:0] pending_first;
    engine_rdata_t expected;
    logic [1:0] deliver_timer_q;

    always_comb begin
      pending_match = '0;
      for (int slot = 0; slot < PendingDepth; slot++) begin
        pending_match[slot] = pending_valid_q[slot] && pending_q[slot].tag == vp_fetch_r[port].tag;
      end
      pending_first = pending_match & (~pending_match + 1'b1);
      expected = '0;
      for (int slot = 0; slot < PendingDepth; slot++) begin
        if (pending_first[slot]) begin
          expected = pending_q[slot];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_valid_q <= '0;
        pending_q <= '0;
        deliver_timer_q <= '0;
      end else begin
        logic [PendingDepth-1:0] keep_valid;
        engine_rdata_t [PendingDepth-1:0] keep;
        int unsigned kept;
        keep_valid = '0;
        keep = '0;
        kept = 0;
        for (int slot = 0; slot < PendingDepth; slot++) begin
          if (pending_valid_q[slot] && !(fetch_beat && pending_first[slot])) begin
            keep_valid[kept] = 1'b1;
            keep[kept] = pending_q[slot];
            kept++;
          end
        end
        if (r_fire && r_id[VaultIdW-1] == VaultIdEngine && kept < PendingDepth) begin
          keep_valid[kept] = 1'b1;
          keep[kept].tag = r_id[EngineTagW-1:0];
          keep[kept].data = m_axi_rdata[port];
          keep[kept].err = m_axi_rresp[port][1];
          keep[kept].last = m_axi_rlast[port];
        end
        pending_valid_q <= keep_valid;
        pending_q <= keep;
        deliver_timer_q <= (pending_valid_q != '0 && fetch_vp_r_ready[port] && !fetch_beat)
                         ? deliver_timer_q + 1'b1 : '0;
      end
    end

    // host beats pass through in the cycle in which the vault gives them
    piece_rdata_t host_arrive;
    logic host_arrive_fire;

    assign host_arrive_fire = r_fire && r_id[VaultIdW-1] == VaultIdHost;

    always_comb begin
      host_arrive.piece = host_piece_q[r_id[VaultIdW-2:0]];
      host_arrive.beat = id_beat_q[r_id];
      host_arrive.data = m_axi_rdata[port];
      host_arrive.err = m_axi_rresp[port][1];
      host_arrive.last = m_axi_rlast[port];
    end

    // vault ar: at most 32 reads, an id reused only after its last beat, held until taken
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= OutstandingW'(VaultReadTags));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> !id_open_q[m_axi_arid[port]]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid[port] && !m_axi_arready[port]
      |=> m_axi_arvalid[port] && $stable(m_axi_arid[port]) && $stable(m_axi_araddr[port])
          && $stable(m_axi_arlen[port]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      engine_ar_sent |-> (engine_request_count_q != '0 || engine_ar_fire)
                         && m_axi_arid[port] == {VaultIdEngine, engine_expect.tag}
                         && m_axi_arlen[port] == 8'(BeatsPerSector - 1)
                         && m_axi_araddr[port] == {engine_expect.sector, SectorOffW'(0)}
                         && m_axi_arburst[port] == AxiBurstIncr
                         && m_axi_arsize[port] == VaultAxiSize);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_ar_sent |-> host_request_count_q != '0 || host_ar_fire);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      engine_request_count_q <= RequestCountW'(RequestDepth)
      && host_request_count_q <= RequestCountW'(RequestDepth));

    // engine beats: only for open tags, eight in order, the vault's data, in time
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_beat |-> tag_open_q[vp_fetch_r[port].tag]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_beat |-> vp_fetch_r[port].last
                     == (tag_beat_q[vp_fetch_r[port].tag] == beat_idx_t'(BeatsPerSector - 1)));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_beat |-> pending_first != '0 && vp_fetch_r[port] == expected);
    assert property (@(posedge clk_i) disable iff (!rst_ni) deliver_timer_q < 2'(DeliverBound));

    // host beats: the vault's, in order, never an engine beat
    assert property (@(posedge clk_i) disable iff (!rst_ni) host_beat == host_arrive_fire);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_beat |-> vp_host_r[port] == host_arrive);
  end

endmodule

bind mpim_top mpim_invariants_checker #(
    .NumPorts  (NumPorts),
    .QueueDepth(QueueDepth)
) u_mpim_invariants_checker (
    .*
);
