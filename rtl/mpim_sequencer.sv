module mpim_sequencer
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = DefNumPorts,
    parameter int unsigned QueueDepth = DefQueueDepth,
    parameter bit FpEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // descriptors from the host port
    input  logic        host_seq_desc_valid_i,
    input  descriptor_t host_seq_desc_i,
    output logic        seq_host_desc_ready_o,
    input  logic        host_seq_desc_open_i,

    // registers
    input  region_t      [NumRegions-1:0] regs_seq_regions_i,
    input  logic         [    NumCtx-1:0] regs_seq_ctx_enable_i,
    input  sector_addr_t                  regs_seq_ring_base_i,
    input  logic         [           4:0] regs_seq_ring_size_log2_i,
    input  logic         [          31:0] regs_seq_ring_consumer_i,
    input  logic                          regs_seq_halt_clear_i,
    output logic         [          31:0] seq_regs_ring_producer_o,
    output logic                          seq_regs_halted_o,
    output logic                          seq_regs_busy_o,
    output logic                          seq_regs_unchecked_o,
    output logic         [   CmdPtrW-1:0] seq_regs_free_entries_o,
    output logic                          seq_regs_ring_wait_o,
    output logic                          seq_regs_record_posted_o,
    output logic                          seq_regs_fault_taken_o,
    output logic                          seq_regs_cancelled_o,
    output logic                          seq_regs_write_error_o,

    // command table
    output cmd_info_t [QueueDepth-1:0] seq_cmd_table_o,
    output cmd_ptr_t                   seq_head_ptr_o,
    output cmd_ptr_t                   seq_tail_ptr_o,
    output cmd_ptr_t                   seq_release_ptr_o,
    output logic      [QueueDepth-1:0] seq_data_complete_o,

    // progress from the units
    input logic       [QueueDepth-1:0] fetch_seq_src_done_i,
    input read_err_t  [QueueDepth-1:0] fetch_seq_read_err_i,
    input logic       [QueueDepth-1:0] wb_seq_write_done_i,
    input write_err_t [QueueDepth-1:0] wb_seq_write_err_i,
    input logic       [QueueDepth-1:0] wb_seq_read_busy_i,
    input logic                        lanes_seq_flags_valid_i,
    input cmd_idx_t                    lanes_seq_flags_cmd_i,
    input fp_flags_t                   lanes_seq_flags_i,

    // completion records
    output logic        [NumPorts-1:0] seq_vp_rec_valid_o,
    output record_req_t                seq_vp_rec_o,
    input  logic        [NumPorts-1:0] vp_seq_rec_ready_i,
    input  logic        [NumPorts-1:0] vp_seq_rec_done_valid_i,
    input  record_rsp_t [NumPorts-1:0] vp_seq_rec_done_i,

    // source waits, slot flush, lanes progress
    output logic     [QueueDepth-1:0] seq_src_wait_o,
    output src_producer_t [QueueDepth-1:0][1:0] seq_src_producer_o,
    output logic                      seq_opbuf_flush_valid_o,
    output cmd_idx_t                  seq_opbuf_flush_cmd_o,
    input  cmd_ptr_t                  lanes_seq_done_ptr_i,
    input  logic     [QueueDepth-1:0] host_seq_wait_i
);

  localparam int unsigned IdxW = $clog2(QueueDepth);
  localparam int unsigned PtrW = IdxW + 1;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [PtrW-1:0] ptr_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // the wrap bit only tells a full queue from an empty one
  function automatic idx_t idx_of(ptr_t ptr);
    return ptr[IdxW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // pointers and occupancy
  ptr_t head_q;
  ptr_t tail_q;
  ptr_t complete_ptr_q;
  ptr_t release_q;
  logic [CountW-1:0] used_q;
  logic [CountW-1:0] used_d;
  logic desc_ready_q;
  logic push;
  logic record_fire;

  assign push   = host_seq_desc_valid_i && desc_ready_q;
  assign used_d = used_q + CountW'(push) - CountW'(record_fire);

  // every command in the accept pipeline already owns an entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      desc_ready_q <= 1'b1;
    end else begin
      used_q <= used_d;
      desc_ready_q <= (used_d < CountW'(QueueDepth));
    end
  end

  // accept pipeline
  logic cancel_mode_q;
  logic halt_clear;
  logic accept_checking;
  logic accept_valid;
  cmd_info_t accept_info;
  logic [SwTagW-1:0] accept_sw_tag;
  status_e accept_status;
  operand_e accept_fault_operand;
  sector_idx_t accept_fault_sector;
  logic [2:0][SectorAddrW:0] accept_end;
  // the destination check flag is not needed for the overlap
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] accept_check;
  /* verilator lint_on UNUSEDSIGNAL */

  mpim_seq_accept #(
      .FpEnable(FpEnable)
  ) u_accept (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(push),
      .push_desc_i(host_seq_desc_i),
      .regions_i(regs_seq_regions_i),
      .ctx_enable_i(regs_seq_ctx_enable_i),
      .cancel_mode_i(cancel_mode_q),
      .checking_o(accept_checking),
      .accept_valid_o(accept_valid),
      .accept_info_o(accept_info),
      .accept_sw_tag_o(accept_sw_tag),
      .accept_status_o(accept_status),
      .accept_fault_operand_o(accept_fault_operand),
      .accept_fault_sector_o(accept_fault_sector),
      .accept_end_o(accept_end),
      .accept_check_o(accept_check)
  );

  // Descriptors not yet through the accept-time checks, from the cycle after their handshake
  // until one cycle after the last of them has left the last accept stage. The open flag is
  // registered in the host port, so it also goes to the output directly.
  logic unchecked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unchecked_q <= 1'b0;
    end else begin
      unchecked_q <= host_seq_desc_open_i || accept_checking;
    end
  end

  // enter stage, one cycle for the overlap compares
  logic enter_valid_q;
  cmd_info_t enter_info_q;
  logic [SwTagW-1:0] enter_sw_tag_q;
  status_e enter_status_q;
  operand_e enter_fault_operand_q;
  sector_idx_t enter_fault_sector_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enter_valid_q <= 1'b0;
    end else begin
      enter_valid_q <= accept_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_valid) begin
      enter_info_q <= accept_info;
      enter_sw_tag_q <= accept_sw_tag;
      enter_status_q <= accept_status;
      enter_fault_operand_q <= accept_fault_operand;
      enter_fault_sector_q <= accept_fault_sector;
    end
  end

  // entry state
  cmd_info_t [QueueDepth-1:0] info_q;
  logic [QueueDepth-1:0][SwTagW-1:0] sw_tag_q;
  operand_e [QueueDepth-1:0] fault_operand_q;
  sector_idx_t [QueueDepth-1:0] fault_sector_q;
  status_e [QueueDepth-1:0] status_q;
  fp_flags_t [QueueDepth-1:0] flags_q;
  logic [QueueDepth-1:0] run_q;
  logic [QueueDepth-1:0] ran_q;
  logic [QueueDepth-1:0] visible_q;
  logic [QueueDepth-1:0] complete_q;
  logic [QueueDepth-1:0] len_zero;
  logic [QueueDepth-1:0] write_entry;
  logic [QueueDepth-1:0] free_entry;
  logic [QueueDepth-1:0] flushed;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      len_zero[entry] = (info_q[entry].len == '0);
      write_entry[entry] = enter_valid_q && (idx_of(tail_q) == idx_t'(entry));
      free_entry[entry] = record_fire && (idx_of(head_q) == idx_t'(entry));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (write_entry[entry]) begin
        info_q[entry] <= enter_info_q;
        sw_tag_q[entry] <= enter_sw_tag_q;
        fault_operand_q[entry] <= enter_fault_operand_q;
        fault_sector_q[entry] <= enter_fault_sector_q;
      end
    end
  end

  // read errors, oldest first
  logic [QueueDepth-1:0] read_err_rise;
  logic [QueueDepth-1:0] read_err_q;
  idx_t read_err_head_q;
  logic [QueueDepth-1:0] read_err_rotated;
  logic [QueueDepth-1:0] read_err_after_rotated;
  logic read_err_found_q;
  idx_t read_err_found_head_q;
  logic [QueueDepth-1:0] read_err_first_q;
  logic read_err_valid_q;
  idx_t read_err_index_q;
  logic [QueueDepth-1:0] read_err_younger;
  logic read_err_apply;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      // an entry already marked keeps running until its reads are back, and must not set
      // cancel mode again after a halt clear
      read_err_rise[entry] = visible_q[entry] && run_q[entry] && fetch_seq_read_err_i[entry].err
                          && (status_q[entry] != StatusReadError);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_err_q <= '0;
      read_err_head_q <= '0;
    end else begin
      read_err_q <= read_err_rise;
      read_err_head_q <= idx_of(head_q);
    end
  end

  // errors in head-relative order, and the oldest one
  always_comb begin
    for (int offset = 0; offset < QueueDepth; offset++) begin
      read_err_rotated[offset] = read_err_q[idx_t'(read_err_head_q+idx_t'(offset))];
    end
    read_err_after_rotated = read_err_rotated << 1;
    for (int step = 1; step < QueueDepth; step = step * 2) begin
      read_err_after_rotated = read_err_after_rotated | (read_err_after_rotated << step);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_err_found_q <= 1'b0;
      read_err_found_head_q <= '0;
      read_err_first_q <= '0;
    end else begin
      read_err_found_q <= (read_err_q != '0);
      read_err_found_head_q <= read_err_head_q;
      read_err_first_q <= read_err_rotated & ~read_err_after_rotated;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_err_valid_q <= 1'b0;
      read_err_index_q <= '0;
    end else begin
      read_err_valid_q <= read_err_found_q;
      read_err_index_q <= read_err_found_head_q + encode(read_err_first_q);
    end
  end

  // younger entries lie between the failing entry and the tail of this cycle. Taking the tail
  // now rather than the head of the error cycle keeps an entry reused meanwhile out of the set.
  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      logic above;
      logic below;
      above = (idx_t'(entry) > read_err_index_q);
      below = (idx_t'(entry) < idx_of(tail_q));
      read_err_younger[entry] = (idx_of(tail_q) > read_err_index_q) ?
          (above && below) : (above || below);
    end
  end

  // an error already overtaken by an older one is dropped
  assign read_err_apply = read_err_valid_q && visible_q[read_err_index_q]
                       && run_q[read_err_index_q];

  // status and run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '{default: StatusOk};
      run_q <= '0;
      ran_q <= '0;
      visible_q <= '0;
      flags_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (write_entry[entry]) begin
          status_q[entry] <= enter_status_q;
          run_q[entry] <= enter_info_q.run;
          ran_q[entry] <= enter_info_q.run && (enter_info_q.len != '0);
          visible_q[entry] <= 1'b1;
          flags_q[entry] <= '0;
        end else begin
          if (free_entry[entry]) begin
            visible_q[entry] <= 1'b0;
          end
          // the faulting entry keeps running until all its reads are back, so that the
          // record can name the lowest failing sector over every port
          if (read_err_apply && (read_err_index_q == idx_t'(entry))) begin
            status_q[entry] <= StatusReadError;
          end else if (read_err_apply && read_err_younger[entry] && visible_q[entry]) begin
            status_q[entry] <= StatusCancelled;
            run_q[entry] <= 1'b0;
          end
          if (status_q[entry] == StatusReadError && run_q[entry] && fetch_seq_src_done_i[entry]) begin
            run_q[entry] <= 1'b0;
          end
          if (lanes_seq_flags_valid_i && (idx_t'(lanes_seq_flags_cmd_i) == idx_t'(entry))) begin
            flags_q[entry] <= flags_q[entry] | lanes_seq_flags_i;
          end
        end
      end
    end
  end

  // data completion. An entry whose run fell is drained first: its reads are back, the lanes
  // have passed it and its slots have been flushed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (write_entry[entry]) begin
          complete_q[entry] <= !enter_info_q.run || (enter_info_q.len == '0);
        end else if (free_entry[entry]) begin
          complete_q[entry] <= 1'b0;
        end else if (visible_q[entry]) begin
          complete_q[entry] <= !ran_q[entry]
                            || (run_q[entry] ? wb_seq_write_done_i[entry] : flushed[entry]);
        end
      end
    end
  end

  // slot flush of drained entries
  mpim_seq_drain #(
      .QueueDepth(QueueDepth)
  ) u_drain (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_i(head_q),
      .write_entry_i(write_entry),
      .visible_i(visible_q),
      .ran_i(ran_q),
      .run_i(run_q),
      .src_done_i(fetch_seq_src_done_i),
      .wb_read_busy_i(wb_seq_read_busy_i),
      .lanes_done_ptr_i(lanes_seq_done_ptr_i),
      .flushed_o(flushed),
      .flush_valid_o(seq_opbuf_flush_valid_o),
      .flush_cmd_o(seq_opbuf_flush_cmd_o)
  );

  // completion frontier and faults
  idx_t complete_index;
  logic complete_pending;
  logic complete_advance;
  logic fault_take;
  logic fault_done_q;
  logic halted_q;

  assign complete_index = idx_of(complete_ptr_q);
  assign complete_pending = (complete_ptr_q != tail_q);
  assign complete_advance = complete_pending && complete_q[complete_index];
  assign fault_take = complete_pending && status_q[complete_index][3] && !fault_done_q;
  assign halt_clear = regs_seq_halt_clear_i && halted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_done_q <= 1'b0;
      halted_q <= 1'b0;
      cancel_mode_q <= 1'b0;
    end else begin
      if (complete_advance) begin
        fault_done_q <= 1'b0;
      end else if (fault_take) begin
        fault_done_q <= 1'b1;
      end
      if (fault_take) begin
        halted_q <= 1'b1;
      end else if (halt_clear) begin
        halted_q <= 1'b0;
      end
      // set on the raw error, so that commands accepted while it is ordered are cancelled
      if ((accept_valid && accept_status[3]) || (read_err_rise != '0)) begin
        cancel_mode_q <= 1'b1;
      end else if (halt_clear) begin
        cancel_mode_q <= 1'b0;
      end
    end
  end

  // write-release frontier
  mpim_seq_release #(
      .QueueDepth(QueueDepth)
  ) u_release (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_i(head_q),
      .tail_i(tail_q),
      .record_fire_i(record_fire),
      .visible_i(visible_q),
      .complete_i(complete_q),
      .status_i(status_q),
      .run_i(run_q),
      .len_zero_i(len_zero),
      .src_done_i(fetch_seq_src_done_i),
      .read_err_i(fetch_seq_read_err_i),
      .host_wait_i(host_seq_wait_i),
      .release_o(release_q)
  );

  // entry fields of the next record
  ptr_t load_ptr;
  idx_t load_index;
  status_e load_status;
  operand_e load_operand;
  sector_idx_t load_sector;
  sector_addr_t load_base;
  fp_flags_t load_flags;

  assign load_index = idx_of(load_ptr);

  always_comb begin
    load_status  = status_q[load_index];
    load_operand = OperandNone;
    load_sector  = '0;
    case (status_q[load_index])
      StatusOk: begin
        if (wb_seq_write_err_i[load_index].err) begin
          load_status  = StatusWriteError;
          load_operand = OperandD;
          load_sector  = wb_seq_write_err_i[load_index].sector;
        end
      end
      StatusReadError: begin
        load_operand = fetch_seq_read_err_i[load_index].operand;
        load_sector  = fetch_seq_read_err_i[load_index].sector;
      end
      StatusRegionFault: begin
        load_operand = fault_operand_q[load_index];
        load_sector  = fault_sector_q[load_index];
      end
      default: ;
    endcase
    case (load_operand)
      OperandA: load_base = info_q[load_index].src_a;
      OperandB: load_base = info_q[load_index].src_b;
      OperandD: load_base = info_q[load_index].dst;
      default:  load_base = '0;
    endcase
    // an entry still at OK also yields the WRITE_ERROR records, the only other status with flags
    load_flags = (op_is_fp(info_q[load_index].opcode) && (status_q[load_index] == StatusOk)) ?
        flags_q[load_index] : '0;
  end

  // records
  logic ring_wait;
  logic record_posted;
  logic record_cancelled;
  logic record_write_error;
  logic [SeqW-1:0] producer;

  mpim_seq_record #(
      .NumPorts  (NumPorts),
      .QueueDepth(QueueDepth)
  ) u_record (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .complete_ptr_i(complete_ptr_q),
      .load_ptr_o(load_ptr),
      .load_sw_tag_i(sw_tag_q[load_index]),
      .load_ctx_i(info_q[load_index].ctx),
      .load_status_i(load_status),
      .load_operand_i(load_operand),
      .load_sector_i(load_sector),
      .load_base_i(load_base),
      .load_flags_i(load_flags),
      .ring_base_i(regs_seq_ring_base_i),
      .ring_size_log2_i(regs_seq_ring_size_log2_i),
      .ring_consumer_i(regs_seq_ring_consumer_i),
      .record_fire_o(record_fire),
      .ring_wait_o(ring_wait),
      .record_posted_o(record_posted),
      .record_cancelled_o(record_cancelled),
      .record_write_error_o(record_write_error),
      .producer_o(producer),
      .rec_valid_o(seq_vp_rec_valid_o),
      .rec_o(seq_vp_rec_o),
      .rec_ready_i(vp_seq_rec_ready_i),
      .rec_done_valid_i(vp_seq_rec_done_valid_i),
      .rec_done_i(vp_seq_rec_done_i)
  );

  // records handed to the vault ports and not yet counted by the producer index
  logic [RecordTagW:0] records_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_open_q <= '0;
    end else begin
      records_open_q <= records_open_q + (RecordTagW + 1)'(record_fire)
          - (RecordTagW + 1)'(record_posted);
    end
  end

  // head, tail and completion pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      complete_ptr_q <= '0;
    end else begin
      if (record_fire) begin
        head_q <= head_q + 1'b1;
      end
      if (enter_valid_q) begin
        tail_q <= tail_q + 1'b1;
      end
      if (complete_advance) begin
        complete_ptr_q <= complete_ptr_q + 1'b1;
      end
    end
  end

  // fault event
  logic fault_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_taken_q <= 1'b0;
    end else begin
      fault_taken_q <= fault_take;
    end
  end

  // outputs
  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      seq_cmd_table_o[entry] = info_q[entry];
      seq_cmd_table_o[entry].run = run_q[entry];
    end
  end

  assign seq_host_desc_ready_o = desc_ready_q;
  assign seq_head_ptr_o = cmd_ptr_t'(head_q);
  assign seq_tail_ptr_o = cmd_ptr_t'(tail_q);
  assign seq_release_ptr_o = cmd_ptr_t'(release_q);
  assign seq_data_complete_o = complete_q;
  assign seq_regs_ring_producer_o = producer;
  assign seq_regs_halted_o = halted_q;
  assign seq_regs_busy_o = (used_q != '0) || host_seq_desc_open_i || (records_open_q != '0);
  assign seq_regs_unchecked_o = unchecked_q || host_seq_desc_open_i;
  assign seq_regs_free_entries_o = CmdPtrW'(CountW'(QueueDepth) - used_q);
  assign seq_regs_ring_wait_o = ring_wait;
  assign seq_regs_record_posted_o = record_posted;
  assign seq_regs_fault_taken_o = fault_taken_q;
  assign seq_regs_cancelled_o = record_cancelled;
  assign seq_regs_write_error_o = record_write_error;

  // source waits
  sector_addr_t [QueueDepth-1:0] table_dst;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      table_dst[entry] = info_q[entry].dst;
    end
  end

  mpim_seq_overlap #(
      .NumPorts(NumPorts),
      .QueueDepth(QueueDepth)
  ) u_overlap (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .accept_valid_i(accept_valid),
      .accept_run_i(accept_info.run),
      .accept_src_start_i({accept_info.src_b, accept_info.src_a}),
      .accept_src_end_i({accept_end[OperandB], accept_end[OperandA]}),
      .accept_src_check_i({accept_check[OperandB], accept_check[OperandA]}),
      .accept_dst_start_i(accept_info.dst),
      .accept_dst_end_i(accept_end[OperandD]),
      .accept_opcode_i(accept_info.opcode),
      .accept_sectors_i(accept_info.num_sectors),
      .accept_last_whole_i(accept_info.last_bytes[SectorOffW]),
      .enter_valid_i(enter_valid_q),
      .enter_index_i(idx_of(tail_q)),
      .table_dst_i(table_dst),
      .visible_i(visible_q),
      .run_i(run_q),
      .ran_i(ran_q),
      .complete_i(complete_q),
      .host_wait_i(host_seq_wait_i),
      .src_wait_o(seq_src_wait_o),
      .src_producer_o(seq_src_producer_o)
  );

endmodule
