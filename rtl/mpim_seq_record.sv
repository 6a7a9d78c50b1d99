module mpim_seq_record
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = DefNumPorts,
    parameter int unsigned QueueDepth = DefQueueDepth,
    localparam int unsigned PtrW = $clog2(QueueDepth) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // next entry to post, looked up by the queue
    input  logic         [  PtrW-1:0] complete_ptr_i,
    output logic         [  PtrW-1:0] load_ptr_o,
    input  logic         [SwTagW-1:0] load_sw_tag_i,
    input  ctx_t                      load_ctx_i,
    input  status_e                   load_status_i,
    input  operand_e                  load_operand_i,
    input  sector_idx_t               load_sector_i,
    input  sector_addr_t              load_base_i,
    input  fp_flags_t                 load_flags_i,

    // ring registers
    input sector_addr_t        ring_base_i,
    input logic         [ 4:0] ring_size_log2_i,
    input logic         [31:0] ring_consumer_i,

    output logic            record_fire_o,
    output logic            ring_wait_o,
    output logic            record_posted_o,
    output logic            record_cancelled_o,
    output logic            record_write_error_o,
    output logic [SeqW-1:0] producer_o,

    // vault ports
    output logic        [NumPorts-1:0] rec_valid_o,
    output record_req_t                rec_o,
    input  logic        [NumPorts-1:0] rec_ready_i,
    input  logic        [NumPorts-1:0] rec_done_valid_i,
    input  record_rsp_t [NumPorts-1:0] rec_done_i
);

  localparam int unsigned PortW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned RecordTags = 1 << RecordTagW;
  localparam int unsigned RingSlotW = 16;

  // ring room and free tags, from counts one cycle old
  logic [PtrW-1:0] load_ptr_q;
  logic [SeqW-1:0] load_seq_q;
  logic [SeqW-1:0] load_seq_next_q;
  logic [SeqW-1:0] producer_q;
  logic [SeqW-1:0] ring_used_q;
  logic [SeqW-1:0] ring_used_next_q;
  logic [SeqW-1:0] tags_used_q;
  logic [SeqW-1:0] tags_used_next_q;
  logic [SeqW-1:0] ring_full_mask_q;
  logic [RingSlotW-1:0] ring_slot_mask_q;
  logic loaded_q;
  logic [SeqW-1:0] ring_used;
  logic [SeqW-1:0] tags_used;
  logic ring_room;
  logic tags_free;
  logic record_load;
  logic record_waiting;

  assign ring_used = loaded_q ? ring_used_next_q : ring_used_q;
  assign tags_used = loaded_q ? tags_used_next_q : tags_used_q;
  assign ring_room = ((ring_used & ring_full_mask_q) == '0);
  assign tags_free = (tags_used < SeqW'(RecordTags));
  assign record_waiting = (load_ptr_q != complete_ptr_i);

  // the consumer is at most one cycle old, which only delays a record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_used_q <= '0;
      ring_used_next_q <= '0;
      tags_used_q <= '0;
      tags_used_next_q <= '0;
      ring_full_mask_q <= '0;
      ring_slot_mask_q <= '0;
      loaded_q <= 1'b0;
    end else begin
      ring_used_q <= load_seq_q - ring_consumer_i;
      ring_used_next_q <= load_seq_next_q - ring_consumer_i;
      tags_used_q <= load_seq_q - producer_q;
      tags_used_next_q <= load_seq_next_q - producer_q;
      ring_full_mask_q <= ~((SeqW'(1) << ring_size_log2_i) - 1'b1);
      ring_slot_mask_q <= RingSlotW'((SeqW'(1) << ring_size_log2_i) - 1'b1);
      loaded_q <= record_load;
    end
  end

  // stage 1, entry fields
  logic rec1_valid_q;
  logic rec1_move;
  logic rec2_valid_q;
  logic [SeqW-1:0] rec1_seq_q;
  logic [SwTagW-1:0] rec1_sw_tag_q;
  ctx_t rec1_ctx_q;
  status_e rec1_status_q;
  operand_e rec1_operand_q;
  sector_idx_t rec1_sector_q;
  sector_addr_t rec1_base_q;
  fp_flags_t rec1_flags_q;
  logic [RingSlotW-1:0] rec1_slot_q;

  assign rec1_move   = rec1_valid_q && (!rec2_valid_q || record_fire_o);
  assign record_load = record_waiting && ring_room && tags_free && (!rec1_valid_q || rec1_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec1_valid_q <= 1'b0;
      load_ptr_q <= '0;
      load_seq_q <= '0;
      load_seq_next_q <= SeqW'(1);
    end else begin
      if (record_load || rec1_move) begin
        rec1_valid_q <= record_load;
      end
      if (record_load) begin
        load_ptr_q <= load_ptr_q + 1'b1;
        load_seq_q <= load_seq_next_q;
        load_seq_next_q <= load_seq_next_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_load) begin
      rec1_seq_q <= load_seq_q;
      rec1_sw_tag_q <= load_sw_tag_i;
      rec1_ctx_q <= load_ctx_i;
      rec1_status_q <= load_status_i;
      rec1_operand_q <= load_operand_i;
      rec1_sector_q <= load_sector_i;
      rec1_base_q <= load_base_i;
      rec1_flags_q <= load_flags_i;
      rec1_slot_q <= load_seq_q[RingSlotW-1:0] & ring_slot_mask_q;
    end
  end

  // stage 2, addresses and port
  sector_addr_t rec1_fault_sector;
  sector_addr_t rec1_ring_sector;
  record_t rec1_record;
  record_req_t rec1_request;
  logic [PortW-1:0] rec1_port;
  logic [NumPorts-1:0] rec2_port_q;
  record_req_t rec2_request_q;
  status_e rec2_status_q;

  assign rec1_fault_sector = rec1_base_q + sector_addr_t'(rec1_sector_q);
  assign rec1_ring_sector = ring_base_i + sector_addr_t'(rec1_slot_q[RingSlotW-1:3]);
  assign rec1_port = rec1_ring_sector[PortW-1:0];

  always_comb begin
    rec1_record = '0;
    rec1_record.seq = rec1_seq_q;
    rec1_record.sw_tag = rec1_sw_tag_q;
    rec1_record.ctx = rec1_ctx_q;
    rec1_record.status = rec1_status_q;
    rec1_record.flags = rec1_flags_q;
    rec1_record.fault_operand = rec1_operand_q;
    rec1_record.fault_addr = (rec1_operand_q == OperandNone) ? '0 : {rec1_fault_sector, 8'h00};
    rec1_request.tag = rec1_seq_q[RecordTagW-1:0];
    rec1_request.addr = {rec1_ring_sector, rec1_slot_q[2:0], 5'h00};
    rec1_request.data = rec1_record;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec2_valid_q <= 1'b0;
      rec2_port_q  <= '0;
    end else if (rec1_move || record_fire_o) begin
      rec2_valid_q <= rec1_move;
      rec2_port_q  <= rec1_move ? (NumPorts'(1) << rec1_port) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec1_move) begin
      rec2_request_q <= rec1_request;
      rec2_status_q  <= rec1_status_q;
    end
  end

  assign record_fire_o = rec2_valid_q && ((rec2_port_q & rec_ready_i) != '0);

  // acknowledged records and the producer index
  logic [NumPorts-1:0] done_valid_q;
  logic [NumPorts-1:0][RecordTagW-1:0] done_tag_q;
  logic [NumPorts-1:0] done_err_q;
  logic [RecordTags-1:0] acked_q;
  logic [RecordTags-1:0] acked_set;
  logic [RecordTags-1:0] errored_set;
  logic [RecordTags-1:0] fired_mask;
  logic [RecordTags-1:0] tag_status_error_q;
  logic [RecordTags-1:0] tag_write_error_q;
  logic [RecordTagW-1:0] producer_tag;
  logic producer_acked;
  logic producer_status_error;
  logic producer_write_error;
  logic second_error_q;
  logic producer_advance;

  always_comb begin
    acked_set   = '0;
    errored_set = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (done_valid_q[port]) begin
        acked_set[done_tag_q[port]]   = 1'b1;
        errored_set[done_tag_q[port]] = done_err_q[port];
      end
    end
  end

  assign fired_mask = RecordTags'(record_fire_o) << rec2_request_q.tag;
  assign producer_tag = producer_q[RecordTagW-1:0];
  assign producer_acked = acked_q[producer_tag];
  assign producer_status_error = tag_status_error_q[producer_tag];
  assign producer_write_error = tag_write_error_q[producer_tag];

  // A WRITE_ERROR record whose own write also failed gives two write error events, so the
  // producer holds it for one more cycle to count the second.
  assign producer_advance = producer_acked
                         && !(producer_status_error && producer_write_error && !second_error_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
      done_tag_q <= '0;
      done_err_q <= '0;
      acked_q <= '0;
      tag_status_error_q <= '0;
      tag_write_error_q <= '0;
      second_error_q <= 1'b0;
      producer_q <= '0;
    end else begin
      done_valid_q <= rec_done_valid_i;
      for (int port = 0; port < NumPorts; port++) begin
        done_tag_q[port] <= rec_done_i[port].tag;
        done_err_q[port] <= rec_done_i[port].err;
      end
      acked_q <= (acked_q | acked_set) & ~(RecordTags'(producer_advance) << producer_tag);
      if (record_fire_o) begin
        tag_status_error_q[rec2_request_q.tag] <= (rec2_status_q == StatusWriteError);
      end
      tag_write_error_q <= (tag_write_error_q & ~fired_mask) | errored_set;
      second_error_q <= producer_acked && producer_status_error && producer_write_error
                     && !second_error_q;
      if (producer_advance) begin
        producer_q <= producer_q + 1'b1;
      end
    end
  end

  // events
  logic ring_wait_q;
  logic record_posted_q;
  logic cancelled_q;
  logic write_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wait_q <= 1'b0;
      record_posted_q <= 1'b0;
      cancelled_q <= 1'b0;
      write_error_q <= 1'b0;
    end else begin
      ring_wait_q <= record_waiting && !ring_room;
      record_posted_q <= producer_advance;
      cancelled_q <= record_fire_o && (rec2_status_q == StatusCancelled);
      write_error_q <= producer_acked && (producer_status_error || producer_write_error);
    end
  end

  assign load_ptr_o = load_ptr_q;
  assign ring_wait_o = ring_wait_q;
  assign record_posted_o = record_posted_q;
  assign record_cancelled_o = cancelled_q;
  assign record_write_error_o = write_error_q;
  assign producer_o = producer_q;
  assign rec_valid_o = rec2_port_q;
  assign rec_o = rec2_request_q;

endmodule
