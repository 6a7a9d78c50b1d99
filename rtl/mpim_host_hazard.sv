module mpim_host_hazard
  import mpim_pkg::*;
#(
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned ReadBursts = 32,
  parameter int unsigned WriteBursts = 16,
  localparam int unsigned ReadIdxW = $clog2(ReadBursts),
  localparam int unsigned WriteIdxW = $clog2(WriteBursts),
  localparam int unsigned PageW = SectorAddrW - 4
) (
  input logic clk_i,
  input logic rst_ni,

  // command table
  input cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // pointers are sized for the deepest queue
  input cmd_ptr_t                   seq_head_ptr_i,
  input cmd_ptr_t                   seq_tail_ptr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic      [QueueDepth-1:0] seq_data_complete_i,
  input logic      [QueueDepth-1:0] fetch_seq_src_done_i,

  // descriptor taken by the sequencer, with the host accesses ahead of it
  input  logic                                 desc_take_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // only the operand fields are compared
  input  descriptor_t                          desc_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        [        ReadBursts-1:0] desc_reads_i,
  input  logic        [       WriteBursts-1:0] desc_writes_i,
  output logic        [$clog2(QueueDepth)-1:0] desc_entry_o,

  // command state by queue entry
  output logic [QueueDepth-1:0] cmd_occupied_o,
  output logic [QueueDepth-1:0] cmd_dst_live_o,
  output logic [QueueDepth-1:0] cmd_src_live_o,

  // host accesses in flight or held
  input  logic                   read_alloc_i,
  input  logic [   ReadIdxW-1:0] read_alloc_idx_i,
  input  logic [      PageW-1:0] read_alloc_page_i,
  input  logic [            3:0] read_alloc_first_i,
  input  logic [            3:0] read_alloc_last_i,
  input  logic                   read_release_i,
  input  logic [   ReadIdxW-1:0] read_release_idx_i,
  input  logic                   write_alloc_i,
  input  logic [  WriteIdxW-1:0] write_alloc_idx_i,
  input  logic [      PageW-1:0] write_alloc_page_i,
  input  logic [            3:0] write_alloc_first_i,
  input  logic [            3:0] write_alloc_last_i,
  input  logic [WriteBursts-1:0] write_acked_i,
  output logic [ ReadBursts-1:0] read_active_o,
  output logic [WriteBursts-1:0] write_active_o,

  // read at the head of its accept stage
  input  logic [      PageW-1:0] read_check_page_i,
  input  logic [            3:0] read_check_first_i,
  input  logic [            3:0] read_check_last_i,
  input  logic [ QueueDepth-1:0] read_check_cmds_i,
  input  logic [WriteBursts-1:0] read_check_writes_i,
  output logic [ QueueDepth-1:0] read_wait_dst_o,
  output logic [WriteBursts-1:0] read_wait_write_o,

  // range of a held read on its way back to issue
  input  logic [ReadIdxW-1:0] read_held_idx_i,
  output logic [   PageW-1:0] read_held_page_o,
  output logic [         3:0] read_held_first_o,

  // write at the head of its accept stage
  input  logic [      PageW-1:0] write_check_page_i,
  input  logic [            3:0] write_check_first_i,
  input  logic [            3:0] write_check_last_i,
  input  logic [ ReadBursts-1:0] write_check_reads_i,
  input  logic [WriteBursts-1:0] write_check_writes_i,
  output logic [ QueueDepth-1:0] write_wait_dst_o,
  output logic [ QueueDepth-1:0] write_wait_src_o,
  output logic [ ReadBursts-1:0] write_wait_read_o,
  output logic [WriteBursts-1:0] write_wait_write_o,

  // entries whose command waits for earlier host accesses
  output logic [QueueDepth-1:0] host_seq_wait_o
);

  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned PtrW = QueueIdxW + 1;

  typedef logic [PtrW-1:0] ptr_t;

  typedef struct packed {
    logic valid;
    sector_addr_t first;
    sector_addr_t last;
  } cmd_range_t;

  typedef struct packed {
    cmd_range_t src_a;
    cmd_range_t src_b;
    cmd_range_t dst;
  } cmd_ranges_t;

  typedef struct packed {
    logic [PageW-1:0] page;
    logic [3:0] first;
    logic [3:0] last;
  } host_range_t;

  function automatic logic host_overlap(host_range_t left, host_range_t right);
    return (left.page == right.page) && (left.first <= right.last) && (right.first <= left.last);
  endfunction

  function automatic logic cmd_overlap(cmd_range_t range, host_range_t host);
    return range.valid && ({host.page, host.first} <= range.last) &&
        (range.first <= {host.page, host.last});
  endfunction

  function automatic cmd_range_t make_range(sector_addr_t first, logic [SectorCntW-1:0] sectors,
                                            logic used);
    cmd_range_t range;
    range.valid = used && (sectors != '0);
    range.first = first;
    range.last  = range.first + SectorAddrW'(sectors) - 1'b1;
    return range;
  endfunction

  // entry positions, counted from the head
  ptr_t head;
  ptr_t tail;
  ptr_t desc_ptr_q;
  ptr_t occupied_span;
  ptr_t visible_span;
  logic [QueueDepth-1:0] occupied;
  logic [QueueDepth-1:0] visible;
  logic [QueueDepth-1:0] dst_live;
  logic [QueueDepth-1:0] src_live;

  assign head = seq_head_ptr_i[PtrW-1:0];
  assign tail = seq_tail_ptr_i[PtrW-1:0];
  assign occupied_span = desc_ptr_q - head;
  assign visible_span = tail - head;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      logic [QueueIdxW-1:0] distance;
      distance = QueueIdxW'(entry) - head[QueueIdxW-1:0];
      occupied[entry] = PtrW'(distance) < occupied_span;
      visible[entry] = PtrW'(distance) < visible_span;
      // an entry not yet visible is taken to run
      dst_live[entry] = occupied[entry] && (!visible[entry] ||
          (seq_cmd_table_i[entry].run && !seq_data_complete_i[entry]));
      src_live[entry] = occupied[entry] && (!visible[entry] ||
          (seq_cmd_table_i[entry].run && !fetch_seq_src_done_i[entry]));
    end
  end

  assign cmd_occupied_o = occupied;
  assign cmd_dst_live_o = dst_live;
  assign cmd_src_live_o = src_live;
  assign desc_entry_o   = desc_ptr_q[QueueIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_ptr_q <= '0;
    end else if (desc_take_i) begin
      desc_ptr_q <= desc_ptr_q + 1'b1;
    end
  end

  // command ranges from the descriptor, in whole sectors
  logic [SectorCntW-1:0] desc_sectors;
  logic desc_reads_b;
  cmd_ranges_t desc_ranges;
  cmd_ranges_t [QueueDepth-1:0] cmd_ranges_q;

  // an oversized length is an invalid command that never runs, so its range is only clamped
  assign desc_sectors = (desc_i.length > 32'(MaxLenBytes)) ? SectorCntW'(MaxSectors) :
      SectorCntW'((desc_i.length[LenW-1:0] + LenW'(SectorBytes - 1)) >> SectorOffW);
  assign desc_reads_b = op_reads_b_vector(desc_i.opcode, desc_i.b_scalar);
  assign desc_ranges = '{
          src_a:
          make_range
          (
              desc_i.src_a_addr[AddrW-1:SectorOffW], desc_sectors, op_reads_a(desc_i.opcode)
          ),
          src_b: make_range(desc_i.src_b_addr[AddrW-1:SectorOffW], desc_sectors, desc_reads_b),
          dst: make_range(desc_i.dst_addr[AddrW-1:SectorOffW], desc_sectors, 1'b1)
      };

  always_ff @(posedge clk_i) begin
    if (desc_take_i) begin
      cmd_ranges_q[desc_ptr_q[QueueIdxW-1:0]] <= desc_ranges;
    end
  end

  // host ranges in flight or held
  logic [ReadBursts-1:0] read_active_q;
  logic [WriteBursts-1:0] write_active_q;
  host_range_t [ReadBursts-1:0] read_range_q;
  host_range_t [WriteBursts-1:0] write_range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q  <= '0;
      write_active_q <= '0;
    end else begin
      for (int burst = 0; burst < ReadBursts; burst++) begin
        if (read_alloc_i && (read_alloc_idx_i == ReadIdxW'(burst))) begin
          read_active_q[burst] <= 1'b1;
        end else if (read_release_i && (read_release_idx_i == ReadIdxW'(burst))) begin
          read_active_q[burst] <= 1'b0;
        end
      end
      for (int burst = 0; burst < WriteBursts; burst++) begin
        if (write_alloc_i && (write_alloc_idx_i == WriteIdxW'(burst))) begin
          write_active_q[burst] <= 1'b1;
        end else if (write_acked_i[burst]) begin
          write_active_q[burst] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_alloc_i) begin
      read_range_q[read_alloc_idx_i] <= '{
          page: read_alloc_page_i,
          first: read_alloc_first_i,
          last: read_alloc_last_i
      };
    end
    if (write_alloc_i) begin
      write_range_q[write_alloc_idx_i] <= '{
          page: write_alloc_page_i,
          first: write_alloc_first_i,
          last: write_alloc_last_i
      };
    end
  end

  assign read_active_o  = read_active_q;
  assign write_active_o = write_active_q;
  assign read_held_page_o = read_range_q[read_held_idx_i].page;
  assign read_held_first_o = read_range_q[read_held_idx_i].first;

  // checks of the two accept heads, every compare in parallel
  host_range_t read_check;
  host_range_t write_check;

  assign read_check = '{
          page: read_check_page_i,
          first: read_check_first_i,
          last: read_check_last_i
      };
  assign write_check = '{
          page: write_check_page_i,
          first: write_check_first_i,
          last: write_check_last_i
      };

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      read_wait_dst_o[entry] = read_check_cmds_i[entry] && dst_live[entry] &&
          cmd_overlap(cmd_ranges_q[entry].dst, read_check);
      write_wait_dst_o[entry] = dst_live[entry] &&
          cmd_overlap(cmd_ranges_q[entry].dst, write_check);
      write_wait_src_o[entry] = src_live[entry] &&
          (cmd_overlap(cmd_ranges_q[entry].src_a, write_check) ||
           cmd_overlap(cmd_ranges_q[entry].src_b, write_check));
    end
    for (int burst = 0; burst < WriteBursts; burst++) begin
      read_wait_write_o[burst] = read_check_writes_i[burst] && write_active_q[burst] &&
          host_overlap(write_range_q[burst], read_check);
      write_wait_write_o[burst] = write_check_writes_i[burst] && write_active_q[burst] &&
          host_overlap(write_range_q[burst], write_check);
    end
    for (int burst = 0; burst < ReadBursts; burst++) begin
      write_wait_read_o[burst] = write_check_reads_i[burst] && read_active_q[burst] &&
          host_overlap(read_range_q[burst], write_check);
    end
  end

  // host waits of a new command, compared one cycle after the hand-off
  logic new_valid_q;
  logic [QueueIdxW-1:0] new_entry_q;
  cmd_ranges_t new_ranges_q;
  logic [ReadBursts-1:0] new_reads_q;
  logic [WriteBursts-1:0] new_writes_q;
  logic [ReadBursts-1:0] new_wait_reads;
  logic [WriteBursts-1:0] new_wait_writes;
  logic [QueueDepth-1:0][ReadBursts-1:0] cmd_wait_reads_q;
  logic [QueueDepth-1:0][WriteBursts-1:0] cmd_wait_writes_q;
  logic [QueueDepth-1:0][ReadBursts-1:0] cmd_wait_reads_d;
  logic [QueueDepth-1:0][WriteBursts-1:0] cmd_wait_writes_d;
  logic [QueueDepth-1:0] cmd_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_valid_q <= 1'b0;
    end else begin
      new_valid_q <= desc_take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_take_i) begin
      new_entry_q  <= desc_ptr_q[QueueIdxW-1:0];
      new_ranges_q <= desc_ranges;
      new_reads_q  <= desc_reads_i;
      new_writes_q <= desc_writes_i;
    end
  end

  // a host read meets the destination, a host write any operand
  always_comb begin
    for (int burst = 0; burst < ReadBursts; burst++) begin
      new_wait_reads[burst] = new_reads_q[burst] && read_active_q[burst] &&
          cmd_overlap(new_ranges_q.dst, read_range_q[burst]);
    end
    for (int burst = 0; burst < WriteBursts; burst++) begin
      new_wait_writes[burst] = new_writes_q[burst] && write_active_q[burst] &&
          (cmd_overlap(new_ranges_q.dst, write_range_q[burst]) ||
           cmd_overlap(new_ranges_q.src_a, write_range_q[burst]) ||
           cmd_overlap(new_ranges_q.src_b, write_range_q[burst]));
    end
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (new_valid_q && (new_entry_q == QueueIdxW'(entry))) begin
        cmd_wait_reads_d[entry]  = new_wait_reads;
        cmd_wait_writes_d[entry] = new_wait_writes;
      end else begin
        cmd_wait_reads_d[entry]  = cmd_wait_reads_q[entry] & read_active_q;
        cmd_wait_writes_d[entry] = cmd_wait_writes_q[entry] & write_active_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_wait_reads_q <= '0;
      cmd_wait_writes_q <= '0;
      cmd_wait_q <= '0;
    end else begin
      cmd_wait_reads_q  <= cmd_wait_reads_d;
      cmd_wait_writes_q <= cmd_wait_writes_d;
      for (int entry = 0; entry < QueueDepth; entry++) begin
        cmd_wait_q[entry] <= (cmd_wait_reads_d[entry] != '0) || (cmd_wait_writes_d[entry] != '0);
      end
    end
  end

  assign host_seq_wait_o = cmd_wait_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // only run and the ranges come from the table, the rest is read by other units
  logic unused_table;
  assign unused_table = ^seq_cmd_table_i;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
