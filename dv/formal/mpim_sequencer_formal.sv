module mpim_sequencer_formal
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned ServiceBound = 4,
    parameter int unsigned RetireBound = 40,
    localparam int unsigned IdxW = $clog2(QueueDepth),
    localparam int unsigned PtrW = IdxW + 1,
    localparam int unsigned EpochW = PtrW + 1,
    localparam int unsigned CountW = 8,
    localparam int unsigned TimerW = 8,
    localparam int unsigned RecordTags = 1 << RecordTagW,
    localparam int unsigned TagW = 4,
    localparam int unsigned NarrowW = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        host_seq_desc_valid_i,
    input opcode_e                     desc_opcode_i,
    input etype_e                      desc_etype_i,
    input cond_e                       desc_cond_i,
    input logic                        desc_b_scalar_i,
    input ctx_t                        desc_ctx_i,
    input logic        [   TagW-1:0]   desc_sw_tag_i,
    input logic        [ NarrowW-1:0]  desc_length_i,
    input logic        [ NarrowW-1:0]  desc_src_a_i,
    input logic        [ NarrowW-1:0]  desc_src_b_i,
    input logic        [ NarrowW-1:0]  desc_dst_i,
    input logic                        region_read_i,
    input logic                        region_write_i,
    input logic        [   NumCtx-1:0] region_ctx_mask_i,
    input logic        [   NumCtx-1:0] regs_seq_ctx_enable_i,
    input logic        [ NarrowW-1:0]  ring_base_i,
    input logic        [          4:0] regs_seq_ring_size_log2_i,
    input logic                        regs_seq_halt_clear_i,

    input logic       [QueueDepth-1:0] fetch_seq_src_done_i,
    input read_err_t  [QueueDepth-1:0] fetch_seq_read_err_i,
    input logic       [QueueDepth-1:0] wb_seq_write_done_i,
    input write_err_t [QueueDepth-1:0] wb_seq_write_err_i,
    input logic                        lanes_seq_flags_valid_i,
    input cmd_idx_t                    lanes_seq_flags_cmd_i,
    input fp_flags_t                   lanes_seq_flags_i,

    input logic        [NumPorts-1:0] vp_seq_rec_ready_i,
    input logic        [NumPorts-1:0] vp_seq_rec_done_valid_i,
    input record_rsp_t [NumPorts-1:0] vp_seq_rec_done_i,

    input cmd_ptr_t                  lanes_seq_done_ptr_i,
    input logic     [QueueDepth-1:0] host_seq_wait_i
);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [TimerW-1:0] timer_t;

  // unit under proof, with software taking every record at once
  logic seq_host_desc_ready;
  logic [31:0] seq_regs_ring_producer;
  logic seq_regs_halted;
  cmd_info_t [QueueDepth-1:0] seq_cmd_table;
  cmd_ptr_t seq_head_ptr;
  cmd_ptr_t seq_tail_ptr;
  cmd_ptr_t seq_release_ptr;
  logic [QueueDepth-1:0] seq_data_complete;
  logic [NumPorts-1:0] seq_vp_rec_valid;
  record_req_t seq_vp_rec;
  logic [QueueDepth-1:0] seq_src_wait;
  logic seq_opbuf_flush_valid;
  cmd_idx_t seq_opbuf_flush_cmd;
  region_t [NumRegions-1:0] regions;

  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_regs_busy;
  logic seq_regs_unchecked;
  logic [CmdPtrW-1:0] seq_regs_free_entries;
  logic seq_regs_ring_wait;
  logic seq_regs_record_posted;
  logic seq_regs_fault_taken;
  logic seq_regs_cancelled;
  logic seq_regs_write_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // fields are narrowed because the sequencer only moves them. Addresses and lengths keep
  // enough bits for every status and fault sector.
  descriptor_t host_seq_desc_i;
  sector_addr_t regs_seq_ring_base_i;

  always_comb begin
    host_seq_desc_i = '0;
    host_seq_desc_i.opcode = desc_opcode_i;
    host_seq_desc_i.etype = desc_etype_i;
    host_seq_desc_i.cond = desc_cond_i;
    host_seq_desc_i.b_scalar = desc_b_scalar_i;
    host_seq_desc_i.ctx = desc_ctx_i;
    host_seq_desc_i.sw_tag = SwTagW'(desc_sw_tag_i);
    host_seq_desc_i.length = 32'(desc_length_i);
    host_seq_desc_i.src_a_addr = 64'(desc_src_a_i);
    host_seq_desc_i.src_b_addr = 64'(desc_src_b_i);
    host_seq_desc_i.dst_addr = 64'(desc_dst_i);
    regs_seq_ring_base_i = sector_addr_t'(ring_base_i);
  end

  // one region over the whole space with free permissions keeps the region check small
  always_comb begin
    regions = '0;
    regions[0].valid = 1'b1;
    regions[0].read = region_read_i;
    regions[0].write = region_write_i;
    regions[0].ctx_mask = region_ctx_mask_i;
    regions[0].base = '0;
    regions[0].limit = '1;
  end

  mpim_sequencer #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth)
  ) u_sequencer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .host_seq_desc_valid_i(host_seq_desc_valid_i),
      .host_seq_desc_i(host_seq_desc_i),
      .seq_host_desc_ready_o(seq_host_desc_ready),
      .host_seq_desc_open_i(host_seq_desc_valid_i),
      .regs_seq_regions_i(regions),
      .regs_seq_ctx_enable_i(regs_seq_ctx_enable_i),
      .regs_seq_ring_base_i(regs_seq_ring_base_i),
      .regs_seq_ring_size_log2_i(regs_seq_ring_size_log2_i),
      .regs_seq_ring_consumer_i(seq_regs_ring_producer),
      .regs_seq_halt_clear_i(regs_seq_halt_clear_i),
      .seq_regs_ring_producer_o(seq_regs_ring_producer),
      .seq_regs_halted_o(seq_regs_halted),
      .seq_regs_busy_o(seq_regs_busy),
      .seq_regs_unchecked_o(seq_regs_unchecked),
      .seq_regs_free_entries_o(seq_regs_free_entries),
      .seq_regs_ring_wait_o(seq_regs_ring_wait),
      .seq_regs_record_posted_o(seq_regs_record_posted),
      .seq_regs_fault_taken_o(seq_regs_fault_taken),
      .seq_regs_cancelled_o(seq_regs_cancelled),
      .seq_regs_write_error_o(seq_regs_write_error),
      .seq_cmd_table_o(seq_cmd_table),
      .seq_head_ptr_o(seq_head_ptr),
      .seq_tail_ptr_o(seq_tail_ptr),
      .seq_release_ptr_o(seq_release_ptr),
      .seq_data_complete_o(seq_data_complete),
      .fetch_seq_src_done_i(fetch_seq_src_done_i),
      .fetch_seq_read_err_i(fetch_seq_read_err_i),
      .wb_seq_write_done_i(wb_seq_write_done_i),
      .wb_seq_write_err_i(wb_seq_write_err_i),
      .wb_seq_read_busy_i('0),
      .lanes_seq_flags_valid_i(lanes_seq_flags_valid_i),
      .lanes_seq_flags_cmd_i(lanes_seq_flags_cmd_i),
      .lanes_seq_flags_i(lanes_seq_flags_i),
      .seq_vp_rec_valid_o(seq_vp_rec_valid),
      .seq_vp_rec_o(seq_vp_rec),
      .vp_seq_rec_ready_i(vp_seq_rec_ready_i),
      .vp_seq_rec_done_valid_i(vp_seq_rec_done_valid_i),
      .vp_seq_rec_done_i(vp_seq_rec_done_i),
      .seq_src_wait_o(seq_src_wait),
      .seq_opbuf_flush_valid_o(seq_opbuf_flush_valid),
      .seq_opbuf_flush_cmd_o(seq_opbuf_flush_cmd),
      .lanes_seq_done_ptr_i(lanes_seq_done_ptr_i),
      .host_seq_wait_i(host_seq_wait_i)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // queue view from the ports
  ptr_t head;
  ptr_t tail;
  ptr_t release_ptr;
  ptr_t lanes_ptr;
  idx_t head_index;
  ptr_t visible_count;
  ptr_t release_count;
  logic [QueueDepth-1:0] visible;
  logic [QueueDepth-1:0] released;
  logic [QueueDepth-1:0] run;
  logic [QueueDepth-1:0] has_sectors;
  ptr_t [QueueDepth-1:0] age;

  assign head = seq_head_ptr[PtrW-1:0];
  assign tail = seq_tail_ptr[PtrW-1:0];
  assign release_ptr = seq_release_ptr[PtrW-1:0];
  assign lanes_ptr = lanes_seq_done_ptr_i[PtrW-1:0];
  assign head_index = head[IdxW-1:0];
  assign visible_count = tail - head;
  assign release_count = release_ptr - head;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      age[entry] = ptr_t'(idx_t'(idx_t'(entry) - head_index));
      visible[entry] = age[entry] < visible_count;
      released[entry] = visible[entry] && (age[entry] < release_count);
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
  logic [CountW-1:0] record_count_q;
  record_t record_data;

  assign desc_fire = host_seq_desc_valid_i && seq_host_desc_ready;
  assign record_fire = (seq_vp_rec_valid & vp_seq_rec_ready_i) != '0;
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

  // descriptor fields kept per entry
  logic [QueueDepth-1:0][SwTagW-1:0] sw_tag_q;
  ctx_t [QueueDepth-1:0] ctx_q;

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (desc_fire && desc_index == idx_t'(entry)) begin
        sw_tag_q[entry] <= host_seq_desc_i.sw_tag;
        ctx_q[entry] <= host_seq_desc_i.ctx;
      end
    end
  end

  // halt-clear epochs, taken at the descriptor handshake
  logic halt_clear;
  epoch_t epoch_q;
  epoch_t [QueueDepth-1:0] entry_epoch_q;

  assign halt_clear = regs_seq_halt_clear_i && seq_regs_halted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      entry_epoch_q <= '0;
    end else begin
      if (halt_clear) begin
        epoch_q <= epoch_q + 1'b1;
      end
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (desc_fire && desc_index == idx_t'(entry)) begin
          entry_epoch_q[entry] <= epoch_q + epoch_t'(halt_clear);
        end
      end
    end
  end

  // read errors and write release seen per entry
  logic [QueueDepth-1:0] error_seen_q;
  logic [QueueDepth-1:0] released_run_q;
  logic [QueueDepth-1:0] doomed_q;
  logic fault_epoch_valid_q;
  epoch_t fault_epoch_q;
  logic record_faulted;
  ptr_t [QueueDepth-1:0] record_age;

  assign record_faulted = record_fire && record_data.status[3];

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      record_age[entry] = ptr_t'(idx_t'(idx_t'(entry) - record_index));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_seen_q <= '0;
      released_run_q <= '0;
      doomed_q <= '0;
      fault_epoch_valid_q <= 1'b0;
      fault_epoch_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (desc_fire && desc_index == idx_t'(entry)) begin
          error_seen_q[entry] <= 1'b0;
          released_run_q[entry] <= 1'b0;
          doomed_q[entry] <= fault_epoch_valid_q && !halt_clear && (epoch_q == fault_epoch_q);
        end else begin
          if (visible[entry] && run[entry] && fetch_seq_read_err_i[entry].err) begin
            error_seen_q[entry] <= 1'b1;
          end
          if (released[entry] && run[entry]) begin
            released_run_q[entry] <= 1'b1;
          end
          // every younger command accepted before the next halt clear is cancelled
          if (record_faulted && (record_age[entry] != '0)
              && (record_age[entry] < ptr_t'(desc_ptr_q - record_ptr_q))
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

  // entries that the write release has reached
  logic [QueueDepth-1:0] released_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_seen_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (desc_fire && desc_index == idx_t'(entry)) begin
          released_seen_q[entry] <= 1'b0;
        end else if (released[entry]) begin
          released_seen_q[entry] <= 1'b1;
        end
      end
    end
  end

  // progress bits of a visible entry only move one way, and a read error is reported no
  // later than the entry's last read
  logic [QueueDepth-1:0] visible_q;
  logic [QueueDepth-1:0] src_done_q;
  read_err_t [QueueDepth-1:0] read_err_q;
  logic [QueueDepth-1:0] host_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visible_q <= '0;
      src_done_q <= '0;
      read_err_q <= '0;
      host_wait_q <= '0;
    end else begin
      visible_q <= visible;
      src_done_q <= fetch_seq_src_done_i;
      read_err_q <= fetch_seq_read_err_i;
      host_wait_q <= host_seq_wait_i;
    end
  end

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry_env
    always_comb begin
      if (rst_ni && visible_q[entry] && visible[entry]) begin
        assume (!src_done_q[entry] || fetch_seq_src_done_i[entry]);
        assume (!read_err_q[entry].err || fetch_seq_read_err_i[entry].err);
        assume (!src_done_q[entry] || (fetch_seq_read_err_i[entry] == read_err_q[entry]));
        assume (host_wait_q[entry] || !host_seq_wait_i[entry]);
      end
      // errors only on sectors that the command reads or writes, writes only once released
      if (rst_ni && visible[entry] && fetch_seq_read_err_i[entry].err) begin
        assume (has_sectors[entry]);
        assume (fetch_seq_read_err_i[entry].sector < seq_cmd_table[entry].num_sectors);
        assume ((fetch_seq_read_err_i[entry].operand == OperandA
                 && op_reads_a(seq_cmd_table[entry].opcode))
                || (fetch_seq_read_err_i[entry].operand == OperandB
                    && op_reads_b_vector(seq_cmd_table[entry].opcode,
                                         seq_cmd_table[entry].b_scalar)));
      end
      if (rst_ni && visible[entry] && run[entry] && has_sectors[entry]) begin
        assume (!wb_seq_write_done_i[entry] || released_seen_q[entry]);
        assume (!wb_seq_write_err_i[entry].err || released_seen_q[entry]);
      end
    end
  end

  // the registers hold a halt clear until the accept pipeline is empty
  always_comb begin
    if (rst_ni) begin
      assume (!regs_seq_halt_clear_i || (!seq_regs_unchecked && !host_seq_desc_valid_i));
    end
  end

  // no halt clear, to check cancellation on its own
`ifdef MPIM_FORMAL_NO_HALT_CLEAR
  always_comb begin
    assume (!regs_seq_halt_clear_i);
  end
`endif

  // lanes pointer stays between head and tail and never moves back
  ptr_t lanes_count_q;
  logic record_fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_count_q <= '0;
      record_fire_q <= 1'b0;
    end else begin
      lanes_count_q <= ptr_t'(lanes_ptr - head);
      record_fire_q <= record_fire;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (lanes_seq_done_ptr_i[CmdPtrW-1:PtrW] == '0);
      assume (ptr_t'(lanes_ptr - head) <= visible_count);
      assume ((ptr_t'(lanes_ptr - head) + ptr_t'(record_fire_q)) >= lanes_count_q
              || lanes_count_q == '0);
    end
  end

  // record acknowledgements only for records on their way, one port each
  logic [RecordTags-1:0] record_owed_q;
  logic [RecordTags-1:0] record_acked;

  always_comb begin
    record_acked = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (vp_seq_rec_done_valid_i[port]) begin
        record_acked[vp_seq_rec_done_i[port].tag] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_owed_q <= '0;
    end else begin
      record_owed_q <= (record_owed_q & ~record_acked)
                     | ({RecordTags{record_fire}} & (RecordTags'(1) << seq_vp_rec.tag));
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_ack_env
    always_comb begin
      if (rst_ni && vp_seq_rec_done_valid_i[port]) begin
        assume (record_owed_q[vp_seq_rec_done_i[port].tag]);
        for (int other = 0; other < port; other++) begin
          assume (!vp_seq_rec_done_valid_i[other]
                  || vp_seq_rec_done_i[other].tag != vp_seq_rec_done_i[port].tag);
        end
      end
    end
  end

  // the ring size is set before the engine runs
  logic [4:0] ring_size_log2_q;

  always_ff @(posedge clk_i) begin
    ring_size_log2_q <= regs_seq_ring_size_log2_i;
  end

  always_comb begin
    assume (regs_seq_ring_size_log2_i <= 5'd16);
    if (!init_q) begin
      assume (regs_seq_ring_size_log2_i == ring_size_log2_q);
    end
  end

  // record handshake holds
  logic [NumPorts-1:0] record_valid_q;
  record_req_t record_req_q;
  logic record_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= '0;
      record_req_q <= '0;
      record_stall_q <= 1'b0;
    end else begin
      record_valid_q <= seq_vp_rec_valid;
      record_req_q <= seq_vp_rec;
      record_stall_q <= (seq_vp_rec_valid != '0) && !record_fire;
    end
  end

  // high bits of the sequence number follow the low count
  logic [SeqW-CountW-1:0] seq_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_high_q <= '0;
    end else if (record_fire && record_count_q == '1) begin
      seq_high_q <= seq_high_q + 1'b1;
    end
  end

  // exactly one record per descriptor, in acceptance order
`ifdef MPIM_FORMAL_RECORDS
  always_comb begin
    if (rst_ni) begin
      assert ((seq_vp_rec_valid & (seq_vp_rec_valid - 1'b1)) == '0);
      assert (!record_stall_q || (seq_vp_rec_valid == record_valid_q && seq_vp_rec == record_req_q));
      assert (ptr_t'(desc_ptr_q - record_ptr_q) <= ptr_t'(QueueDepth));
      assert (!record_fire || (desc_ptr_q != record_ptr_q));
      assert (head == record_ptr_q);
      assert (ptr_t'(tail - head) <= ptr_t'(desc_ptr_q - head));
      assert (!record_fire || record_data.seq[CountW-1:0] == record_count_q);
      assert (!record_fire || record_data.seq[SeqW-1:CountW] == seq_high_q);
      assert (!record_fire || record_data.sw_tag == sw_tag_q[record_index]);
      assert (!record_fire || record_data.ctx == ctx_q[record_index]);
      assert (!record_fire || seq_vp_rec.tag == record_data.seq[RecordTagW-1:0]);
    end
  end
`endif

  // a read error record names what the fetch reported for that entry
  sector_addr_t error_base;
  read_err_t record_read_err;

  assign record_read_err = fetch_seq_read_err_i[record_index];

  always_comb begin
    case (record_read_err.operand)
      OperandA: error_base = seq_cmd_table[record_index].src_a;
      OperandB: error_base = seq_cmd_table[record_index].src_b;
      default:  error_base = seq_cmd_table[record_index].dst;
    endcase
  end

`ifdef MPIM_FORMAL_READ_ERROR
  always_comb begin
    if (rst_ni && record_fire) begin
      assert ((record_data.status != StatusReadError) || error_seen_q[record_index]);
      assert ((record_data.status != StatusReadError)
              || (record_data.fault_operand == record_read_err.operand
                  && record_read_err.operand != OperandNone
                  && record_data.fault_addr
                     == {sector_addr_t'(error_base + sector_addr_t'(record_read_err.sector)),
                         SectorOffW'(0)}));
      assert (!error_seen_q[record_index] || record_data.status == StatusReadError
              || record_data.status == StatusCancelled);
    end
  end
`endif

  // write release
`ifdef MPIM_FORMAL_RELEASE
  always_comb begin
    if (rst_ni) begin
      assert (release_count <= visible_count);
    end
  end

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_release
    always_comb begin
      if (rst_ni) begin
        assert (!(released[entry] && run[entry] && has_sectors[entry])
                || (fetch_seq_src_done_i[entry] && !fetch_seq_read_err_i[entry].err));
      end
    end
  end
`endif

`ifdef MPIM_FORMAL_HOST_WAIT
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_release_host
    always_comb begin
      if (rst_ni) begin
        assert (!(released[entry] && run[entry] && has_sectors[entry]) || !host_seq_wait_i[entry]);
        assert (!(visible[entry] && host_seq_wait_i[entry]) || seq_src_wait[entry]);
      end
    end
  end
`endif

  // no command accepted after a fault and before the halt clear is released or runs
`ifdef MPIM_FORMAL_FAULT
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_fault
    always_comb begin
      if (rst_ni) begin
        assert (!(doomed_q[entry] && released_run_q[entry]));
        assert (!(doomed_q[entry] && visible[entry] && run[entry]));
      end
    end
  end

  always_comb begin
    if (rst_ni && record_fire) begin
      assert (!doomed_q[record_index] || record_data.status == StatusCancelled);
    end
  end
`endif

  // service bounds of the environment for the oldest entry
  logic head_visible;
  logic head_fetch_owed;
  logic head_host_owed;
  logic head_write_owed;
  logic head_lanes_owed;
  logic record_ready_owed;
  logic record_ack_owed;
  timer_t fetch_timer_q;
  timer_t host_timer_q;
  timer_t write_timer_q;
  timer_t lanes_timer_q;
  timer_t ready_timer_q;
  timer_t ack_timer_q;
  timer_t retire_timer_q;

  assign head_visible = visible_count != '0;
  assign head_fetch_owed = head_visible && !fetch_seq_src_done_i[head_index]
                        && !host_seq_wait_i[head_index] && !seq_src_wait[head_index];
  assign head_host_owed = head_visible && host_seq_wait_i[head_index];
  assign head_write_owed = head_visible && run[head_index] && released[head_index]
                        && !wb_seq_write_done_i[head_index];
  assign head_lanes_owed = head_visible && (lanes_ptr == head)
                        && (fetch_seq_src_done_i[head_index] || !run[head_index]);
  assign record_ready_owed = (seq_vp_rec_valid != '0) && !record_fire;
  assign record_ack_owed = record_owed_q[seq_regs_ring_producer[RecordTagW-1:0]]
                        && !record_acked[seq_regs_ring_producer[RecordTagW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_timer_q <= '0;
      host_timer_q <= '0;
      write_timer_q <= '0;
      lanes_timer_q <= '0;
      ready_timer_q <= '0;
      ack_timer_q <= '0;
      retire_timer_q <= '0;
    end else begin
      fetch_timer_q <= (head_fetch_owed && !record_fire) ? fetch_timer_q + 1'b1 : '0;
      host_timer_q <= (head_host_owed && !record_fire) ? host_timer_q + 1'b1 : '0;
      write_timer_q <= (head_write_owed && !record_fire) ? write_timer_q + 1'b1 : '0;
      lanes_timer_q <= (head_lanes_owed && !record_fire) ? lanes_timer_q + 1'b1 : '0;
      ready_timer_q <= record_ready_owed ? ready_timer_q + 1'b1 : '0;
      ack_timer_q <= record_ack_owed ? ack_timer_q + 1'b1 : '0;
      if (record_fire || desc_ptr_q == head) begin
        retire_timer_q <= '0;
      end else if (retire_timer_q != '1) begin
        retire_timer_q <= retire_timer_q + 1'b1;
      end
    end
  end

`ifdef MPIM_FORMAL_PROGRESS
  always_comb begin
    if (rst_ni) begin
      assume (!head_fetch_owed || fetch_timer_q < timer_t'(ServiceBound));
      assume (!head_host_owed || host_timer_q < timer_t'(ServiceBound));
      assume (!head_write_owed || write_timer_q < timer_t'(ServiceBound));
      assume (!head_lanes_owed || lanes_timer_q < timer_t'(ServiceBound));
      assume (!record_ready_owed || ready_timer_q < timer_t'(ServiceBound));
      assume (!record_ack_owed || ack_timer_q < timer_t'(ServiceBound));
      assert (retire_timer_q < timer_t'(RetireBound));
    end
  end
`endif

endmodule
