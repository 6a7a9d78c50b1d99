module mpim_host_order
  import mpim_pkg::*;
#(
  parameter int unsigned Entries = 32,
  localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // allocation, lowest free entry first. An entry allocated as issued has no pieces.
  output logic               free_valid_o,
  output logic [   IdxW-1:0] free_idx_o,
  input  logic               alloc_i,
  input  logic [HostIdW-1:0] alloc_id_i,
  input  logic               alloc_issued_i,

  // every piece of an entry issued
  input logic            issued_i,
  input logic [IdxW-1:0] issued_idx_i,

  // release of a finished entry
  input logic            release_i,
  input logic [IdxW-1:0] release_idx_i,

  // entry state, the entries that become the oldest of their id in this cycle, and
  // the entries whose older entries of the same id have all issued their pieces
  output logic [Entries-1:0]              head_o,
  output logic [Entries-1:0][HostIdW-1:0] id_o,
  output logic [Entries-1:0]              promote_o,
  output logic [Entries-1:0]              issue_ready_o
);

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] tail_q;
  logic [Entries-1:0] wait_q;
  logic [Entries-1:0] issue_tail_q;
  logic [Entries-1:0] issued_q;
  logic [Entries-1:0] issue_wait_q;
  logic [Entries-1:0] issue_wait_d;
  logic [Entries-1:0][HostIdW-1:0] id_q;
  logic [Entries-1:0][IdxW-1:0] prev_q;
  logic [Entries-1:0][IdxW-1:0] issue_prev_q;
  logic [Entries-1:0] alloc_entry;
  logic [Entries-1:0] release_entry;
  logic [Entries-1:0] issued_entry;
  logic [Entries-1:0] id_equal;
  logic [Entries-1:0] tail_match;
  logic [Entries-1:0] issue_tail_match;
  logic [Entries-1:0] issue_tail_pending;
  logic link_valid;
  logic [IdxW-1:0] link_idx;
  logic [IdxW-1:0] issue_link_idx;
  logic issue_link_wait;
  logic alloc_pieces;

  assign head_o = valid_q & ~wait_q;
  assign id_o   = id_q;
  assign alloc_pieces = alloc_i && !alloc_issued_i;

  // lowest free entry
  always_comb begin
    free_valid_o = 1'b0;
    free_idx_o   = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_valid_o = 1'b1;
        free_idx_o   = IdxW'(entry);
      end
    end
  end

  // entry decodes
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      alloc_entry[entry]   = alloc_i && (free_idx_o == IdxW'(entry));
      release_entry[entry] = release_i && (release_idx_i == IdxW'(entry));
      issued_entry[entry]  = issued_i && (issued_idx_i == IdxW'(entry));
    end
  end

  // Links of the new entry, to the tail and the issue tail of its id, each skipped when it
  // leaves in this cycle. An id has at most one of each among the valid entries, so every
  // match vector is one-hot and its index is the or of the matching indices. This keeps
  // alloc_id_i off any priority chain or index mux.
  always_comb begin
    link_idx = '0;
    issue_link_idx = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      id_equal[entry] = id_q[entry] == alloc_id_i;
      tail_match[entry] = id_equal[entry] && valid_q[entry] && tail_q[entry] &&
          !release_entry[entry];
      issue_tail_match[entry] = id_equal[entry] && valid_q[entry] && issue_tail_q[entry] &&
          !release_entry[entry];
      issue_tail_pending[entry] = issue_tail_match[entry] && !issued_q[entry] &&
          !issued_entry[entry];
      link_idx = link_idx | ({IdxW{tail_match[entry]}} & IdxW'(entry));
      issue_link_idx = issue_link_idx | ({IdxW{issue_tail_match[entry]}} & IdxW'(entry));
    end
  end

  assign link_valid = |tail_match;
  assign issue_link_wait = |issue_tail_pending;

  // Issue order within an id, so that a read never takes return space ahead of an older
  // read of its id that is still held. Entries without pieces stay out of this chain,
  // because they never issue and would otherwise release the read behind them early.
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      issue_wait_d[entry] = issue_wait_q[entry] &&
          !(issued_i && (issue_prev_q[entry] == issued_idx_i));
    end
  end

  assign issue_ready_o = valid_q & ~issue_wait_d;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      promote_o[entry] = release_i && wait_q[entry] && (prev_q[entry] == release_idx_i);
    end
  end

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tail_q <= '0;
      wait_q <= '0;
      issue_tail_q <= '0;
      issued_q <= '0;
      issue_wait_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (alloc_entry[entry]) begin
          valid_q[entry] <= 1'b1;
          tail_q[entry] <= 1'b1;
          wait_q[entry] <= link_valid;
          issue_tail_q[entry] <= !alloc_issued_i;
          issued_q[entry] <= alloc_issued_i;
          issue_wait_q[entry] <= !alloc_issued_i && issue_link_wait;
        end else begin
          issue_wait_q[entry] <= issue_wait_d[entry];
          if (issued_entry[entry]) begin
            issued_q[entry] <= 1'b1;
          end
          if (release_entry[entry]) begin
            valid_q[entry] <= 1'b0;
          end
          if (alloc_i && tail_match[entry]) begin
            tail_q[entry] <= 1'b0;
          end
          if (alloc_pieces && issue_tail_match[entry]) begin
            issue_tail_q[entry] <= 1'b0;
          end
          if (promote_o[entry]) begin
            wait_q[entry] <= 1'b0;
          end
        end
      end
    end
  end

  // id and predecessors
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (alloc_entry[entry]) begin
        id_q[entry] <= alloc_id_i;
        prev_q[entry] <= link_idx;
        issue_prev_q[entry] <= issue_link_idx;
      end
    end
  end

endmodule
