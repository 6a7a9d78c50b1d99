module mpim_host_rbuf
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned Granules = DefHostReturnGranules,
  parameter int unsigned Bursts = 32,
  localparam int unsigned GranW = $clog2(Granules),
  localparam int unsigned BurstW = $clog2(Bursts),
  localparam int unsigned PortW = $clog2(NumPorts),
  localparam int unsigned BeatAddrW = PortW + 2
) (
  input logic clk_i,
  input logic rst_ni,

  // granules taken at the ring head as each piece is put on show
  output logic [GranW-1:0] ring_head_o,
  output logic [      3:0] ring_room_o,
  input  logic             reserve_i,
  input  logic [      2:0] reserve_count_i,

  // pieces issued to the vault ports
  input logic              issue_i,
  input logic [ GranW-1:0] issue_gran_i,
  input logic              issue_first_i,
  input logic              issue_last_i,
  input logic [BurstW-1:0] issue_burst_i,

  // host read bursts in acceptance order
  output logic                 burst_free_o,
  output logic [   BurstW-1:0] burst_alloc_idx_o,
  input  logic                 burst_alloc_i,
  input  logic [  HostIdW-1:0] burst_id_i,
  input  logic                 burst_err_i,
  input  logic [          7:0] burst_beats_m1_i,
  input  logic [BeatAddrW-1:0] burst_addr_i,
  output logic [   Bursts-1:0] issue_ready_o,
  output logic                 burst_release_o,
  output logic [   BurstW-1:0] burst_release_idx_o,

  // piece data from the vault ports
  input  logic         [NumPorts-1:0] vp_host_r_valid_i,
  input  piece_rdata_t [NumPorts-1:0] vp_host_r_i,
  output logic         [NumPorts-1:0] host_vp_r_ready_o,

  // host read data
  output host_r_t host_r_o,
  output logic    host_r_valid_o,
  input  logic    host_r_ready_i
);

  localparam int unsigned NumBanks = 8;
  // three entries cover the ram read in flight, so a beat can launch in every cycle
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef logic [GranW-1:0] gran_t;
  typedef logic [BurstW-1:0] burst_t;
  typedef logic [BeatAddrW-1:0] beat_addr_t;

  // granules: ring occupancy, vault beats written (0, 1 or 2), errors, the burst whose
  // piece issued on it until its host beat leaves, and the next granule of every burst
  // that is the oldest of its id and not the target
  gran_t ring_head_q;
  logic reserve_q;
  gran_t reserve_gran_q;
  logic [2:0] reserve_count_q;
  logic [Granules-1:0] gran_busy_q;
  logic [Granules-1:0][1:0] gran_count_q;
  logic [Granules-1:0] gran_err_q;
  logic [Granules-1:0] gran_owned_q;
  burst_t [Granules-1:0] gran_burst_q;
  logic [Granules-1:0] next_ready_q;
  logic [Granules-1:0] gran_issue;

  // granule of the last launch, cleared one cycle later
  logic [Granules-1:0] gran_clear_q;

  // bursts
  logic [Bursts-1:0] burst_err_q;
  logic [Bursts-1:0] burst_started_q;
  logic [Bursts-1:0] burst_parked_early_q;
  logic [Bursts-1:0][7:0] burst_left_q;
  gran_t [Bursts-1:0] burst_gran_q;
  beat_addr_t [Bursts-1:0] burst_addr_q;
  logic [Bursts-1:0] burst_head;
  logic [Bursts-1:0] burst_promote;
  logic [Bursts-1:0][HostIdW-1:0] burst_id;
  logic burst_release;
  burst_t burst_release_idx;
  burst_t burst_alloc_idx;
  gran_t promote_gran;
  logic promote_any;

  // skid heads and the beats written from them
  logic [NumPorts-1:0] head_valid;
  piece_rdata_t [NumPorts-1:0] head;
  gran_t [NumPorts-1:0] head_gran;
  logic [NumBanks-1:0] fill_valid;
  gran_t [NumBanks-1:0] fill_gran;
  logic [NumBanks-1:0] fill_err;
  logic [NumBanks-1:0] write_busy;
  beat_data_t [NumBanks-1:0] bank_rdata;

  // next host beat, registered so that the cut-through path starts from flops
  logic tgt_valid_q;
  burst_t tgt_burst_q;
  gran_t tgt_gran_q;
  beat_addr_t tgt_addr_q;
  logic [7:0] tgt_left_q;
  logic tgt_err_q;
  logic [HostIdW-1:0] tgt_id_q;
  logic [PortW-1:0] tgt_port;
  logic tgt_stalled;
  logic tgt_in_match;
  /* verilator lint_off UNUSEDSIGNAL */
  // the granule comes from the store and the last beat from the burst length
  piece_rdata_t tgt_in;
  /* verilator lint_on UNUSEDSIGNAL */
  gran_t tgt_in_gran;

  // the target granule's ownership and fill, kept beside it
  logic tgt_mine_q;
  logic tgt_full_q;
  logic tgt_load_q;
  logic tgt_mine_d;
  logic tgt_full_d;
  logic tgt_load_d;
  logic here_full;
  logic here_fill;
  logic here_issue;
  gran_t next_gran;
  logic next_owned;
  logic next_full;
  burst_t next_burst;
  logic next_mine;
  logic next_fill;
  logic next_issue;
  logic wait_mine;

  logic [Granules-1:0] cand_ready;
  logic [Bursts-1:0] cand_err;
  logic [Bursts-1:0] cand_wait;
  logic [Granules-1:0] ready_grant;
  gran_t ready_gran;
  burst_t ready_burst;
  logic ready_any;
  burst_t err_idx;
  logic err_any;
  burst_t wait_idx;
  logic wait_any;
  burst_t pick_idx;
  logic pick_any;
  logic pick_take;
  logic [Bursts-1:0] tgt_burst_mask;

  // first beat of a burst arriving while the target waits
  logic [NumPorts-1:0] arrive_port;
  logic [NumPorts-1:0] arrive_first;
  logic arrive_any;
  logic [PortW-1:0] arrive_idx;
  gran_t arrive_gran;
  burst_t arrive_burst;
  logic tgt_movable;
  logic retarget;
  logic park;
  logic park_owned;
  logic park_early;

  logic tgt_valid_d;
  burst_t tgt_burst_d;
  gran_t tgt_gran_d;
  beat_addr_t tgt_addr_d;
  logic [7:0] tgt_left_d;
  logic tgt_err_d;
  logic [HostIdW-1:0] tgt_id_d;

  // cut-through capture of the low half
  beat_data_t low_q;
  logic low_err_q;
  logic low_valid_q;
  gran_t low_gran_q;
  logic low_capture;

  // launch of one host beat
  logic space_ok;
  logic launch_ram;
  logic launch_cut;
  logic launch_zero;
  logic launch;
  logic launch_free;
  logic ram_pending_q;
  logic ram_err_q;
  logic ram_last_q;
  logic [HostIdW-1:0] ram_id_q;
  logic [1:0] ram_pair_q;
  host_r_t cut_beat;
  logic cut_bypass;

  logic out_push;
  host_r_t out_push_data;
  logic out_valid;
  host_r_t out_head;
  /* verilator lint_off UNUSED */
  // space is checked before a launch, counting the ram read in flight
  logic out_push_ready;
  /* verilator lint_on UNUSED */
  logic [OutCountW-1:0] out_count;

  // skid buffers and the return ram
  mpim_host_rbuf_store #(
    .NumPorts(NumPorts),
    .Granules(Granules)
  ) u_store (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .vp_host_r_valid_i(vp_host_r_valid_i),
    .vp_host_r_i(vp_host_r_i),
    .host_vp_r_ready_o(host_vp_r_ready_o),
    .head_valid_o(head_valid),
    .head_o(head),
    .head_gran_o(head_gran),
    .cut_i(launch_cut),
    .cut_port_i(tgt_port),
    .fill_valid_o(fill_valid),
    .fill_gran_o(fill_gran),
    .fill_err_o(fill_err),
    .write_busy_o(write_busy),
    .read_i(launch && launch_ram),
    .read_gran_i(tgt_gran_q),
    .rdata_o(bank_rdata)
  );

  // bursts in acceptance order per id
  mpim_host_order #(
    .Entries(Bursts)
  ) u_order (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .free_valid_o(burst_free_o),
    .free_idx_o(burst_alloc_idx),
    .alloc_i(burst_alloc_i),
    .alloc_id_i(burst_id_i),
    .alloc_issued_i(burst_err_i),
    .issued_i(issue_i && issue_last_i),
    .issued_idx_i(issue_burst_i),
    .release_i(burst_release),
    .release_idx_i(burst_release_idx),
    .head_o(burst_head),
    .id_o(burst_id),
    .promote_o(burst_promote),
    .issue_ready_o(issue_ready_o)
  );

  assign burst_alloc_idx_o = burst_alloc_idx;
  assign burst_release_o = burst_release;
  assign burst_release_idx_o = burst_release_idx;

  // ring of granules, taken in piece order and freed as each host beat leaves
  always_comb begin
    for (int granule = 0; granule < 4; granule++) begin
      ring_room_o[granule] = !gran_busy_q[ring_head_q+GranW'(granule)];
    end
  end

  assign ring_head_o = ring_head_q;

  // A reservation marks its granules busy one cycle after the head moves, so that the late
  // reserve from the vault port handshake meets only the head adder. The room test looks
  // ahead of the head, and a granule is launched no earlier than two cycles after it is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_head_q <= '0;
      reserve_q <= 1'b0;
    end else begin
      reserve_q <= reserve_i;
      if (reserve_i) begin
        ring_head_q <= ring_head_q + GranW'(reserve_count_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve_i) begin
      reserve_gran_q  <= ring_head_q;
      reserve_count_q <= reserve_count_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gran_busy_q <= '0;
    end else begin
      for (int granule = 0; granule < Granules; granule++) begin
        if (reserve_q && (GranW'(granule - int'(reserve_gran_q)) < GranW'(reserve_count_q))) begin
          gran_busy_q[granule] <= 1'b1;
        end else if (launch_free && (tgt_gran_q == GranW'(granule))) begin
          gran_busy_q[granule] <= 1'b0;
        end
      end
    end
  end

  // A launched granule's busy bit clears at the launch, but its count, owner and ready mark
  // clear one cycle later, so that the launch drives few flops. It is kept out of the ready
  // candidates in that cycle. No fill or issue can reach it before the clear, because its
  // piece is complete and a new piece issues no earlier than one cycle after it reserves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gran_clear_q <= '0;
    end else begin
      for (int granule = 0; granule < Granules; granule++) begin
        gran_clear_q[granule] <= launch_free && (tgt_gran_q == GranW'(granule));
      end
    end
  end

  // granule state. A fill can only come from the two banks of its granule.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gran_count_q <= '0;
      gran_err_q <= '0;
    end else begin
      for (int granule = 0; granule < Granules; granule++) begin
        logic [1:0] bank_low;
        logic hit;
        logic hit_err;
        bank_low = 2'(granule);
        hit = 1'b0;
        hit_err = 1'b0;
        for (int half = 0; half < 2; half++) begin
          if (fill_valid[{bank_low, 1'(half)}] &&
              (fill_gran[{bank_low, 1'(half)}] == GranW'(granule))) begin
            hit = 1'b1;
            hit_err = hit_err || fill_err[{bank_low, 1'(half)}];
          end
        end
        if (gran_clear_q[granule]) begin
          gran_count_q[granule] <= '0;
          gran_err_q[granule] <= 1'b0;
        end else if (hit) begin
          gran_count_q[granule] <= gran_count_q[granule] + 1'b1;
          gran_err_q[granule] <= gran_err_q[granule] || hit_err;
        end
      end
    end
  end

  // owner of each granule, written for the whole piece as it issues. The piece's granules
  // end at the ring head, because the next piece takes its granules no earlier than this issue.
  always_comb begin
    for (int granule = 0; granule < Granules; granule++) begin
      gran_issue[granule] = issue_i &&
          (GranW'(granule - int'(issue_gran_i)) < GranW'(ring_head_q - issue_gran_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gran_owned_q <= '0;
    end else begin
      for (int granule = 0; granule < Granules; granule++) begin
        if (gran_issue[granule]) begin
          gran_owned_q[granule] <= 1'b1;
        end else if (gran_clear_q[granule]) begin
          gran_owned_q[granule] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_alloc_i) begin
      burst_err_q[burst_alloc_idx] <= burst_err_i;
    end
    for (int granule = 0; granule < Granules; granule++) begin
      if (gran_issue[granule]) begin
        gran_burst_q[granule] <= issue_burst_i;
      end
    end
  end

  // progress of a burst, written back when the target leaves it part way
  always_ff @(posedge clk_i) begin
    for (int burst = 0; burst < Bursts; burst++) begin
      if (burst_alloc_i && (burst_alloc_idx == BurstW'(burst))) begin
        burst_left_q[burst] <= burst_beats_m1_i;
        burst_addr_q[burst] <= burst_addr_i;
      end else if (park && (tgt_burst_q == BurstW'(burst))) begin
        burst_left_q[burst] <= tgt_left_q;
        burst_addr_q[burst] <= tgt_addr_q;
      end
      if (issue_i && issue_first_i && (issue_burst_i == BurstW'(burst))) begin
        burst_gran_q[burst] <= issue_gran_i;
      end else if (park && (tgt_burst_q == BurstW'(burst))) begin
        burst_gran_q[burst] <= tgt_gran_q;
      end
    end
  end

  // an error burst has no pieces and is started when it is accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_started_q <= '0;
      burst_parked_early_q <= '0;
    end else begin
      for (int burst = 0; burst < Bursts; burst++) begin
        if (burst_alloc_i && (burst_alloc_idx == BurstW'(burst))) begin
          burst_started_q[burst] <= burst_err_i;
        end else if (issue_i && issue_first_i && (issue_burst_i == BurstW'(burst))) begin
          burst_started_q[burst] <= 1'b1;
        end

        // left on a granule that its next piece has not yet taken
        if (burst_alloc_i && (burst_alloc_idx == BurstW'(burst))) begin
          burst_parked_early_q[burst] <= 1'b0;
        end else if (issue_i && (issue_burst_i == BurstW'(burst))) begin
          burst_parked_early_q[burst] <= 1'b0;
        end else if (park_early && (tgt_burst_q == BurstW'(burst))) begin
          burst_parked_early_q[burst] <= 1'b1;
        end
      end
    end
  end

  // next granules: set when a first piece issues for the oldest read of its id, when a
  // started burst becomes the oldest of its id, when the target leaves a burst part way on
  // its own granule, or when the piece that such a burst was left waiting for issues
  always_comb begin
    promote_any  = 1'b0;
    promote_gran = '0;
    for (int burst = 0; burst < Bursts; burst++) begin
      if (burst_promote[burst] && burst_started_q[burst] && !burst_err_q[burst]) begin
        promote_any  = 1'b1;
        promote_gran = promote_gran | burst_gran_q[burst];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_ready_q <= '0;
    end else begin
      for (int granule = 0; granule < Granules; granule++) begin
        if (issue_i && issue_first_i && (issue_gran_i == GranW'(granule))) begin
          next_ready_q[granule] <= burst_head[issue_burst_i] || burst_promote[issue_burst_i];
        end else if (gran_clear_q[granule]) begin
          next_ready_q[granule] <= 1'b0;
        end else if ((promote_any && (promote_gran == GranW'(granule))) ||
                     (park && park_owned && (tgt_gran_q == GranW'(granule))) ||
                     (issue_i && burst_parked_early_q[issue_burst_i] &&
                      (issue_gran_i == GranW'(granule)))) begin
          next_ready_q[granule] <= 1'b1;
        end
      end
    end
  end

  // next burst to target, the current target excluded: a burst whose next host beat is
  // in the buffer, then an error burst, then the lowest burst that waits for its data.
  // The target's granule is excluded only while the target owns it.
  assign tgt_burst_mask = tgt_valid_q ? (Bursts'(1) << tgt_burst_q) : '0;

  always_comb begin
    for (int granule = 0; granule < Granules; granule++) begin
      cand_ready[granule] = next_ready_q[granule] && gran_count_q[granule][1] &&
          !gran_clear_q[granule] && !(tgt_valid_q && (tgt_gran_q == GranW'(granule)) && tgt_mine_q);
    end
    for (int burst = 0; burst < Bursts; burst++) begin
      cand_err[burst] = burst_head[burst] && burst_started_q[burst] && !tgt_burst_mask[burst] &&
          burst_err_q[burst];
      cand_wait[burst] = burst_head[burst] && burst_started_q[burst] && !tgt_burst_mask[burst] &&
          !burst_err_q[burst];
    end
  end

  mpim_rr_arb #(
    .NumReq(Granules)
  ) u_ready_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(cand_ready),
    .advance_i(pick_take),
    .grant_o(ready_grant),
    .grant_idx_o(ready_gran),
    .grant_valid_o(ready_any)
  );

  // and-or select on the one-hot grant, beside the index encode
  always_comb begin
    ready_burst = '0;
    for (int granule = 0; granule < Granules; granule++) begin
      if (ready_grant[granule]) begin
        ready_burst = ready_burst | gran_burst_q[granule];
      end
    end
  end

  always_comb begin
    err_any  = 1'b0;
    err_idx  = '0;
    wait_any = 1'b0;
    wait_idx = '0;
    for (int burst = Bursts - 1; burst >= 0; burst--) begin
      if (cand_err[burst]) begin
        err_any = 1'b1;
        err_idx = BurstW'(burst);
      end
      if (cand_wait[burst]) begin
        wait_any = 1'b1;
        wait_idx = BurstW'(burst);
      end
    end
  end

  assign pick_any = ready_any || err_any;
  assign pick_idx = ready_any ? ready_burst : (err_any ? err_idx : wait_idx);

  // the lowest port whose head is the first beat of a ready lead granule, as a one-hot
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      arrive_port[port] = head_valid[port] && (head[port].beat == '0) &&
          next_ready_q[head[port].piece[GranW-1:0]] &&
          !(tgt_valid_q && (head[port].piece[GranW-1:0] == tgt_gran_q) && tgt_mine_q);
    end
    arrive_first = arrive_port & ~(arrive_port - 1'b1);
    arrive_any   = arrive_port != '0;
    arrive_idx   = '0;
    arrive_gran  = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (arrive_first[port]) begin
        arrive_idx  = arrive_idx | PortW'(port);
        arrive_gran = arrive_gran | head[port].piece[GranW-1:0];
      end
    end
  end

  assign arrive_burst = gran_burst_q[arrive_gran];

  // launch from the registered target. A half of the target granule at its port is the
  // target's own only while the target owns the granule, and then the low half comes first.
  // The fill of a granule picked as waiting is loaded in the cycle after the pick, in which
  // the target neither reads the ram nor gives way.
  assign tgt_port = tgt_addr_q[2+:PortW];
  assign tgt_in = head[tgt_port];
  assign tgt_in_gran = head_gran[tgt_port];
  assign tgt_in_match = tgt_valid_q && !tgt_err_q && head_valid[tgt_port] &&
      (tgt_in_gran == tgt_gran_q);
  assign tgt_stalled = tgt_valid_q && !tgt_err_q && !tgt_load_q && !tgt_full_q &&
      !(tgt_in_match && tgt_mine_q);

  assign space_ok = (out_count + OutCountW'(ram_pending_q)) < OutCountW'(OutDepth);

  assign launch_zero = tgt_valid_q && tgt_err_q && !ram_pending_q;

  assign launch_ram = tgt_valid_q && !tgt_err_q && tgt_full_q &&
      !write_busy[{tgt_gran_q[1:0], 1'b0}] && !write_busy[{tgt_gran_q[1:0], 1'b1}];

  // the high half is taken straight from the port, the low half was captured a beat earlier
  assign launch_cut = space_ok && tgt_in_match && tgt_mine_q && tgt_in.beat[0] &&
      !ram_pending_q && low_valid_q && (low_gran_q == tgt_gran_q);

  assign launch = space_ok && (launch_zero || launch_ram || launch_cut);
  assign launch_free = launch && !tgt_err_q;
  assign burst_release = launch && (tgt_left_q == '0);
  assign burst_release_idx = tgt_burst_q;

  // target granule, after this cycle's fill and issue
  assign here_full = gran_count_q[tgt_gran_q][1];
  assign here_fill = fill_valid[{tgt_gran_q[1:0], 1'b1}] &&
      (fill_gran[{tgt_gran_q[1:0], 1'b1}] == tgt_gran_q);
  assign here_issue = issue_i && (issue_burst_i == tgt_burst_q) &&
      (GranW'(tgt_gran_q - issue_gran_i) < GranW'(ring_head_q - issue_gran_i));

  // the granule after it, for a launch with beats left. Its owner is compared after the
  // select, and the result meets the launch at the register.
  assign next_gran = tgt_gran_q + 1'b1;
  assign next_owned = gran_owned_q[next_gran];
  assign next_burst = gran_burst_q[next_gran];
  assign next_full = gran_count_q[next_gran][1];
  assign next_mine = next_owned && (next_burst == tgt_burst_q);
  assign next_fill = fill_valid[{next_gran[1:0], 1'b1}] &&
      (fill_gran[{next_gran[1:0], 1'b1}] == next_gran);
  assign next_issue = issue_i && (issue_burst_i == tgt_burst_q) &&
      (GranW'(next_gran - issue_gran_i) < GranW'(ring_head_q - issue_gran_i));

  // A waiting burst owns its next granule unless it was parked before its piece took it.
  // A ready granule is full and owned, and the granule of an arriving first beat is owned
  // and not yet full.
  assign wait_mine = !burst_parked_early_q[wait_idx] ||
      (issue_i && (issue_burst_i == wait_idx));

  // target update. A target whose next granule is incomplete, with no half of it at the
  // port, gives way to a ready burst or to an arriving one. Bursts of different ids then
  // interleave, a host beat never waits for another id's late upper half, and a burst
  // longer than the buffer never blocks the bursts whose granules it waits for.
  assign tgt_movable = !tgt_valid_q || tgt_stalled;

  always_comb begin
    tgt_valid_d = tgt_valid_q;
    tgt_burst_d = tgt_burst_q;
    tgt_gran_d = tgt_gran_q;
    tgt_addr_d = tgt_addr_q;
    tgt_left_d = tgt_left_q;
    tgt_err_d = tgt_err_q;
    tgt_id_d = tgt_id_q;
    tgt_mine_d = tgt_mine_q || here_issue;
    tgt_full_d = tgt_mine_q && ((tgt_load_q ? here_full : tgt_full_q) || here_fill);
    tgt_load_d = 1'b0;
    pick_take = 1'b0;
    retarget = 1'b0;
    if (launch && (tgt_left_q != '0)) begin
      tgt_left_d = tgt_left_q - 1'b1;
      tgt_gran_d = next_gran;
      tgt_addr_d = tgt_addr_q + 1'b1;
      tgt_mine_d = next_mine || next_issue;
      tgt_full_d = next_mine && (next_full || next_fill);
    end else if (tgt_movable && !pick_any && arrive_any) begin
      // cut through a burst whose first beat arrives now
      retarget = 1'b1;
      tgt_valid_d = 1'b1;
      tgt_burst_d = arrive_burst;
      tgt_gran_d = arrive_gran;
      tgt_addr_d = burst_addr_q[arrive_burst];
      tgt_left_d = burst_left_q[arrive_burst];
      tgt_err_d = 1'b0;
      tgt_id_d = burst_id[arrive_burst];
      tgt_mine_d = 1'b1;
      tgt_full_d = 1'b0;
    end else if ((launch || !tgt_valid_q) ? (pick_any || wait_any) : (tgt_stalled && pick_any))
    begin
      pick_take = 1'b1;
      tgt_valid_d = 1'b1;
      tgt_burst_d = pick_idx;
      tgt_gran_d = ready_any ? ready_gran : burst_gran_q[pick_idx];
      tgt_addr_d = burst_addr_q[pick_idx];
      tgt_left_d = burst_left_q[pick_idx];
      tgt_err_d = burst_err_q[pick_idx];
      tgt_id_d = burst_id[pick_idx];
      tgt_mine_d = ready_any || (!err_any && wait_mine);
      tgt_full_d = ready_any;
      tgt_load_d = !ready_any && !err_any && wait_mine;
    end else if (launch) begin
      tgt_valid_d = 1'b0;
      tgt_mine_d = 1'b0;
      tgt_full_d = 1'b0;
    end
  end

  // a target left without its last beat keeps its place in the burst table. It marks its
  // granule ready only once its own piece holds it, since an older read may still own it.
  assign park = tgt_valid_q && !launch && (retarget || pick_take);
  assign park_owned = tgt_mine_q || (issue_i && (issue_burst_i == tgt_burst_q));
  assign park_early = park && !park_owned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tgt_valid_q <= 1'b0;
      tgt_mine_q <= 1'b0;
      tgt_full_q <= 1'b0;
      tgt_load_q <= 1'b0;
    end else begin
      tgt_valid_q <= tgt_valid_d;
      tgt_mine_q <= tgt_mine_d;
      tgt_full_q <= tgt_full_d;
      tgt_load_q <= tgt_load_d;
    end
  end

  always_ff @(posedge clk_i) begin
    tgt_burst_q <= tgt_burst_d;
    tgt_gran_q <= tgt_gran_d;
    tgt_addr_q <= tgt_addr_d;
    tgt_left_q <= tgt_left_d;
    tgt_err_q <= tgt_err_d;
    tgt_id_q <= tgt_id_d;
  end

  // capture of the low half
  assign low_capture = tgt_in_match && tgt_mine_q && !tgt_in.beat[0];

  always_ff @(posedge clk_i) begin
    if (retarget) begin
      low_q <= head[arrive_idx].data;
      low_err_q <= head[arrive_idx].err;
      low_gran_q <= arrive_gran;
    end else if (low_capture) begin
      low_q <= tgt_in.data;
      low_err_q <= tgt_in.err;
      low_gran_q <= tgt_gran_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else if (retarget || low_capture || launch) begin
      low_valid_q <= retarget || low_capture;
    end
  end

  // ram read in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_pending_q <= 1'b0;
    end else begin
      ram_pending_q <= launch && launch_ram;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch && launch_ram) begin
      ram_id_q <= tgt_id_q;
      ram_last_q <= (tgt_left_q == '0);
      ram_err_q <= gran_err_q[tgt_gran_q];
      ram_pair_q <= tgt_gran_q[1:0];
    end
  end

  // host r, a cut-through beat bypasses the empty output fifo
  assign cut_beat = '{
          id: tgt_id_q,
          data: {tgt_in.data, low_q},
          resp: (low_err_q || tgt_in.err) ? AxiRespSlvErr : AxiRespOkay,
          last: (tgt_left_q == '0)
      };
  assign cut_bypass = launch_cut && !out_valid && host_r_ready_i;

  always_comb begin
    out_push = 1'b0;
    out_push_data = '0;
    if (ram_pending_q) begin
      out_push = 1'b1;
      out_push_data.id = ram_id_q;
      out_push_data.data = {bank_rdata[{ram_pair_q, 1'b1}], bank_rdata[{ram_pair_q, 1'b0}]};
      out_push_data.resp = ram_err_q ? AxiRespSlvErr : AxiRespOkay;
      out_push_data.last = ram_last_q;
    end else if (launch_cut) begin
      out_push = !cut_bypass;
      out_push_data = cut_beat;
    end else if (launch && launch_zero) begin
      out_push = 1'b1;
      out_push_data.id = tgt_id_q;
      out_push_data.resp = AxiRespSlvErr;
      out_push_data.last = (tgt_left_q == '0);
    end
  end

  mpim_fifo #(
    .data_t(host_r_t),
    .Depth (OutDepth)
  ) u_out_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(out_push),
    .push_data_i(out_push_data),
    .push_ready_o(out_push_ready),
    .pop_valid_o(out_valid),
    .pop_data_o(out_head),
    .pop_ready_i(host_r_ready_i),
    .count_o(out_count)
  );

  assign host_r_valid_o = out_valid || launch_cut;
  assign host_r_o = out_valid ? out_head : cut_beat;

endmodule
