module mpim_seq_overlap
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = DefNumPorts,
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
    input opcode_e                                      accept_opcode_i,
    input logic         [SectorCntW-1:0]                accept_sectors_i,
    input logic                                         accept_last_whole_i,

    // the same command one cycle later, as it enters the queue
    input logic            enter_valid_i,
    input logic [IdxW-1:0] enter_index_i,

    // queue state
    input sector_addr_t [QueueDepth-1:0] table_dst_i,
    input logic         [QueueDepth-1:0] visible_i,
    input logic         [QueueDepth-1:0] run_i,
    input logic         [QueueDepth-1:0] ran_i,
    input logic         [QueueDepth-1:0] complete_i,
    input logic         [QueueDepth-1:0] host_wait_i,

    output logic          [QueueDepth-1:0]                 src_wait_o,
    output src_producer_t [QueueDepth-1:0][NumSources-1:0] src_producer_o
);

  localparam int unsigned PortSelW = $clog2(NumPorts);
  localparam int unsigned OffsetW = SectorIdxW + 2;

  typedef logic [SectorAddrW:0] sector_end_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [PortSelW-1:0] port_low_t;

  // what a younger reader needs of an entry as its producer
  typedef struct packed {
    offset_t dst_low;
    logic [SectorCntW-1:0] sectors;
    logic [SectorCntW-1:0] whole;
    logic home;
    logic fill;
  } producer_info_t;

  function automatic producer_info_t producer_info(opcode_e opcode, logic [SectorCntW-1:0] sectors,
                                                   logic last_whole, port_low_t src_a_port,
                                                   offset_t dst_low);
    logic fill;
    fill = (opcode == OpFill);
    return '{
        dst_low: dst_low,
        sectors: sectors,
        whole: sectors - SectorCntW'(!last_whole && (sectors != '0)),
        home: fill || (src_a_port == port_low_t'(dst_low)),
        fill: fill
    };
  endfunction

  function automatic logic one_hot(logic [QueueDepth-1:0] bits);
    return (bits != '0) && ((bits & (bits - 1'b1)) == '0);
  endfunction

  // destination ranges, kept in step with the command table
  sector_end_t [QueueDepth-1:0] dst_end_q;
  sector_addr_t enter_dst_start_q;
  sector_end_t enter_dst_end_q;
  producer_info_t enter_producer_q;
  producer_info_t [QueueDepth-1:0] producer_q;
  offset_t [NumSources-1:0] enter_src_low_q;

  always_ff @(posedge clk_i) begin
    if (accept_valid_i) begin
      enter_dst_start_q <= accept_dst_start_i;
      enter_dst_end_q <= accept_dst_end_i;
      enter_producer_q <= producer_info(
          accept_opcode_i,
          accept_sectors_i,
          accept_last_whole_i,
          port_low_t'(accept_src_start_i[0]),
          offset_t'(accept_dst_start_i)
      );
      for (int source = 0; source < NumSources; source++) begin
        enter_src_low_q[source] <= offset_t'(accept_src_start_i[source]);
      end
    end
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (enter_valid_i && (enter_index_i == IdxW'(entry))) begin
        dst_end_q[entry]  <= enter_dst_end_q;
        producer_q[entry] <= enter_producer_q;
      end
    end
  end

  // range compares against every entry. The command one stage ahead is not in the table yet,
  // so its own copy is compared in place of its entry.
  logic [NumSources-1:0][QueueDepth-1:0] hit;
  logic [NumSources-1:0][QueueDepth-1:0] hit_q;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      sector_addr_t dst_start;
      sector_end_t dst_end;
      logic bypass;
      bypass = enter_valid_i && (enter_index_i == IdxW'(entry));
      dst_start = bypass ? enter_dst_start_q : table_dst_i[entry];
      dst_end = bypass ? enter_dst_end_q : dst_end_q[entry];
      for (int source = 0; source < NumSources; source++) begin
        hit[source][entry] = accept_run_i && accept_src_check_i[source]
                          && ({1'b0, accept_src_start_i[source]} <= dst_end)
                          && ({1'b0, dst_start} <= accept_src_end_i[source]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_valid_i) begin
      hit_q <= hit;
    end
  end

  // A source met by exactly one running entry that is not data-complete, and by no other
  // entry that writes or is still pending, records it as its producer and decides per sector
  // in the fetch. Any other overlap waits on whole ranges as a row of the wait mask. Running
  // entries that are data-complete count as writers, because a younger one holds a newer
  // version than a live older one. A zero-length entry writes nothing, and its range is not
  // meaningful, so ran_i leaves it out.
  logic [QueueDepth-1:0] mask_row;
  src_producer_t [NumSources-1:0] enter_producer;

  always_comb begin
    mask_row = '0;
    for (int source = 0; source < NumSources; source++) begin
      logic [QueueDepth-1:0] writers;
      logic [QueueDepth-1:0] meets;
      logic sole;
      producer_info_t info;
      writers = hit_q[source] & visible_i & run_i & ran_i;
      meets = hit_q[source] & visible_i & ~complete_i;
      sole = one_hot(writers) && (meets == writers);
      info = '0;
      enter_producer[source].entry = '0;
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (meets[entry]) begin
          info = info | producer_q[entry];
          enter_producer[source].entry = enter_producer[source].entry | cmd_idx_t'(entry);
        end
      end
      enter_producer[source].valid = sole;
      enter_producer[source].offset = enter_src_low_q[source] - info.dst_low;
      enter_producer[source].sectors = info.sectors;
      enter_producer[source].whole = info.whole;
      enter_producer[source].home = info.home;
      enter_producer[source].fill = info.fill;
      if (!sole) begin
        mask_row = mask_row | meets;
      end
    end
  end

  // wait masks, one row per entry. Every older entry is visible when a row is written, and a
  // column is cleared while its entry is data-complete, so a reused entry starts clean.
  logic [QueueDepth-1:0][QueueDepth-1:0] mask_q;
  src_producer_t [QueueDepth-1:0][NumSources-1:0] producer_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
      producer_src_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (enter_valid_i && (enter_index_i == IdxW'(entry))) begin
          mask_q[entry] <= mask_row;
          producer_src_q[entry] <= enter_producer;
        end else begin
          mask_q[entry] <= mask_q[entry] & ~complete_i;
          for (int source = 0; source < NumSources; source++) begin
            if (complete_i[producer_src_q[entry][source].entry[IdxW-1:0]]) begin
              producer_src_q[entry][source].valid <= 1'b0;
            end
          end
        end
      end
    end
  end

  assign src_producer_o = producer_src_q;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      src_wait_o[entry] = ((mask_q[entry] & ~complete_i) != '0) || host_wait_i[entry];
    end
  end

endmodule
