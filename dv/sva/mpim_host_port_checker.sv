module mpim_host_port_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned ReturnGranules = DefHostReturnGranules,
  parameter int unsigned WriteBursts = 16,
  parameter int unsigned ReadBursts = 128,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned HoldPieces = 4,
  localparam int unsigned WriteIdxW = $clog2(WriteBursts),
  localparam int unsigned ReadIdxW = $clog2(ReadBursts)
) (
  input logic clk_i,
  input logic rst_ni,

  /* verilator lint_off UNUSED */
  // only ids, lengths and wlast are modelled here
  input host_ax_t host_aw_i,
  input logic     host_aw_valid_i,
  input logic     host_aw_ready_o,
  input host_w_t  host_w_i,
  input logic     host_w_valid_i,
  input logic     host_w_ready_o,
  input host_b_t  host_b_o,
  input logic     host_b_valid_o,
  input logic     host_b_ready_i,
  input host_ax_t host_ar_i,
  input logic     host_ar_valid_i,
  /* verilator lint_on UNUSED */
  input logic     host_ar_ready_o,
  input host_r_t  host_r_o,
  input logic     host_r_valid_o,
  input logic     host_r_ready_i,

  input logic host_seq_desc_valid_o,
  input logic seq_host_desc_ready_i,
  input logic host_seq_desc_open_o,
  input logic regs_host_desc_hold_i,
  input logic desc_accept,

  input logic         [NumPorts-1:0] host_vp_ar_valid_o,
  input piece_req_t   [NumPorts-1:0] host_vp_ar_o,
  input logic         [NumPorts-1:0] vp_host_ar_ready_i,
  input logic         [NumPorts-1:0] vp_host_r_valid_i,
  input piece_rdata_t [NumPorts-1:0] vp_host_r_i,
  input logic         [NumPorts-1:0] host_vp_r_ready_o,
  input logic         [NumPorts-1:0] host_vp_aw_valid_o,
  input piece_req_t   [NumPorts-1:0] host_vp_aw_o,
  input logic         [NumPorts-1:0] vp_host_aw_ready_i,
  input logic         [NumPorts-1:0] host_vp_w_valid_o,
  input vault_w_t     [NumPorts-1:0] host_vp_w_o,
  input logic         [NumPorts-1:0] vp_host_w_ready_i,
  input logic         [NumPorts-1:0] vp_host_b_valid_i,
  input piece_wrsp_t  [NumPorts-1:0] vp_host_b_i,

  input logic host_regs_held_o,
  input logic host_regs_hold_event_o,

  // hazard filter
  input logic                                               racc_pop_pass,
  input logic                                               racc_issue_ok,
  input logic [            QueueDepth-1:0]                  racc_wait_dst,
  input logic [           WriteBursts-1:0]                  racc_wait_write,
  input logic                                               rhaz_valid_q,
  input logic                                               rhaz_blocked_q,
  input logic [            QueueDepth-1:0]                  rhaz_wait_dst_q,
  input logic [           WriteBursts-1:0]                  rhaz_wait_write_q,
  input logic                                               rhaz_fire,
  input logic                                               rhaz_to_hold,
  input logic [              ReadIdxW-1:0]                  rhaz_burst_q,
  input logic                                               hold_pick,
  input logic [              ReadIdxW-1:0]                  hold_pick_idx,
  input logic                                               hold_release,
  input logic                                               next_valid_q,
  input logic [              ReadIdxW-1:0]                  next_burst_q,
  input logic [            ReadBursts-1:0]                  hold_valid_q,
  input logic [            ReadBursts-1:0]                  hold_ready_q,
  input logic [            ReadBursts-1:0][ QueueDepth-1:0] hold_wait_dst_q,
  input logic [            ReadBursts-1:0][WriteBursts-1:0] hold_wait_write_q,
  input logic [            ReadBursts-1:0]                  read_issue_ready,
  input logic                                               read_accept,
  input logic                                               read_accept_pass,
  input logic [              ReadIdxW-1:0]                  read_accept_burst,
  input logic                                               read_issue_last,
  input logic                                               whaz_valid_q,
  input logic                                               whaz_blocked_q,
  input logic                                               whaz_fire,
  input logic [            QueueDepth-1:0]                  whaz_wait_dst_q,
  input logic [            QueueDepth-1:0]                  whaz_wait_src_q,
  input logic [            ReadBursts-1:0]                  whaz_wait_read_q,
  input logic [           WriteBursts-1:0]                  whaz_wait_write_q,
  input logic                                               piece_valid_q,
  input logic                                               piece_blocked_q,
  input logic                                               park,
  input logic                                               park_last,
  input logic                                               park_waiting,
  input logic                                               hold_fire,
  input logic [            HoldPieces-1:0]                  piece_hold_valid_q,
  input logic [            HoldPieces-1:0][  WriteIdxW-1:0] piece_hold_entry_q,
  input logic                                               write_b_load,
  input logic [             WriteIdxW-1:0]                  write_b_idx,
  input logic [            QueueDepth-1:0]                  hold_wait_dst,
  input logic [            QueueDepth-1:0]                  hold_wait_src,
  input logic [            ReadBursts-1:0]                  hold_wait_read,
  input logic [           WriteBursts-1:0]                  hold_wait_write,
  input logic [              NumPorts-1:0]                  skid_head_valid_q,
  input logic [              NumPorts-1:0]                  skid_spare_valid_q,
  input logic [              NumPorts-1:0]                  skid_pop,
  input logic                                               read_issue,
  input logic [$clog2(ReturnGranules)-1:0]                  read_issue_gran,
  input logic [                       2:0]                  read_issue_count,
  input logic [    $clog2(ReadBursts)-1:0]                  read_issue_burst,
  input logic                                               rbuf_launch,
  input logic                                               rbuf_launch_err,
  input logic [$clog2(ReturnGranules)-1:0]                  rbuf_launch_gran,
  input logic [    $clog2(ReadBursts)-1:0]                  rbuf_launch_burst,
  input logic                                               rbuf_launch_last,
  input logic [$clog2(ReturnGranules)-1:0]                  rbuf_ring_head,
  input logic [        ReturnGranules-1:0]                  rbuf_gran_owned,
  input logic [        ReturnGranules-1:0][            1:0] rbuf_gran_count,
  input logic [        ReturnGranules-1:0]                  rbuf_next_ready,
  input logic                                               rbuf_park_early,
  input logic                                               rbuf_issue_parked,
  input logic [            QueueDepth-1:0]                  cmd_dst_live,
  input logic [            QueueDepth-1:0]                  cmd_src_live,
  input logic [            ReadBursts-1:0]                  read_active,
  input logic [           WriteBursts-1:0]                  write_active
);

  localparam int unsigned NumPieces = 1 << HostPieceW;
  localparam int unsigned NumIds = 1 << HostIdW;
  localparam int unsigned PortW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // disable iff samples the reset as a synchronous term, the design's own use is asynchronous
  /* verilator lint_off SYNCASYNCNET */

  // host channel stability
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_b_valid_o && !host_b_ready_i |=> host_b_valid_o && $stable(
      host_b_o
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_r_valid_o && !host_r_ready_i |=> host_r_valid_o && $stable(
      host_r_o
  ));

  // descriptor acceptance and the apb write that holds it
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_accept |-> !regs_host_desc_hold_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_seq_desc_valid_o |-> host_seq_desc_open_o);

  // nothing is offered or taken in reset, sampled mid-cycle
  assert property (@(negedge clk_i)
      !rst_ni |-> !host_aw_ready_o && !host_w_ready_o && !host_ar_ready_o && !host_b_valid_o &&
      !host_r_valid_o && !host_seq_desc_valid_o && (host_vp_ar_valid_o == '0) &&
      (host_vp_aw_valid_o == '0) && (host_vp_w_valid_o == '0) && (host_vp_r_ready_o == '0));

  // an aw is taken only with its first w beat
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_aw_valid_i && host_aw_ready_o |-> host_w_valid_i && host_w_ready_o);

  // a descriptor is offered only when the sequencer takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_seq_desc_valid_o |-> seq_host_desc_ready_i);

  // an access leaves the hold state only when nothing it waits for is still live
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rhaz_fire |-> ((rhaz_wait_dst_q & cmd_dst_live) == '0) &&
      ((rhaz_wait_write_q & write_active) == '0));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_pick |-> hold_valid_q[hold_pick_idx] &&
      ((hold_wait_dst_q[hold_pick_idx] & cmd_dst_live) == '0) &&
      ((hold_wait_write_q[hold_pick_idx] & write_active) == '0) &&
      read_issue_ready[hold_pick_idx]);

  // a piece of a waiting write issues only on a clear compare of its own sector
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      whaz_fire && !whaz_blocked_q |-> ((whaz_wait_dst_q & cmd_dst_live) == '0) &&
      ((whaz_wait_src_q & cmd_src_live) == '0) && ((whaz_wait_read_q & read_active) == '0) &&
      ((whaz_wait_write_q & write_active) == '0));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      whaz_fire && whaz_blocked_q |-> piece_valid_q && !piece_blocked_q);

  // a parked write issues only once its own waits have cleared
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_fire |-> ((hold_wait_dst & cmd_dst_live) == '0) &&
      ((hold_wait_src & cmd_src_live) == '0) && ((hold_wait_read & read_active) == '0) &&
      ((hold_wait_write & write_active) == '0));

  // a write's b is merged only after every held piece of it has left its hold entry
  for (genvar hold = 0; hold < HoldPieces; hold++) begin : g_piece_hold
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_b_load |-> !(piece_hold_valid_q[hold] && (piece_hold_entry_q[hold] == write_b_idx)));
  end

  // only a piece that waits is parked
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      park |-> whaz_valid_q && whaz_blocked_q && piece_valid_q && piece_blocked_q);

  cover property (@(posedge clk_i) disable iff (!rst_ni) park);
  cover property (@(posedge clk_i) disable iff (!rst_ni) park && !park_last);
  cover property (@(posedge clk_i) disable iff (!rst_ni) whaz_fire && whaz_blocked_q);

  // an access that overlaps nothing and has no older read of its id left to issue is never held
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      racc_pop_pass && (racc_wait_dst == '0) && (racc_wait_write == '0) && racc_issue_ok |=>
      rhaz_valid_q && !rhaz_blocked_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rhaz_to_hold |-> rhaz_blocked_q);

  // a waiting read leaves the issue stage in the next cycle, into a hold entry of its own
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rhaz_valid_q && rhaz_blocked_q |=> !rhaz_valid_q || (rhaz_burst_q != $past(rhaz_burst_q)));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rhaz_to_hold |-> !hold_valid_q[rhaz_burst_q] &&
      !(next_valid_q && (next_burst_q == rhaz_burst_q)));

  // a ready held read moves up at once, and returns to issue as soon as the issue stage is free
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((hold_valid_q & hold_ready_q) != '0) && !next_valid_q |-> hold_pick);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_q && !rhaz_valid_q |-> hold_release);

  // held status follows the hold state
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hold_valid_q != '0) |=> host_regs_held_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hold_valid_q == '0) && !(rhaz_valid_q && rhaz_blocked_q) &&
      !(whaz_valid_q && whaz_blocked_q) && !park_waiting |=> !host_regs_held_o);

  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(hold_valid_q) > 4);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rhaz_to_hold && (rhaz_wait_dst_q == '0) && (rhaz_wait_write_q == '0));
  cover property (@(posedge clk_i) disable iff (!rst_ni) whaz_valid_q && whaz_blocked_q);
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_regs_hold_event_o);

  // piece channel stability
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        host_vp_ar_valid_o[port] && !vp_host_ar_ready_i[port] |=>
        host_vp_ar_valid_o[port] && $stable(
        host_vp_ar_o[port]
    ));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        host_vp_aw_valid_o[port] && !vp_host_aw_ready_i[port] |=>
        host_vp_aw_valid_o[port] && $stable(
        host_vp_aw_o[port]
    ));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        host_vp_w_valid_o[port] && !vp_host_w_ready_i[port] |=>
        host_vp_w_valid_o[port] && $stable(
        host_vp_w_o[port]
    ));

    // pieces go to the port of their sector and never cross it
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        host_vp_ar_valid_o[port] |->
        (host_vp_ar_o[port].addr[SectorOffW+:PortW] == PortW'(port)) &&
        (host_vp_ar_o[port].addr[5:0] == '0) &&
        ({1'b0, host_vp_ar_o[port].addr[7:5]} + {1'b0, host_vp_ar_o[port].len} < 4'd8));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        host_vp_aw_valid_o[port] |->
        (host_vp_aw_o[port].addr[SectorOffW+:PortW] == PortW'(port)) &&
        (host_vp_aw_o[port].addr[5:0] == '0) &&
        ({1'b0, host_vp_aw_o[port].addr[7:5]} + {1'b0, host_vp_aw_o[port].len} < 4'd8));
  end

  // return skids, the ready to a vault port falls only while its skid is full, and
  // rises at the first clock edge after reset
  logic [NumPorts-1:0][1:0] skid_count_q;
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        skid_count_q[port] <= skid_count_q[port] +
            2'(vp_host_r_valid_i[port] && host_vp_r_ready_o[port]) - 2'(skid_pop[port]);
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_skid
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        skid_count_q[port] == 2'(skid_head_valid_q[port]) + 2'(skid_spare_valid_q[port]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        skid_spare_valid_q[port] |-> skid_head_valid_q[port]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        skid_pop[port] |-> skid_head_valid_q[port]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q |-> host_vp_r_ready_o[port] == (skid_count_q[port] != 2'd2));
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        vp_host_r_valid_i[port] && !host_vp_r_ready_o[port]);
  end

  // one response per issued piece. A read piece is named by its first granule, which a later
  // piece can take again once that granule's host beat has left, while the earlier piece still
  // has beats due, so read beats are followed per granule.
  localparam int unsigned GranW = $clog2(ReturnGranules);

  function automatic logic [GranW-1:0] granule_of(piece_rdata_t beat);
    return GranW'(beat.piece) + GranW'(beat.beat[BeatIdxW-1:1]);
  endfunction

  logic [ReturnGranules-1:0] gran_held_q;
  logic [ReturnGranules-1:0][1:0] gran_due_q;
  logic [ReturnGranules-1:0][BeatIdxW-1:0] gran_len_q;
  logic [NumPieces-1:0][NumPorts-1:0] write_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gran_held_q <= '0;
      gran_due_q  <= '0;
      write_out_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (vp_host_r_valid_i[port] && host_vp_r_ready_o[port]) begin
          automatic host_piece_t piece = vp_host_r_i[port].piece;
          automatic logic [GranW-1:0] granule = granule_of(vp_host_r_i[port]);
          assert (gran_held_q[granule] &&
                  (gran_due_q[granule] == (vp_host_r_i[port].beat[0] ? 2'd1 : 2'd2)))
          else
            $error(
                "read beat %0d of piece %0d not due at granule %0d",
                vp_host_r_i[port].beat,
                piece,
                granule
            );
          assert (vp_host_r_i[port].last == (vp_host_r_i[port].beat == gran_len_q[granule]))
          else $error("read piece %0d last beat mismatch", piece);
          gran_due_q[granule] <= gran_due_q[granule] - 1'b1;
        end
        if (vp_host_b_valid_i[port]) begin
          assert (write_out_q[vp_host_b_i[port].piece][port])
          else
            $error(
                "write response for piece %0d on port %0d not outstanding",
                vp_host_b_i[port].piece,
                port
            );
          write_out_q[vp_host_b_i[port].piece][port] <= 1'b0;
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (host_vp_ar_valid_o[port] && vp_host_ar_ready_i[port]) begin
          for (int granule = 0; granule <= int'(host_vp_ar_o[port].len) / 2; granule++) begin
            automatic logic [GranW-1:0] taken = GranW'(host_vp_ar_o[port].piece) + GranW'(granule);
            assert (!gran_held_q[taken])
            else
              $error(
                  "read piece %0d takes granule %0d, which is still held",
                  host_vp_ar_o[port].piece,
                  taken
              );
            gran_held_q[taken] <= 1'b1;
            gran_due_q[taken]  <= 2'd2;
            gran_len_q[taken]  <= host_vp_ar_o[port].len;
          end
        end
        if (host_vp_aw_valid_o[port] && vp_host_aw_ready_i[port]) begin
          assert (!write_out_q[host_vp_aw_o[port].piece][port])
          else $error("write piece %0d issued twice on port %0d", host_vp_aw_o[port].piece, port);
          write_out_q[host_vp_aw_o[port].piece][port] <= 1'b1;
        end
      end
      if (rbuf_launch && !rbuf_launch_err) begin
        assert (gran_held_q[rbuf_launch_gran] && (gran_due_q[rbuf_launch_gran] == '0))
        else $error("granule %0d launched before both its vault beats arrived", rbuf_launch_gran);
        gran_held_q[rbuf_launch_gran] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (host_vp_ar_valid_o != '0) |-> (int'(host_vp_ar_o[0].piece) < ReturnGranules));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (host_vp_aw_valid_o != '0) |-> (host_vp_aw_o[0].piece < HostPieceW'(WriteBursts)));

  // return buffer contents. Every granule leaves in the order its burst took it, and
  // every host beat carries the two vault beats written to its granule. A cut-through
  // beat is launched and taken in one cycle, so launches are queued first.

  typedef struct {
    logic [HostDataW-1:0] data;
    logic err;
    logic zero;
  } host_beat_t;

  logic [ReturnGranules-1:0][1:0][VaultDataW-1:0] gran_data;
  logic [ReturnGranules-1:0][1:0] gran_err;
  int unsigned burst_grans[ReadBursts][$];
  host_beat_t beats_due[$];

  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int burst = 0; burst < ReadBursts; burst++) begin
        burst_grans[burst].delete();
      end
      beats_due.delete();
    end else begin
      if (rbuf_launch) begin
        automatic host_beat_t due;
        due.zero = rbuf_launch_err;
        due.err  = 1'b0;
        due.data = '0;
        if (!rbuf_launch_err) begin
          assert ((burst_grans[rbuf_launch_burst].size() != 0) &&
                  (burst_grans[rbuf_launch_burst][0] == int'(rbuf_launch_gran)))
          else
            $error(
                "granule %0d launched for burst %0d out of its order",
                rbuf_launch_gran,
                rbuf_launch_burst
            );
          if (burst_grans[rbuf_launch_burst].size() != 0) begin
            void'(burst_grans[rbuf_launch_burst].pop_front());
          end
          if (rbuf_launch_last) begin
            assert (burst_grans[rbuf_launch_burst].size() == 0)
            else $error("burst %0d ended with granules left", rbuf_launch_burst);
          end
          due.data = {gran_data[rbuf_launch_gran][1], gran_data[rbuf_launch_gran][0]};
          due.err  = gran_err[rbuf_launch_gran] != '0;
        end
        beats_due.push_back(due);
      end
      if (host_r_valid_o && host_r_ready_i) begin
        assert (beats_due.size() != 0)
        else $error("host r beat that the return buffer never launched");
        if (beats_due.size() != 0) begin
          automatic host_beat_t due = beats_due.pop_front();
          assert (due.zero || (host_r_o.data == due.data))
          else
            $error(
                "host r data of id %0d differs from the vault beats of its granule", host_r_o.id
            );
          assert ((host_r_o.resp == AxiRespSlvErr) == (due.zero || due.err))
          else $error("host r resp of id %0d differs from its vault beats", host_r_o.id);
        end
      end
      if (read_issue) begin
        for (int granule = 0; granule < int'(read_issue_count); granule++) begin
          burst_grans[read_issue_burst].push_back(
              (int'(read_issue_gran) + granule) % ReturnGranules);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (vp_host_r_valid_i[port] && host_vp_r_ready_o[port]) begin
        automatic logic [GranW-1:0] granule = granule_of(vp_host_r_i[port]);
        gran_data[granule][vp_host_r_i[port].beat[0]] <= vp_host_r_i[port].data;
        gran_err[granule][vp_host_r_i[port].beat[0]]  <= vp_host_r_i[port].err;
      end
    end
  end

  // granule owners. A piece issues with its granules ending at the ring head, and a granule
  // that holds vault beats or is marked as a burst's next one belongs to an issued piece.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_issue |-> GranW'(rbuf_ring_head - read_issue_gran) == GranW'(read_issue_count));

  for (genvar granule = 0; granule < ReturnGranules; granule++) begin : g_owner
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (rbuf_gran_count[granule] != '0) || rbuf_next_ready[granule] |->
        rbuf_gran_owned[granule]);
  end

  cover property (@(posedge clk_i) disable iff (!rst_ni) rbuf_park_early);
  cover property (@(posedge clk_i) disable iff (!rst_ni) rbuf_issue_parked);

  // Reads of one id issue their pieces in acceptance order. A read answered with an error
  // has no pieces and is left out.
  logic [HostIdW-1:0] read_id_of[ReadBursts];
  int unsigned read_unissued_id[NumIds][$];

  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        read_unissued_id[id].delete();
      end
    end else begin
      if (read_issue) begin
        automatic logic [HostIdW-1:0] id = read_id_of[read_issue_burst];
        assert ((read_unissued_id[id].size() != 0) &&
                (read_unissued_id[id][0] == int'(read_issue_burst)))
        else
          $error("read burst %0d of id %0d issues before an older read of its id", read_issue_burst,
                 id);
        if (read_issue_last && (read_unissued_id[id].size() != 0)) begin
          void'(read_unissued_id[id].pop_front());
        end
      end
      if (read_accept && read_accept_pass) begin
        read_id_of[read_accept_burst] = host_ar_i.id;
        read_unissued_id[host_ar_i.id].push_back(int'(read_accept_burst));
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // r and b in acceptance order per id, bursts of different ids may interleave
  int unsigned read_len_id[NumIds][$];
  int unsigned read_beat_id[NumIds];
  logic write_done_id[NumIds][$];
  logic [HostIdW-1:0] write_data_id[$];

  // queues of the id order model are updated in place
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        read_len_id[id].delete();
        write_done_id[id].delete();
        read_beat_id[id] = 0;
      end
      write_data_id.delete();
    end else begin
      if (host_r_valid_o && host_r_ready_i) begin
        assert (read_len_id[host_r_o.id].size() != 0)
        else $error("r for id %0d without an outstanding read", host_r_o.id);
        if (read_len_id[host_r_o.id].size() != 0) begin
          assert (host_r_o.last == (read_beat_id[host_r_o.id] == read_len_id[host_r_o.id][0]))
          else $error("r for id %0d out of order or rlast misplaced", host_r_o.id);
          read_beat_id[host_r_o.id] = read_beat_id[host_r_o.id] + 1;
          if (host_r_o.last) begin
            void'(read_len_id[host_r_o.id].pop_front());
            read_beat_id[host_r_o.id] = 0;
          end
        end
      end
      if (host_b_valid_o && host_b_ready_i) begin
        assert ((write_done_id[host_b_o.id].size() != 0) && write_done_id[host_b_o.id][0])
        else $error("b for id %0d before its write data or out of order", host_b_o.id);
        if (write_done_id[host_b_o.id].size() != 0) begin
          void'(write_done_id[host_b_o.id].pop_front());
        end
      end
      if (host_ar_valid_i && host_ar_ready_o) begin
        read_len_id[host_ar_i.id].push_back(int'(host_ar_i.len));
      end
      if (host_aw_valid_i && host_aw_ready_o) begin
        write_done_id[host_aw_i.id].push_back(1'b0);
        write_data_id.push_back(host_aw_i.id);
      end
      if (host_w_valid_i && host_w_ready_o && host_w_i.last && (write_data_id.size() != 0)) begin
        automatic logic [HostIdW-1:0] id = write_data_id.pop_front();
        for (int idx = 0; idx < write_done_id[id].size(); idx++) begin
          if (!write_done_id[id][idx]) begin
            write_done_id[id][idx] = 1'b1;
            break;
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind mpim_host_port mpim_host_port_checker #(
  .NumPorts(NumPorts),
  .ReturnGranules(ReturnGranules),
  .WriteBursts(WriteBursts),
  .ReadBursts(ReadBursts),
  .QueueDepth(QueueDepth)
) u_checker (
  .*,
  .racc_pop_pass(u_read.racc_pop_pass),
  .racc_issue_ok(u_read.racc_issue_ok),
  .rhaz_valid_q(u_read.rhaz_valid_q),
  .rhaz_blocked_q(u_read.rhaz_blocked_q),
  .rhaz_wait_dst_q(u_read.rhaz_wait_dst_q),
  .rhaz_wait_write_q(u_read.rhaz_wait_write_q),
  .rhaz_fire(u_read.rhaz_fire),
  .rhaz_to_hold(u_read.rhaz_to_hold),
  .rhaz_burst_q(u_read.rhaz_burst_q),
  .hold_pick(u_read.hold_pick),
  .hold_pick_idx(u_read.hold_pick_idx),
  .hold_release(u_read.hold_release),
  .next_valid_q(u_read.next_valid_q),
  .next_burst_q(u_read.next_burst_q),
  .hold_valid_q(u_read.hold_valid_q),
  .hold_ready_q(u_read.hold_ready_q),
  .hold_wait_dst_q(u_read.hold_wait_dst_q),
  .hold_wait_write_q(u_read.hold_wait_write_q),
  .read_issue_ready(u_read.issue_ready_i),
  .read_accept(u_read.accept_o),
  .read_accept_pass(u_read.accept_pass_o),
  .read_accept_burst(u_read.burst_idx_i),
  .read_issue_last(u_read.issue_last_o),
  .whaz_valid_q(u_write.whaz_valid_q),
  .whaz_blocked_q(u_write.whaz_blocked_q),
  .whaz_fire(u_write.whaz_fire),
  .whaz_wait_dst_q(u_write.whaz_wait_dst_q),
  .whaz_wait_src_q(u_write.whaz_wait_src_q),
  .whaz_wait_read_q(u_write.whaz_wait_read_q),
  .whaz_wait_write_q(u_write.whaz_wait_write_q),
  .piece_valid_q(u_write.piece_valid_q),
  .piece_blocked_q(u_write.piece_blocked_q),
  .park(u_write.park),
  .park_last(u_write.park_last),
  .park_waiting(u_write.park_waiting),
  .hold_fire(u_write.hold_fire),
  .piece_hold_valid_q(u_write.u_hold.valid_q),
  .piece_hold_entry_q(u_write.u_hold.entry_q),
  .write_b_load(u_write.u_rsp.b_load),
  .write_b_idx(u_write.u_rsp.b_idx),
  .hold_wait_dst(u_write.u_hold.wait_dst_q[u_write.u_hold.offer_idx]),
  .hold_wait_src(u_write.u_hold.wait_src_q[u_write.u_hold.offer_idx]),
  .hold_wait_read(u_write.u_hold.wait_read_q[u_write.u_hold.offer_idx]),
  .hold_wait_write(u_write.u_hold.wait_write_q[u_write.u_hold.offer_idx]),
  .skid_head_valid_q(u_rbuf.u_store.skid_head_valid_q),
  .skid_spare_valid_q(u_rbuf.u_store.skid_spare_valid_q),
  .skid_pop(u_rbuf.u_store.skid_pop),
  .read_issue(u_read.issue_o),
  .read_issue_gran(u_read.issue_gran_o),
  .read_issue_count(u_read.rhaz_beats),
  .read_issue_burst(u_read.issue_burst_o),
  .rbuf_launch(u_rbuf.launch),
  .rbuf_launch_err(u_rbuf.tgt_err_q),
  .rbuf_launch_gran(u_rbuf.tgt_gran_q),
  .rbuf_launch_burst(u_rbuf.tgt_burst_q),
  .rbuf_launch_last(u_rbuf.tgt_left_q == '0),
  .rbuf_ring_head(u_rbuf.ring_head_q),
  .rbuf_gran_owned(u_rbuf.gran_owned_q),
  .rbuf_gran_count(u_rbuf.gran_count_q),
  .rbuf_next_ready(u_rbuf.next_ready_q),
  .rbuf_park_early(u_rbuf.park_early),
  .rbuf_issue_parked(u_rbuf.issue_i && u_rbuf.burst_parked_early_q[u_rbuf.issue_burst_i])
);
