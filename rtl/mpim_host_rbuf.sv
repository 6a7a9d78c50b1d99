module mpim_host_rbuf
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned Slots = 32,
  parameter int unsigned Bursts = 32,
  localparam int unsigned SlotW = $clog2(Slots),
  localparam int unsigned BurstW = $clog2(Bursts),
  localparam int unsigned PortW = $clog2(NumPorts)
) (
  input logic clk_i,
  input logic rst_ni,

  // slot reservation and piece issue
  output logic [Slots-1:0] slot_free_o,
  output logic [  SlotW:0] slot_avail_o,
  input  logic             reserve_i,
  input  logic [  SlotW:0] reserve_count_i,
  input  logic             issue_i,
  input  logic [SlotW-1:0] issue_slot_i,
  input  logic [PortW-1:0] issue_port_i,
  input  logic [      1:0] issue_beats_m1_i,
  input  logic             issue_link_i,
  input  logic [SlotW-1:0] issue_prev_slot_i,

  // host read bursts in acceptance order, started by their first piece
  output logic               burst_free_o,
  output logic [ BurstW-1:0] burst_alloc_idx_o,
  input  logic               burst_alloc_i,
  input  logic [HostIdW-1:0] burst_id_i,
  input  logic               burst_err_i,
  input  logic [        7:0] burst_beats_m1_i,
  input  logic               burst_start_i,
  input  logic [ BurstW-1:0] burst_start_idx_i,
  input  logic [  SlotW-1:0] burst_start_slot_i,
  output logic               burst_release_o,
  output logic [ BurstW-1:0] burst_release_idx_o,

  // piece data from the vault ports
  input  logic         [NumPorts-1:0] vp_host_r_valid_i,
  input  piece_rdata_t [NumPorts-1:0] vp_host_r_i,
  output logic         [NumPorts-1:0] host_vp_r_ready_o,

  // host read data
  output host_r_t host_r_o,
  output logic    host_r_valid_o,
  input  logic    host_r_ready_i
);

  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned BeatCntW = BeatIdxW + 1;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [BurstW-1:0] burst_t;

  // slot table
  logic [Slots-1:0] slot_free_q;
  logic [SlotW:0] slot_avail_q;
  logic [Slots-1:0][BeatCntW-1:0] slot_count_q;
  logic [Slots-1:0][1:0] slot_beats_m1_q;
  logic [Slots-1:0][BeatsPerSector-1:0] slot_err_q;
  slot_t [Slots-1:0] slot_next_q;
  logic [Slots-1:0] slot_next_valid_q;
  logic [Slots-1:0][PortW-1:0] slot_port_q;
  logic [Slots-1:0] slot_lead_q;
  burst_t [Slots-1:0] slot_burst_q;
  logic [Slots-1:0] lead_ready_q;
  logic [Slots-1:0][7:0] slot_lead_left_q;
  logic [Slots-1:0][HostIdW-1:0] slot_lead_id_q;

  // burst table
  logic [Bursts-1:0] burst_err_q;
  logic [Bursts-1:0] burst_started_q;
  logic [Bursts-1:0][7:0] burst_beats_m1_q;
  slot_t [Bursts-1:0] burst_head_q;
  logic [Bursts-1:0] burst_head;
  logic [Bursts-1:0][HostIdW-1:0] burst_id;
  logic burst_release;
  burst_t burst_release_idx;
  burst_t burst_alloc_idx;

  // skid heads and the beats written from them
  logic [NumPorts-1:0] head_valid;
  piece_rdata_t [NumPorts-1:0] head;
  slot_t [NumPorts-1:0] in_slot;
  logic [NumBanks-1:0] fill_valid;
  slot_t [NumBanks-1:0] fill_slot;
  beat_idx_t [NumBanks-1:0] fill_beat;
  logic [NumBanks-1:0] fill_err;
  logic [NumBanks-1:0] write_busy;
  logic [Slots-1:0] slot_fill;
  beat_data_t [NumBanks-1:0] bank_rdata;

  // next host beat, registered so that the cut-through path starts from flops
  logic tgt_valid_q;
  logic tgt_started_q;
  burst_t tgt_burst_q;
  slot_t tgt_slot_q;
  logic [PortW-1:0] tgt_port_q;
  logic [1:0] tgt_beat_q;
  logic [7:0] tgt_left_q;
  logic tgt_err_q;
  logic [HostIdW-1:0] tgt_id_q;
  logic [BankW-1:0] tgt_low_bank;
  logic [BankW-1:0] tgt_high_bank;
  logic [BeatCntW-1:0] tgt_count;
  logic tgt_piece_end;
  logic tgt_next_ok;
  logic tgt_in_valid;
  logic tgt_in_match;
  /* verilator lint_off UNUSED */
  // piece ends are known from the slot table
  piece_rdata_t tgt_in;
  /* verilator lint_on UNUSED */

  logic [Bursts-1:0] cand_ready;
  logic [Bursts-1:0] cand_wait;
  /* verilator lint_off UNUSED */
  // the arbiter index is used, its one-hot grant is not
  logic [Bursts-1:0] ready_grant;
  /* verilator lint_on UNUSED */
  burst_t ready_idx;
  logic ready_any;
  burst_t wait_idx;
  logic wait_any;
  burst_t pick_idx;
  logic pick_take;
  logic [Bursts-1:0] tgt_burst_mask;

  // first beat of a burst arriving while the target is free to move
  logic [NumPorts-1:0] arrive_port;
  logic [NumPorts-1:0] arrive_first;
  logic arrive_any;
  logic [PortW-1:0] arrive_idx;
  slot_t arrive_slot;
  burst_t arrive_burst;
  logic tgt_movable;
  logic retarget;

  logic tgt_valid_d;
  logic tgt_started_d;
  burst_t tgt_burst_d;
  slot_t tgt_slot_d;
  logic [1:0] tgt_beat_d;
  logic [7:0] tgt_left_d;
  logic tgt_err_d;
  logic [HostIdW-1:0] tgt_id_d;
  logic [PortW-1:0] tgt_port_d;

  // cut-through capture of the low half
  beat_data_t low_q;
  logic low_err_q;
  logic low_valid_q;
  slot_t low_slot_q;
  logic [1:0] low_beat_q;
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
  logic ram_slot_odd_q;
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

  assign slot_free_o  = slot_free_q;
  assign slot_avail_o = slot_avail_q;


  // skid buffers and the return ram
  mpim_host_rbuf_store #(
    .NumPorts(NumPorts),
    .Slots(Slots)
  ) u_store (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .vp_host_r_valid_i(vp_host_r_valid_i),
    .vp_host_r_i(vp_host_r_i),
    .host_vp_r_ready_o(host_vp_r_ready_o),
    .head_valid_o(head_valid),
    .head_o(head),
    .slot_count_i(slot_count_q),
    .cut_i(launch_cut),
    .cut_port_i(tgt_port_q),
    .fill_valid_o(fill_valid),
    .fill_slot_o(fill_slot),
    .fill_beat_o(fill_beat),
    .fill_err_o(fill_err),
    .write_busy_o(write_busy),
    .read_i(launch && launch_ram),
    .read_slot_i(tgt_slot_q),
    .read_pair_i(tgt_beat_q),
    .rdata_o(bank_rdata)
  );

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      in_slot[port] = head[port].piece[SlotW-1:0];
    end
  end

  always_comb begin
    slot_fill = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (fill_valid[bank]) begin
        slot_fill[fill_slot[bank]] = 1'b1;
      end
    end
    if (launch_cut) begin
      slot_fill[tgt_slot_q] = 1'b1;
    end
  end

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
    .release_i(burst_release),
    .release_idx_i(burst_release_idx),
    .head_o(burst_head),
    .id_o(burst_id)
  );

  assign burst_alloc_idx_o = burst_alloc_idx;
  assign burst_release_o = burst_release;
  assign burst_release_idx_o = burst_release_idx;

  always_ff @(posedge clk_i) begin
    if (burst_alloc_i) begin
      burst_err_q[burst_alloc_idx] <= burst_err_i;
      burst_beats_m1_q[burst_alloc_idx] <= burst_beats_m1_i;
    end
    if (burst_start_i) begin
      burst_head_q[burst_start_idx_i] <= burst_start_slot_i;
    end
  end

  // an error burst has no pieces and is started when it is accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_started_q <= '0;
    end else begin
      for (int burst = 0; burst < Bursts; burst++) begin
        if (burst_alloc_i && (burst_alloc_idx == BurstW'(burst))) begin
          burst_started_q[burst] <= burst_err_i;
        end else if (burst_start_i && (burst_start_idx_i == BurstW'(burst))) begin
          burst_started_q[burst] <= 1'b1;
        end
      end
    end
  end

  // next burst to target, the current target excluded
  assign tgt_burst_mask = tgt_valid_q ? (Bursts'(1) << tgt_burst_q) : '0;

  always_comb begin
    for (int burst = 0; burst < Bursts; burst++) begin
      cand_ready[burst] = burst_head[burst] && burst_started_q[burst] && !tgt_burst_mask[burst] &&
          (burst_err_q[burst] || (slot_count_q[burst_head_q[burst]] >= BeatCntW'(2)));
      cand_wait[burst] = burst_head[burst] && burst_started_q[burst] && !tgt_burst_mask[burst] &&
          !burst_err_q[burst];
    end
  end

  mpim_rr_arb #(
    .NumReq(Bursts)
  ) u_ready_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(cand_ready),
    .advance_i(pick_take),
    .grant_o(ready_grant),
    .grant_idx_o(ready_idx),
    .grant_valid_o(ready_any)
  );

  always_comb begin
    wait_any = 1'b0;
    wait_idx = '0;
    for (int burst = Bursts - 1; burst >= 0; burst--) begin
      if (cand_wait[burst]) begin
        wait_any = 1'b1;
        wait_idx = BurstW'(burst);
      end
    end
  end

  assign pick_idx = ready_any ? ready_idx : wait_idx;

  // a lead slot is ready to take the target once its burst heads its id, one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_ready_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        lead_ready_q[slot] <= slot_lead_q[slot] && !slot_free_q[slot] &&
            burst_head[slot_burst_q[slot]];
      end
    end
  end

  // the lowest arriving port as a one-hot, so that its slot is an and-or select
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      arrive_port[port] = head_valid[port] && lead_ready_q[in_slot[port]] &&
          (slot_count_q[in_slot[port]] == '0) && (in_slot[port] != tgt_slot_q);
    end
    arrive_first = arrive_port & ~(arrive_port - 1'b1);
    arrive_any   = arrive_port != '0;
    arrive_idx   = '0;
    arrive_slot  = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (arrive_first[port]) begin
        arrive_idx  = arrive_idx | PortW'(port);
        arrive_slot = arrive_slot | in_slot[port];
      end
    end
  end

  assign arrive_burst = slot_burst_q[arrive_slot];

  // launch from the registered target
  assign tgt_low_bank = {tgt_slot_q[0], 1'b0};
  assign tgt_high_bank = {tgt_slot_q[0], 1'b1};
  assign tgt_count = slot_count_q[tgt_slot_q];
  assign tgt_piece_end = tgt_err_q || (tgt_beat_q == slot_beats_m1_q[tgt_slot_q]);
  assign tgt_next_ok = tgt_err_q || !tgt_piece_end || (tgt_left_q == '0) ||
      slot_next_valid_q[tgt_slot_q];
  assign tgt_in = head[tgt_port_q];
  assign tgt_in_valid = head_valid[tgt_port_q];
  assign tgt_in_match = tgt_valid_q && !tgt_err_q && tgt_in_valid &&
      (tgt_in.piece == HostPieceW'(tgt_slot_q));

  assign space_ok = (out_count + OutCountW'(ram_pending_q)) < OutCountW'(OutDepth);

  assign launch_zero = tgt_valid_q && tgt_err_q && !ram_pending_q;

  assign launch_ram = tgt_valid_q && !tgt_err_q && tgt_next_ok &&
      (tgt_count >= BeatCntW'({tgt_beat_q, 1'b1}) + 1'b1) && !write_busy[tgt_low_bank] &&
      !write_busy[tgt_high_bank];

  // the high half is taken straight from the port, the low half was captured a beat earlier
  assign launch_cut = space_ok && tgt_in_match && tgt_next_ok && !ram_pending_q && low_valid_q &&
      (low_slot_q == tgt_slot_q) && (low_beat_q == tgt_beat_q) &&
      (tgt_count == BeatCntW'({tgt_beat_q, 1'b1}));

  assign launch = space_ok && (launch_zero || launch_ram || launch_cut);
  assign launch_free = launch && !tgt_err_q && tgt_piece_end;
  assign burst_release = launch && (tgt_left_q == '0);
  assign burst_release_idx = tgt_burst_q;

  // target update
  always_comb begin
    tgt_valid_d = tgt_valid_q;
    tgt_started_d = tgt_started_q;
    tgt_burst_d = tgt_burst_q;
    tgt_slot_d = tgt_slot_q;
    tgt_beat_d = tgt_beat_q;
    tgt_left_d = tgt_left_q;
    tgt_err_d = tgt_err_q;
    tgt_id_d = tgt_id_q;
    pick_take = 1'b0;
    retarget = 1'b0;
    if (launch && (tgt_left_q != '0)) begin
      tgt_started_d = 1'b1;
      tgt_left_d = tgt_left_q - 1'b1;
      if (tgt_piece_end) begin
        tgt_slot_d = slot_next_q[tgt_slot_q];
        tgt_beat_d = '0;
      end else begin
        tgt_beat_d = tgt_beat_q + 1'b1;
      end
    end else if (tgt_movable && !ready_any && arrive_any) begin
      // cut through a burst whose first beat arrives now rather than wait on an idle target
      retarget = 1'b1;
      tgt_valid_d = 1'b1;
      tgt_started_d = 1'b0;
      tgt_burst_d = arrive_burst;
      tgt_slot_d = arrive_slot;
      tgt_beat_d = '0;
      tgt_left_d = slot_lead_left_q[arrive_slot];
      tgt_err_d = 1'b0;
      tgt_id_d = slot_lead_id_q[arrive_slot];
    end else if ((launch || !tgt_valid_q) ? (ready_any || wait_any) :
                 (!tgt_started_q && ready_any)) begin
      pick_take = 1'b1;
      tgt_valid_d = 1'b1;
      tgt_started_d = 1'b0;
      tgt_burst_d = pick_idx;
      tgt_slot_d = burst_head_q[pick_idx];
      tgt_beat_d = '0;
      tgt_left_d = burst_beats_m1_q[pick_idx];
      tgt_err_d = burst_err_q[pick_idx];
      tgt_id_d = burst_id[pick_idx];
    end else if (launch) begin
      tgt_valid_d   = 1'b0;
      tgt_started_d = 1'b0;
    end
    if (retarget) begin
      tgt_port_d = arrive_idx;
    end else if (issue_i && (issue_slot_i == tgt_slot_d)) begin
      tgt_port_d = issue_port_i;
    end else begin
      tgt_port_d = slot_port_q[tgt_slot_d];
    end
  end

  // kept off the launch decision for timing, so a burst that ends in this cycle is not followed
  // by a cut-through of another one
  assign tgt_movable = !tgt_valid_q || !tgt_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tgt_valid_q   <= 1'b0;
      tgt_started_q <= 1'b0;
    end else begin
      tgt_valid_q   <= tgt_valid_d;
      tgt_started_q <= tgt_started_d;
    end
  end

  always_ff @(posedge clk_i) begin
    tgt_burst_q <= tgt_burst_d;
    tgt_slot_q <= tgt_slot_d;
    tgt_port_q <= tgt_port_d;
    tgt_beat_q <= tgt_beat_d;
    tgt_left_q <= tgt_left_d;
    tgt_err_q <= tgt_err_d;
    tgt_id_q <= tgt_id_d;
  end

  // capture of the low half
  assign low_capture = tgt_in_match && (tgt_count == BeatCntW'({tgt_beat_q, 1'b0}));

  always_ff @(posedge clk_i) begin
    if (retarget) begin
      low_q <= head[arrive_idx].data;
      low_err_q <= head[arrive_idx].err;
      low_slot_q <= arrive_slot;
      low_beat_q <= '0;
    end else if (low_capture) begin
      low_q <= tgt_in.data;
      low_err_q <= tgt_in.err;
      low_slot_q <= tgt_slot_q;
      low_beat_q <= tgt_beat_q;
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
      ram_err_q <= slot_err_q[tgt_slot_q][{tgt_beat_q, 1'b0}] ||
          slot_err_q[tgt_slot_q][{tgt_beat_q, 1'b1}];
      ram_slot_odd_q <= tgt_slot_q[0];
    end
  end

  // slot table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
      slot_avail_q <= (SlotW + 1)'(Slots);
      slot_count_q <= '0;
      slot_next_valid_q <= '0;
      slot_lead_q <= '0;
    end else begin
      slot_avail_q <= slot_avail_q - (reserve_i ? reserve_count_i : '0) + (SlotW + 1)'(launch_free);
      for (int slot = 0; slot < Slots; slot++) begin
        if (issue_i && (issue_slot_i == SlotW'(slot))) begin
          slot_free_q[slot] <= 1'b0;
          slot_next_valid_q[slot] <= 1'b0;
          slot_lead_q[slot] <= !issue_link_i;
        end else if (launch_free && (tgt_slot_q == SlotW'(slot))) begin
          slot_free_q[slot] <= 1'b1;
        end else if (issue_i && issue_link_i && (issue_prev_slot_i == SlotW'(slot))) begin
          slot_next_valid_q[slot] <= 1'b1;
        end
        if (launch_free && (tgt_slot_q == SlotW'(slot))) begin
          slot_count_q[slot] <= '0;
        end else if (slot_fill[slot]) begin
          slot_count_q[slot] <= slot_count_q[slot] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      slot_beats_m1_q[issue_slot_i] <= issue_beats_m1_i;
      slot_port_q[issue_slot_i] <= issue_port_i;
    end
    if (issue_i && issue_link_i) begin
      slot_next_q[issue_prev_slot_i] <= issue_slot_i;
    end
    if (burst_start_i) begin
      slot_burst_q[burst_start_slot_i] <= burst_start_idx_i;
      slot_lead_left_q[burst_start_slot_i] <= burst_beats_m1_q[burst_start_idx_i];
      slot_lead_id_q[burst_start_slot_i] <= burst_id[burst_start_idx_i];
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (fill_valid[bank]) begin
        slot_err_q[fill_slot[bank]][fill_beat[bank]] <= fill_err[bank];
      end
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
      out_push_data.data = {bank_rdata[{ram_slot_odd_q, 1'b1}], bank_rdata[{ram_slot_odd_q, 1'b0}]};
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
