module mpim_host_write_hold
  import mpim_pkg::*;
  import mpim_host_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned ReadBursts = 32,
  parameter int unsigned WriteBursts = 16,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned Entries = 4,
  parameter int unsigned Beats = 4,
  localparam int unsigned EntryW = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned BeatW = $clog2(Beats),
  localparam int unsigned WriteIdxW = $clog2(WriteBursts),
  localparam int unsigned PortW = $clog2(NumPorts)
) (
  input logic clk_i,
  input logic rst_ni,

  // a waiting piece moves in, then its data follows beat by beat
  output logic                          park_ready_o,
  input  logic                          park_i,
  input  logic        [  WriteIdxW-1:0] park_entry_i,
  input  beat_addr_t                    park_addr_i,
  input  beats_t                        park_beats_i,
  input  logic        [ QueueDepth-1:0] park_wait_dst_i,
  input  logic        [ QueueDepth-1:0] park_wait_src_i,
  input  logic        [ ReadBursts-1:0] park_wait_read_i,
  input  logic        [WriteBursts-1:0] park_wait_write_i,
  input  logic                          fill_i,
  input  host_wbeat_t                   fill_beat_i,
  output logic                          fill_done_o,

  // waits clear as commands and host accesses complete
  input logic [ QueueDepth-1:0] cmd_dst_live_i,
  input logic [ QueueDepth-1:0] cmd_src_live_i,
  input logic [ ReadBursts-1:0] read_active_i,
  input logic [WriteBursts-1:0] write_active_i,

  // pieces whose waits have cleared
  output logic                       offer_o,
  output logic       [WriteIdxW-1:0] offer_entry_o,
  output beat_addr_t                 offer_addr_o,
  output logic       [          1:0] offer_beats_m1_o,
  output logic       [    PortW-1:0] offer_port_o,
  output logic       [   EntryW-1:0] offer_hold_o,
  input  logic                       keep_i,
  input  logic                       fire_i,

  // w data of the streamed piece, and its end
  input  logic        [EntryW-1:0] read_hold_i,
  input  logic        [ BeatW-1:0] read_beat_i,
  output host_wbeat_t              read_beat_o,
  input  logic                     release_i,
  input  logic        [EntryW-1:0] release_hold_i,

  output logic [WriteBursts-1:0] owed_o,
  output logic                   waiting_o
);

  // entry state
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] filled_q;
  logic [Entries-1:0] issued_q;
  logic [Entries-1:0] ready_q;
  logic [Entries-1:0][WriteIdxW-1:0] entry_q;
  beat_addr_t [Entries-1:0] addr_q;
  logic [Entries-1:0][1:0] beats_m1_q;
  logic [Entries-1:0][QueueDepth-1:0] wait_dst_q;
  logic [Entries-1:0][QueueDepth-1:0] wait_src_q;
  logic [Entries-1:0][ReadBursts-1:0] wait_read_q;
  logic [Entries-1:0][WriteBursts-1:0] wait_write_q;
  logic [Entries-1:0][QueueDepth-1:0] wait_dst_d;
  logic [Entries-1:0][QueueDepth-1:0] wait_src_d;
  logic [Entries-1:0][ReadBursts-1:0] wait_read_d;
  logic [Entries-1:0][WriteBursts-1:0] wait_write_d;

  // fill of the newest entry
  logic fill_active_q;
  logic [EntryW-1:0] fill_hold_q;
  logic [BeatW-1:0] fill_beat_q;
  beats_t fill_left_q;
  logic fill_last;

  logic free_any;
  logic [EntryW-1:0] free_idx;
  logic offer_any;
  logic [EntryW-1:0] offer_idx;
  logic [EntryW-1:0] offer_pick;
  logic [EntryW-1:0] offer_idx_q;

  // lowest free entry, and the lowest ready entry to issue
  always_comb begin
    free_any   = 1'b0;
    free_idx   = '0;
    offer_any  = 1'b0;
    offer_pick = '0;
    for (int hold = Entries - 1; hold >= 0; hold--) begin
      if (!valid_q[hold]) begin
        free_any = 1'b1;
        free_idx = EntryW'(hold);
      end
      if (valid_q[hold] && filled_q[hold] && ready_q[hold] && !issued_q[hold]) begin
        offer_any  = 1'b1;
        offer_pick = EntryW'(hold);
      end
    end
  end

  // a piece on show keeps its entry until it is taken
  assign offer_idx = keep_i ? offer_idx_q : offer_pick;

  always_ff @(posedge clk_i) begin
    offer_idx_q <= offer_idx;
  end

  assign park_ready_o = free_any && !fill_active_q;
  assign fill_last = fill_i && (fill_left_q == BeatsW'(1));
  assign fill_done_o = fill_last;
  assign waiting_o = (valid_q & ~ready_q) != '0;

  // waits
  always_comb begin
    for (int hold = 0; hold < Entries; hold++) begin
      if (park_i && (free_idx == EntryW'(hold))) begin
        wait_dst_d[hold]   = park_wait_dst_i & cmd_dst_live_i;
        wait_src_d[hold]   = park_wait_src_i & cmd_src_live_i;
        wait_read_d[hold]  = park_wait_read_i & read_active_i;
        wait_write_d[hold] = park_wait_write_i & write_active_i;
      end else begin
        wait_dst_d[hold]   = wait_dst_q[hold] & cmd_dst_live_i;
        wait_src_d[hold]   = wait_src_q[hold] & cmd_src_live_i;
        wait_read_d[hold]  = wait_read_q[hold] & read_active_i;
        wait_write_d[hold] = wait_write_q[hold] & write_active_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      filled_q <= '0;
      issued_q <= '0;
      ready_q <= '0;
      wait_dst_q <= '0;
      wait_src_q <= '0;
      wait_read_q <= '0;
      wait_write_q <= '0;
      fill_active_q <= 1'b0;
    end else begin
      wait_dst_q   <= wait_dst_d;
      wait_src_q   <= wait_src_d;
      wait_read_q  <= wait_read_d;
      wait_write_q <= wait_write_d;
      for (int hold = 0; hold < Entries; hold++) begin
        ready_q[hold] <= (wait_dst_d[hold] == '0) && (wait_src_d[hold] == '0) &&
            (wait_read_d[hold] == '0) && (wait_write_d[hold] == '0);
        if (park_i && (free_idx == EntryW'(hold))) begin
          valid_q[hold]  <= 1'b1;
          filled_q[hold] <= 1'b0;
          issued_q[hold] <= 1'b0;
        end else begin
          if (fill_last && (fill_hold_q == EntryW'(hold))) begin
            filled_q[hold] <= 1'b1;
          end
          if (fire_i && (offer_idx == EntryW'(hold))) begin
            issued_q[hold] <= 1'b1;
          end
          if (release_i && (release_hold_i == EntryW'(hold))) begin
            valid_q[hold] <= 1'b0;
          end
        end
      end
      if (park_i) begin
        fill_active_q <= 1'b1;
      end else if (fill_last) begin
        fill_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_i) begin
      fill_hold_q <= free_idx;
      fill_beat_q <= '0;
      fill_left_q <= park_beats_i;
    end else if (fill_i) begin
      fill_beat_q <= fill_beat_q + 1'b1;
      fill_left_q <= fill_left_q - 1'b1;
    end
    for (int hold = 0; hold < Entries; hold++) begin
      if (park_i && (free_idx == EntryW'(hold))) begin
        entry_q[hold]    <= park_entry_i;
        addr_q[hold]     <= park_addr_i;
        beats_m1_q[hold] <= 2'(park_beats_i - 1'b1);
      end
    end
  end

  // data, one flop array per entry to stay below the flow's memory limit
  host_wbeat_t [Entries-1:0] entry_beat;

  for (genvar hold = 0; hold < Entries; hold++) begin : g_data
    host_wbeat_t [Beats-1:0] data_q;

    always_ff @(posedge clk_i) begin
      if (fill_i && (fill_hold_q == EntryW'(hold))) begin
        data_q[fill_beat_q] <= fill_beat_i;
      end
    end

    assign entry_beat[hold] = data_q[read_beat_i];
  end

  assign read_beat_o = entry_beat[read_hold_i];

  // writes with a piece still to issue
  always_comb begin
    owed_o = '0;
    for (int hold = 0; hold < Entries; hold++) begin
      if (valid_q[hold] && !issued_q[hold]) begin
        owed_o[entry_q[hold]] = 1'b1;
      end
    end
  end

  // issue
  assign offer_o = offer_any;
  assign offer_entry_o = entry_q[offer_idx];
  assign offer_addr_o = addr_q[offer_idx];
  assign offer_beats_m1_o = beats_m1_q[offer_idx];
  assign offer_port_o = addr_q[offer_idx][2+:PortW];
  assign offer_hold_o = offer_idx;

endmodule
