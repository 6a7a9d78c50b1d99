module mpim_wb_walker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned Port = 0,
  localparam int unsigned QueueIdxW = $clog2(QueueDepth),
  localparam int unsigned PortSelW = $clog2(NumPorts),
  localparam int unsigned WriteErrKeyW = SectorIdxW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // entries as seen by every port
  input logic         [ QueueIdxW-1:0]                  head_entry_i,
  input logic         [QueueDepth-1:0]                  entry_visible_i,
  input logic         [QueueDepth-1:0]                  entry_arrive_i,
  input logic         [QueueDepth-1:0]                  entry_known_i,
  input logic         [QueueDepth-1:0]                  entry_run_i,
  input logic         [QueueDepth-1:0]                  entry_work_i,
  input logic         [QueueDepth-1:0]                  entry_fill_i,
  input sector_addr_t [QueueDepth-1:0]                  entry_dst_i,
  input logic         [QueueDepth-1:0][ SectorCntW-1:0] entry_sectors_i,
  input logic         [QueueDepth-1:0][   SectorOffW:0] entry_last_bytes_i,
  input logic         [QueueDepth-1:0][   PortSelW-1:0] entry_bank_delta_i,

  // d sectors of this port in command order
  output logic                 item_valid_o,
  input  logic                 item_ready_i,
  output logic [QueueIdxW-1:0] item_entry_o,
  output round_t               item_round_o,
  output sector_idx_t          item_sector_o,
  output port_idx_t            item_bank_o,
  output operand_e             item_operand_o,
  output sector_addr_t         item_addr_o,
  output logic                 item_last_o,
  output logic [ SectorOffW:0] item_last_bytes_o,

  // sectors that will not be written, and write responses
  input logic                 drop_valid_i,
  input logic [QueueIdxW-1:0] drop_entry_i,
  input logic                 release_valid_i,
  input logic [QueueIdxW-1:0] release_entry_i,
  input logic                 b_valid_i,
  input logic [QueueIdxW-1:0] b_entry_i,
  input sector_idx_t          b_sector_i,
  input logic                 b_err_i,

  // per-entry progress of this port
  output logic [QueueDepth-1:0]                   walker_done_o,
  output logic [QueueDepth-1:0][WriteErrKeyW-1:0] walker_err_key_o
);

  localparam int unsigned Rounds = MaxSectors / NumPorts;
  localparam int unsigned CountW = $clog2(Rounds + 1);
  localparam int unsigned OpenW = $clog2(2 * Rounds + 1);

  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [PortSelW-1:0] port_sel_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [OpenW-1:0] open_t;
  typedef logic [WriteErrKeyW-1:0] err_key_t;

  // entries still to be walked on this port
  logic [QueueDepth-1:0] pending_q;
  logic [QueueDepth-1:0] candidate;
  logic [QueueDepth-1:0] from_head;
  logic [QueueDepth-1:0] candidate_upper;
  logic pick_any;
  entry_t pick_entry;
  logic pick_take;

  assign candidate = pending_q & entry_run_i;

  assign from_head = {QueueDepth{1'b1}} << head_entry_i;
  assign candidate_upper = candidate & from_head;

  // oldest candidate, entries from the head upward before those that wrapped
  always_comb begin
    pick_any   = 1'b0;
    pick_entry = '0;
    for (int entry = QueueDepth - 1; entry >= 0; entry--) begin
      if (candidate[entry]) begin
        pick_any   = 1'b1;
        pick_entry = entry_t'(entry);
      end
    end
    for (int entry = QueueDepth - 1; entry >= 0; entry--) begin
      if (candidate_upper[entry]) begin
        pick_entry = entry_t'(entry);
      end
    end
  end

  // next entry, picked while the current one is walked
  logic next_valid_q;
  entry_t next_entry_q;
  logic current_load;

  assign pick_take = pick_any && (!next_valid_q || current_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_entry_q <= '0;
    end else if (!next_valid_q || current_load) begin
      next_valid_q <= pick_any;
      if (pick_any) begin
        next_entry_q <= pick_entry;
      end
    end
  end

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_pending
    logic picked;

    assign picked = pick_take && (pick_entry == entry_t'(entry));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[entry] <= 1'b0;
      end else begin
        pending_q[entry] <= entry_visible_i[entry] && entry_run_i[entry]
                            && ((pending_q[entry] && !picked)
                                || (entry_arrive_i[entry] && entry_work_i[entry]));
      end
    end
  end

  // first sector of the next entry on this port
  port_sel_t next_offset;
  sector_addr_t next_dst;
  logic [SectorCntW-1:0] next_sectors;
  logic next_extra;
  count_t next_count;
  port_sel_t next_bank;

  assign next_dst = entry_dst_i[next_entry_q];
  assign next_sectors = entry_sectors_i[next_entry_q];
  assign next_offset = port_sel_t'(Port) - next_dst[PortSelW-1:0];
  assign next_extra = (next_offset < next_sectors[PortSelW-1:0]);
  assign next_count = entry_run_i[next_entry_q]
                      ? count_t'(next_sectors >> PortSelW) + count_t'(next_extra) : '0;
  assign next_bank = entry_fill_i[next_entry_q] ? port_sel_t'(Port)
                                                : port_sel_t'(Port) + entry_bank_delta_i[next_entry_q];

  // current entry, one sector per cycle
  count_t left_q;
  entry_t current_entry_q;
  round_t round_q;
  sector_idx_t sector_q;
  sector_addr_t addr_q;
  port_sel_t bank_q;
  logic fill_q;
  logic [SectorCntW-1:0] sectors_q;
  logic [SectorOffW:0] last_bytes_q;
  logic emit;

  assign item_valid_o = (left_q != '0);
  assign emit = item_valid_o && item_ready_i;
  assign current_load = next_valid_q && ((left_q == '0) || ((left_q == count_t'(1)) && emit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else if (current_load) begin
      left_q <= next_count;
    end else if (emit) begin
      left_q <= left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (current_load) begin
      current_entry_q <= next_entry_q;
      round_q <= '0;
      sector_q <= sector_idx_t'(next_offset);
      addr_q <= next_dst + sector_addr_t'(next_offset);
      bank_q <= next_bank;
      fill_q <= entry_fill_i[next_entry_q];
      sectors_q <= next_sectors;
      last_bytes_q <= entry_last_bytes_i[next_entry_q];
    end else if (emit) begin
      round_q <= round_q + 1'b1;
      sector_q <= sector_q + sector_idx_t'(NumPorts);
      addr_q <= addr_q + sector_addr_t'(NumPorts);
    end
  end

  assign item_entry_o = current_entry_q;
  assign item_round_o = round_q;
  assign item_sector_o = sector_q;
  assign item_bank_o = port_idx_t'(bank_q);
  assign item_operand_o = fill_q ? OperandD : OperandA;
  assign item_addr_o = addr_q;
  assign item_last_o = ((SectorCntW'(sector_q) + 1'b1) == sectors_q);
  assign item_last_bytes_o = last_bytes_q;

  // Per-entry open writes and first write error. A sector stays open for its
  // write response and for its slot release, and a dropped sector closes both.
  open_t [QueueDepth-1:0] open_q;
  logic [QueueDepth-1:0] err_valid_q;
  sector_idx_t [QueueDepth-1:0] err_sector_q;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic add;
    logic b_here;
    logic drop_here;
    logic release_here;
    logic err_take;
    open_t added;
    open_t closed;

    assign add = current_load && (next_entry_q == entry_t'(entry));
    assign b_here = b_valid_i && (b_entry_i == entry_t'(entry));
    assign drop_here = drop_valid_i && (drop_entry_i == entry_t'(entry));
    assign release_here = release_valid_i && (release_entry_i == entry_t'(entry));
    assign err_take = b_here && b_err_i && (!err_valid_q[entry] || (b_sector_i < err_sector_q[entry]));
    assign added = add ? (open_t'(next_count) << 1) : '0;
    assign closed = open_t'(b_here) + open_t'(release_here) + (open_t'(drop_here) << 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[entry] <= '0;
        err_valid_q[entry] <= 1'b0;
        err_sector_q[entry] <= '0;
      end else if (entry_arrive_i[entry]) begin
        open_q[entry] <= '0;
        err_valid_q[entry] <= 1'b0;
      end else begin
        if (add || b_here || drop_here || release_here) begin
          open_q[entry] <= open_q[entry] + added - closed;
        end
        if (err_take) begin
          err_valid_q[entry] <= 1'b1;
          err_sector_q[entry] <= b_sector_i;
        end
      end
    end

    assign walker_done_o[entry] = entry_known_i[entry] && !pending_q[entry]
                                  && !(next_valid_q && (next_entry_q == entry_t'(entry)))
                                  && (open_q[entry] == '0);
    assign walker_err_key_o[entry] = (entry_known_i[entry] && err_valid_q[entry])
                                     ? {1'b0, err_sector_q[entry]} : '1;
  end

endmodule
