module mpim_opbuf_tb;
  import mpim_pkg::*;

  parameter int unsigned NumPorts = 4;
  parameter int unsigned QueueDepth = 8;
  parameter int unsigned SlotsPerBank = 8;
  parameter int unsigned SlotReserve = 2;
  parameter int unsigned NumCycles = 20000;
  parameter int unsigned Seed = 1;
  // operand read to result write of one beat in the congruent stream, as in the lanes
  parameter int unsigned StreamLatency = 15;

  localparam int NumBanks = NumPorts;
  localparam int NumSlots = SlotsPerBank;
  localparam int NumRounds = MaxSectors / NumPorts;
  localparam int KeysPerOperand = QueueDepth * NumRounds;
  localparam int NumKeys = 3 * KeysPerOperand;
  localparam int NumLaneReads = 2 * NumLaneSlices;
  localparam int NumLookups = 2 + NumPorts;
  localparam int NumReaders = NumLaneReads + NumPorts;
  localparam int Beats = BeatsPerSector;
  localparam int AllBeats = (1 << Beats) - 1;
  localparam int FillDepth = 4;
  localparam int NumSubBanks = 4;

  // slot roles once source-valid
  localparam int RoleSource = 0;
  localparam int RoleResult = 1;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = !clk;

  // dut ports
  logic             [     NumPorts-1:0] alloc_valid;
  slot_alloc_t      [     NumPorts-1:0] alloc;
  logic             [     NumPorts-1:0] alloc_ready;
  slot_idx_t        [     NumPorts-1:0] alloc_slot;
  logic             [     NumPorts-1:0] fill_valid;
  slot_fill_t       [     NumPorts-1:0] fill;
  logic             [     NumPorts-1:0] fill_ready;
  logic                                 flush_valid;
  logic       [NumPorts-1:0]            link_valid;
  slot_link_t [NumPorts-1:0]            link_req;
  logic       [NumPorts-1:0]            link_done;
  logic       [NumPorts-1:0]            link_ok;
  logic       [QueueDepth-1:0]          data_complete;
  cmd_idx_t                             flush_cmd;
  logic             [              1:0] lane_lookup_valid;
  slot_lookup_t     [              1:0] lane_lookup;
  logic             [              1:0] lane_lookup_ready;
  logic             [              1:0] lane_lookup_rsp_valid;
  slot_lookup_rsp_t [              1:0] lane_lookup_rsp;
  logic             [ NumLaneReads-1:0] lane_rd_valid;
  buf_rreq_t        [ NumLaneReads-1:0] lane_rd;
  lane_read_key_t   [ NumLaneReads-1:0] lane_rd_key;
  logic             [ NumLaneReads-1:0] lane_rd_rvalid;
  beat_data_t       [ NumLaneReads-1:0] lane_rd_data;
  logic             [NumLaneSlices-1:0] lane_wr_valid;
  buf_wreq_t        [NumLaneSlices-1:0] lane_wr;
  // lane requests of the previous cycle, which reach the banks in this one
  logic             [ NumLaneReads-1:0] lane_rd_prev_valid;
  buf_rreq_t        [ NumLaneReads-1:0] lane_rd_prev;
  logic             [NumLaneSlices-1:0] lane_wr_prev_valid;
  buf_wreq_t        [NumLaneSlices-1:0] lane_wr_prev;
  logic                                 result_ready_valid;
  slot_ref_t                            result_ready;
  logic             [     NumPorts-1:0] wb_lookup_valid;
  slot_lookup_t     [     NumPorts-1:0] wb_lookup;
  logic             [     NumPorts-1:0] wb_lookup_ready;
  logic             [     NumPorts-1:0] wb_lookup_rsp_valid;
  slot_lookup_rsp_t [     NumPorts-1:0] wb_lookup_rsp;
  logic             [     NumPorts-1:0] wb_rd_valid;
  buf_rreq_t        [     NumPorts-1:0] wb_rd;
  logic             [     NumPorts-1:0] wb_rd_ready;
  logic             [     NumPorts-1:0] wb_rd_rvalid;
  beat_data_t       [     NumPorts-1:0] wb_rd_data;

  mpim_opbuf #(
    .NumPorts(NumPorts),
    .QueueDepth(QueueDepth),
    .SlotsPerBank(SlotsPerBank),
    .SlotReserve(SlotReserve)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_ni),
    .fetch_opbuf_alloc_valid_i(alloc_valid),
    .fetch_opbuf_alloc_i(alloc),
    .opbuf_fetch_alloc_ready_o(alloc_ready),
    .opbuf_fetch_alloc_slot_o(alloc_slot),
    .fetch_opbuf_fill_valid_i(fill_valid),
    .fetch_opbuf_fill_i(fill),
    .fetch_opbuf_link_valid_i(link_valid),
    .fetch_opbuf_link_i(link_req),
    .opbuf_fetch_link_done_o(link_done),
    .opbuf_fetch_link_ok_o(link_ok),
    .seq_data_complete_i(data_complete),
    .lanes_opbuf_lookup_valid_i(lane_lookup_valid),
    .lanes_opbuf_lookup_i(lane_lookup),
    .opbuf_lanes_lookup_ready_o(lane_lookup_ready),
    .opbuf_lanes_lookup_rsp_valid_o(lane_lookup_rsp_valid),
    .opbuf_lanes_lookup_rsp_o(lane_lookup_rsp),
    .lanes_opbuf_rd_valid_i(lane_rd_valid),
    .lanes_opbuf_rd_i(lane_rd),
    .lanes_opbuf_rd_key_i(lane_rd_key),
    .opbuf_lanes_rd_valid_o(lane_rd_rvalid),
    .opbuf_lanes_rd_data_o(lane_rd_data),
    .lanes_opbuf_wr_valid_i(lane_wr_valid),
    .lanes_opbuf_wr_i(lane_wr),
    .lanes_opbuf_result_ready_valid_i(result_ready_valid),
    .lanes_opbuf_result_ready_i(result_ready),
    .wb_opbuf_lookup_valid_i(wb_lookup_valid),
    .wb_opbuf_lookup_i(wb_lookup),
    .opbuf_wb_lookup_ready_o(wb_lookup_ready),
    .opbuf_wb_lookup_rsp_valid_o(wb_lookup_rsp_valid),
    .opbuf_wb_lookup_rsp_o(wb_lookup_rsp),
    .wb_opbuf_rd_valid_i(wb_rd_valid),
    .wb_opbuf_rd_i(wb_rd),
    .opbuf_wb_rd_ready_o(wb_rd_ready),
    .opbuf_wb_rd_valid_o(wb_rd_rvalid),
    .opbuf_wb_rd_data_o(wb_rd_data),
    .opbuf_fetch_fill_ready_o(fill_ready),
    .seq_opbuf_flush_valid_i(flush_valid),
    .seq_opbuf_flush_cmd_i(flush_cmd)
  );

  // behavioural model of the slot table and the data
  slot_state_e model_state[NumBanks][NumSlots];
  int model_use[NumBanks][NumSlots];
  int model_key[NumBanks][NumSlots];
  bit model_ready_on_fill[NumBanks][NumSlots];
  int model_role[NumBanks][NumSlots];
  beat_data_t model_data[NumBanks][NumSlots][Beats];
  int model_fill_beat[NumBanks][NumSlots];
  int model_written[NumBanks][NumSlots];
  int model_read[NumBanks][NumSlots];
  bit model_result_sent[NumBanks][NumSlots];
  int model_free_from[NumBanks][NumSlots];
  int model_map[NumBanks][NumKeys];
  int model_last_freed_key[NumBanks];
  int model_last_freed_cycle[NumBanks];
  bit model_shift[NumBanks][NumSlots];
  int model_fill_sent[NumBanks][NumSlots];

  // fill skid buffer of each bank, in acceptance order
  typedef struct {
    int slot;
    int beat;
    beat_data_t data;
    bit last;
    bit killed;
  } fill_entry_t;

  fill_entry_t model_skid[NumBanks][$];

  // fill offered to each bank, held until taken
  bit fill_hold[NumBanks];
  slot_fill_t fill_held[NumBanks];

  // writeback readers own a result slot until its last beat is read
  int wb_claim[NumPorts];
  logic [Beats-1:0] wb_claim_read[NumPorts];

  // writeback reservation per bank: round-robin over the ports valid in the
  // previous cycle, with the sub-bank that the reserved read will name
  int wb_last[NumBanks];
  int wb_reserved[NumBanks];
  int wb_owned[NumBanks];
  bit wb_lookup_hold[NumPorts];
  slot_lookup_t wb_lookup_held[NumPorts];

  // flush of one command, requests to its slots stop first
  int flush_sel;
  int flush_quiet;

  // congruent stream
  bit directed;
  int stream_refused;

  typedef struct {
    int due;
    beat_data_t data;
  } read_expect_t;

  typedef struct {
    int due;
    bit hit;
    int slot;
    slot_state_e state;
  } lookup_expect_t;

  read_expect_t read_expect[NumReaders][$];
  lookup_expect_t lookup_expect[NumLookups][$];

  int cycle;
  int passed;
  int failed;

  // scenario counts, each must be seen
  int seen_full_refusal;
  int seen_reserve_refusal;
  int seen_reserve_grant;
  int seen_multi_free;
  int seen_lookup_hit;
  int seen_class_conflict;
  int seen_key_reuse;
  int seen_fill_backpressure;
  int seen_fill_blocked;
  int seen_wb_behind_fill;
  int seen_wb_withdrawn;
  int seen_wb_moved;
  int seen_flush;
  int seen_flush_kill;
  int seen_port_conflict;

  // traffic rates in percent, redrawn per phase
  int rate_alloc;
  int rate_fill;
  int rate_write;
  int rate_read;
  int rate_wb;
  int rate_lookup;
  int rate_reserve;

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic beat_data_t random_beat();
    beat_data_t value;
    for (int word = 0; word < VaultDataW / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int key_encode(int cmd, int operand, int round);
    return operand * KeysPerOperand + cmd * NumRounds + round;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  task automatic model_reset();
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        model_state[bank][slot] = SlotFree;
        model_use[bank][slot] = 0;
        model_key[bank][slot] = -1;
        model_free_from[bank][slot] = 0;
      end
      for (int key = 0; key < NumKeys; key++) begin
        model_map[bank][key] = -1;
      end
      model_last_freed_key[bank] = -1;
      model_skid[bank].delete();
      for (int sub = 0; sub < NumSubBanks; sub++) lane_sub_used[bank][sub] = 1'b0;
      fill_hold[bank] = 1'b0;
      wb_last[bank] = -1;
      wb_reserved[bank] = -1;
      wb_owned[bank] = -1;
    end
    for (int port = 0; port < NumPorts; port++) begin
      wb_claim[port] = -1;
      wb_lookup_hold[port] = 1'b0;
    end
    flush_sel = -1;
    flush_quiet = 0;
    lane_rd_prev_valid = '0;
    lane_rd_prev = '0;
    lane_wr_prev_valid = '0;
    lane_wr_prev = '0;
    for (int reader = 0; reader < NumReaders; reader++) begin
      read_expect[reader].delete();
    end
    for (int requester = 0; requester < NumLookups; requester++) begin
      lookup_expect[requester].delete();
    end
  endtask

  function automatic int free_count(int bank);
    int count = 0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (model_state[bank][slot] == SlotFree && cycle >= model_free_from[bank][slot]) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void release_use(int bank, int slot);
    model_use[bank][slot]--;
    if (model_use[bank][slot] == 0) begin
      model_state[bank][slot] = SlotFree;
      model_free_from[bank][slot] = cycle + 3;
      model_map[bank][model_key[bank][slot]] = -1;
      model_last_freed_key[bank] = model_key[bank][slot];
      model_last_freed_cycle[bank] = cycle;
    end
  endfunction

  // candidates, gathered at the start of each cycle
  int fill_slots[NumBanks][$];
  int write_cands[$];
  int result_cands[$];
  int lane_read_cands[2][$];
  int wb_read_cands[$];
  int held_slots[NumBanks][$];
  bit release_requested[NumBanks*NumSlots];
  bit wb_claimed[NumBanks*NumSlots];
  // beats and releases of lane reads still on their way to the banks
  int pending_read[NumBanks*NumSlots];
  bit pending_release[NumBanks*NumSlots];
  bit pending_access[NumBanks*NumSlots];
  // sub-banks named by this cycle's lane requests, which the lanes keep apart
  bit lane_sub_used[NumBanks][NumSubBanks];

  function automatic int key_cmd(int key);
    return (key % KeysPerOperand) / NumRounds;
  endfunction

  function automatic bit flushing(int bank, int slot);
    return flush_sel >= 0 && key_cmd(model_key[bank][slot]) == flush_sel;
  endfunction

  function automatic int sub_of(int bank, int slot, int beat);
    return (beat + (model_shift[bank][slot] ? 2 : 0)) % NumSubBanks;
  endfunction

  function automatic void gather();
    write_cands.delete();
    result_cands.delete();
    lane_read_cands[0].delete();
    lane_read_cands[1].delete();
    wb_read_cands.delete();
    for (int ref_id = 0; ref_id < NumBanks * NumSlots; ref_id++) begin
      release_requested[ref_id] = 1'b0;
      wb_claimed[ref_id] = 1'b0;
      pending_read[ref_id] = 0;
      pending_release[ref_id] = 1'b0;
      pending_access[ref_id] = 1'b0;
    end
    for (int reader = 0; reader < NumLaneReads; reader++) begin
      if (lane_rd_prev_valid[reader]) begin
        int ref_id = int'(lane_rd_prev[reader].bank) * NumSlots + int'(lane_rd_prev[reader].slot);
        pending_read[ref_id] |= 1 << lane_rd_prev[reader].beat;
        pending_release[ref_id] |= lane_rd_prev[reader].release_use;
        pending_access[ref_id] = 1'b1;
      end
    end
    for (int writer = 0; writer < NumLaneSlices; writer++) begin
      if (lane_wr_prev_valid[writer]) begin
        pending_access[int'(lane_wr_prev[writer].bank) * NumSlots + int'(lane_wr_prev[writer].slot)] = 1'b1;
      end
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int sub = 0; sub < NumSubBanks; sub++) lane_sub_used[bank][sub] = 1'b0;
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (wb_claim[port] >= 0) wb_claimed[wb_claim[port]] = 1'b1;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      fill_slots[bank].delete();
      held_slots[bank].delete();
      for (int slot = 0; slot < NumSlots; slot++) begin
        int ref_id = bank * NumSlots + slot;
        if (model_state[bank][slot] != SlotFree) begin
          held_slots[bank].push_back(slot);
        end
        if (model_state[bank][slot] == SlotFree || flushing(bank, slot)) begin
          continue;
        end
        case (model_state[bank][slot])
          SlotFilling: begin
            if (model_fill_sent[bank][slot] < Beats) begin
              fill_slots[bank].push_back(slot);
            end
          end
          // b slots are read by the b readers only, and never hold results
          SlotSourceValid: begin
            if (!pending_release[ref_id]) begin
              lane_read_cands[model_shift[bank][slot]].push_back(ref_id);
            end
            if (model_role[bank][slot] == RoleResult) begin
              if (model_written[bank][slot] == AllBeats && !pending_access[ref_id]) begin
                result_cands.push_back(ref_id);
              end else begin
                write_cands.push_back(ref_id);
              end
            end
          end
          SlotResultReady: begin
            if (!wb_claimed[ref_id]) begin
              wb_read_cands.push_back(ref_id);
            end
          end
          default: begin
          end
        endcase
      end
    end
  endfunction

  function automatic int pick(ref int list[$]);
    return list[$urandom_range(list.size()-1)];
  endfunction

  // lane reader k reads beat k, and the read that completes the slot releases it
  function automatic buf_rreq_t consumer_read(int ref_id, int beat, bit may_release);
    buf_rreq_t request;
    int bank = ref_id / NumSlots;
    int slot = ref_id % NumSlots;
    request.bank = port_idx_t'(bank);
    request.slot = slot_idx_t'(slot);
    request.beat = beat_idx_t'(beat);
    // one release request per slot, or two reads would free it twice
    request.release_use = may_release
        && ((model_read[bank][slot] | pending_read[ref_id] | (1 << beat)) == AllBeats)
        && !release_requested[ref_id];
    if (request.release_use) begin
      release_requested[ref_id] = 1'b1;
    end
    return request;
  endfunction

  // A b slot's release names its own map entry. Other slots name a command past the queue, whose
  // key is never cleared.
  function automatic lane_read_key_t read_key(int bank, int slot);
    lane_read_key_t key;
    int owner = model_key[bank][slot];
    key.shift = model_shift[bank][slot];
    key.cmd = '1;
    key.round = round_t'(owner % NumRounds);
    if (owner >= 0 && owner / KeysPerOperand == int'(OperandB)) begin
      key.cmd = cmd_idx_t'(key_cmd(owner));
    end
    return key;
  endfunction

  // a sub-bank takes one lane request per cycle
  function automatic bit lane_sub_take(int bank, int sub);
    if (lane_sub_used[bank][sub]) return 1'b0;
    lane_sub_used[bank][sub] = 1'b1;
    return 1'b1;
  endfunction

  function automatic slot_lookup_t random_lookup();
    slot_lookup_t request;
    int bank = $urandom_range(NumBanks - 1);
    request.bank = port_idx_t'(bank);
    if (held_slots[bank].size() != 0 && chance(60)) begin
      int key = model_key[bank][pick(held_slots[bank])];
      request.operand = operand_e'(key / KeysPerOperand);
      request.cmd = cmd_idx_t'((key % KeysPerOperand) / NumRounds);
      request.round = round_t'(key % NumRounds);
    end else begin
      request.operand = operand_e'($urandom_range(3));
      request.cmd = cmd_idx_t'($urandom_range(QueueDepth - 1 + (chance(10) ? 4 : 0)));
      request.round = round_t'($urandom_range(15));
    end
    return request;
  endfunction

  function automatic lookup_expect_t expect_lookup(slot_lookup_t request);
    lookup_expect_t answer;
    int bank = int'(request.bank);
    answer.due   = cycle + LookupLatency;
    answer.hit   = 1'b0;
    answer.slot  = 0;
    answer.state = SlotFree;
    if (request.operand != OperandNone && int'(request.cmd) < QueueDepth
        && int'(request.round) < NumRounds) begin
      int slot = model_map[bank][key_encode(
          int'(request.cmd), int'(request.operand), int'(request.round)
      )];
      if (slot >= 0) begin
        answer.hit   = 1'b1;
        answer.slot  = slot;
        answer.state = model_state[bank][slot];
      end
    end
    return answer;
  endfunction

  // a flush waits until no fill is offered and no read is owed for the command
  function automatic bit flush_busy();
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (fill_hold[bank] && flushing(bank, int'(fill_held[bank].slot))) return 1'b1;
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (wb_claim[port] >= 0
          && flushing(wb_claim[port] / NumSlots, wb_claim[port] % NumSlots)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the next unread beat, now and then another unread one, so that a reserved
  // request can name a different sub-bank at its grant
  function automatic int wb_beat(int port);
    int first = -1;
    int other[$];
    for (int beat = 0; beat < Beats; beat++) begin
      if (!wb_claim_read[port][beat]) begin
        if (first < 0) first = beat;
        else other.push_back(beat);
      end
    end
    if (other.size() != 0 && chance(8)) begin
      return other[$urandom_range(other.size() - 1)];
    end
    return first;
  endfunction

  // drive one cycle of requests from the model
  task automatic drive();
    gather();

    flush_valid = 1'b0;
    link_valid = '0;
    link_req = '0;
    data_complete = '0;
    flush_cmd = '0;
    if (flush_sel < 0 && !directed && chance(1) && chance(30)) begin
      flush_sel = $urandom_range(QueueDepth - 1);
      flush_quiet = 0;
      // mostly a command with fill beats still buffered, so that the flush drops them
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (model_skid[bank].size() > 1 && chance(70)) begin
          flush_sel = key_cmd(model_key[bank][model_skid[bank][$].slot]);
        end
      end
    end else if (flush_sel >= 0) begin
      flush_quiet = flush_busy() ? 0 : flush_quiet + 1;
      if (flush_quiet > 1) begin
        flush_valid = 1'b1;
        flush_cmd = cmd_idx_t'(flush_sel);
      end
    end

    for (int bank = 0; bank < NumBanks; bank++) begin
      alloc_valid[bank] = chance(rate_alloc);
      alloc[bank].use_reserve = chance(rate_reserve);
      alloc[bank].ready_on_fill = 1'b0;
      alloc[bank].cmd = '0;
      alloc[bank].operand = OperandA;
      alloc[bank].round = '0;
      begin
        int key = -1;
        if (model_last_freed_key[bank] >= 0 && model_map[bank][model_last_freed_key[bank]] < 0
            && chance(
                30
            )) begin
          key = model_last_freed_key[bank];
        end
        for (int attempt = 0; attempt < 8 && key < 0; attempt++) begin
          int probe = $urandom_range(NumKeys - 1);
          if (model_map[bank][probe] < 0) begin
            key = probe;
          end
        end
        if (key >= 0 && flush_sel >= 0 && key_cmd(key) == flush_sel) begin
          key = -1;
        end
        if (key < 0) begin
          alloc_valid[bank] = 1'b0;
        end else begin
          alloc[bank].operand = operand_e'(key / KeysPerOperand);
          alloc[bank].cmd = cmd_idx_t'((key % KeysPerOperand) / NumRounds);
          alloc[bank].round = round_t'(key % NumRounds);
          alloc[bank].ready_on_fill = (alloc[bank].operand != OperandB) && chance(40);
        end
      end

      // an offered fill stays until taken, a new one starts with its slot's next beat
      if (!fill_hold[bank] && fill_slots[bank].size() != 0 && chance(rate_fill)) begin
        int slot = pick(fill_slots[bank]);
        fill_hold[bank] = 1'b1;
        fill_held[bank].slot = slot_idx_t'(slot);
        fill_held[bank].beat = beat_idx_t'(model_fill_sent[bank][slot]);
        fill_held[bank].data = random_beat();
        fill_held[bank].last = (model_fill_sent[bank][slot] == Beats - 1);
        model_fill_sent[bank][slot]++;
      end
      fill_valid[bank] = fill_hold[bank];
      fill[bank] = fill_hold[bank] ? fill_held[bank] : '0;
    end

    for (int writer = 0; writer < NumLaneSlices; writer++) begin
      lane_wr_valid[writer] = 1'b0;
      lane_wr[writer] = '0;
      if (write_cands.size() != 0 && chance(rate_write)) begin
        int ref_id = pick(write_cands);
        if (lane_sub_take(ref_id / NumSlots, writer % NumSubBanks)) begin
          lane_wr_valid[writer] = 1'b1;
          lane_wr[writer].bank  = port_idx_t'(ref_id / NumSlots);
          lane_wr[writer].slot  = slot_idx_t'(ref_id % NumSlots);
          lane_wr[writer].beat  = beat_idx_t'(writer);
          lane_wr[writer].data  = random_beat();
        end
      end
    end

    result_ready_valid = 1'b0;
    result_ready = '0;
    if (result_cands.size() != 0 && chance(50)) begin
      int ref_id = pick(result_cands);
      // result_cands leave out slots that a lane request of the last cycle still reaches
      result_ready_valid = 1'b1;
      result_ready.bank  = port_idx_t'(ref_id / NumSlots);
      result_ready.slot  = slot_idx_t'(ref_id % NumSlots);
    end

    for (int reader = 0; reader < NumLaneReads; reader++) begin
      lane_rd_valid[reader] = 1'b0;
      lane_rd[reader] = '0;
      lane_rd_key[reader] = '0;
      if (lane_read_cands[reader/NumLaneSlices].size() != 0 && chance(rate_read)) begin
        int ref_id = pick(lane_read_cands[reader/NumLaneSlices]);
        int bank = ref_id / NumSlots;
        int slot = ref_id % NumSlots;
        int beat = reader % NumLaneSlices;
        // a slot named in this cycle's result-ready is no longer a lane source
        if (!(result_ready_valid && int'(result_ready.bank) == bank && int'(result_ready.slot) == slot)
            && lane_sub_take(bank, sub_of(bank, slot, beat))) begin
          lane_rd_valid[reader] = 1'b1;
          lane_rd[reader] = consumer_read(ref_id, beat, model_role[bank][slot] == RoleSource);
          lane_rd_key[reader] = read_key(bank, slot);
        end
      end
    end

    // writeback readers take the beats of their slot in order
    for (int port = 0; port < NumPorts; port++) begin
      if (wb_claim[port] < 0 && wb_read_cands.size() != 0 && chance(rate_wb)) begin
        int ref_id = pick(wb_read_cands);
        wb_claim[port] = ref_id;
        wb_claim_read[port] = '0;
        wb_claimed[ref_id] = 1'b1;
        gather_wb_remove(ref_id);
      end
      wb_rd_valid[port] = 1'b0;
      wb_rd[port] = '0;
      if (wb_claim[port] >= 0) begin
        int beat = wb_beat(port);
        wb_rd_valid[port] = chance(80);
        wb_rd[port].bank = port_idx_t'(wb_claim[port] / NumSlots);
        wb_rd[port].slot = slot_idx_t'(wb_claim[port] % NumSlots);
        wb_rd[port].beat = beat_idx_t'(beat);
        wb_rd[port].release_use = ((wb_claim_read[port] | (1 << beat)) == AllBeats);
      end
      if (!wb_lookup_hold[port] && chance(rate_lookup)) begin
        wb_lookup_hold[port] = 1'b1;
        wb_lookup_held[port] = random_lookup();
      end
      wb_lookup_valid[port] = wb_lookup_hold[port] && chance(95);
      wb_lookup[port] = wb_lookup_held[port];
    end

    for (int lane = 0; lane < 2; lane++) begin
      lane_lookup_valid[lane] = chance(rate_lookup);
      lane_lookup[lane] = random_lookup();
    end
  endtask

  function automatic void gather_wb_remove(int ref_id);
    for (int index = wb_read_cands.size() - 1; index >= 0; index--) begin
      if (wb_read_cands[index] == ref_id) wb_read_cands.delete(index);
    end
  endfunction

  task automatic drive_idle();
    alloc_valid = '0;
    alloc = '0;
    fill_valid = '0;
    fill = '0;
    flush_valid = 1'b0;
    link_valid = '0;
    link_req = '0;
    data_complete = '0;
    flush_cmd = '0;
    lane_lookup_valid = '0;
    lane_lookup = '0;
    lane_rd_valid = '0;
    lane_rd = '0;
    lane_rd_key = '0;
    lane_wr_valid = '0;
    lane_wr = '0;
    result_ready_valid = 1'b0;
    result_ready = '0;
    wb_lookup_valid = '0;
    wb_lookup = '0;
    wb_rd_valid = '0;
    wb_rd = '0;
  endtask

  // flush in the model: slots freed, map cleared, buffered fills dropped
  function automatic void model_flush(int cmd);
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (model_state[bank][slot] != SlotFree && key_cmd(model_key[bank][slot]) == cmd) begin
          foreach (model_skid[bank][entry]) begin
            if (model_skid[bank][entry].slot == slot && !model_skid[bank][entry].killed) begin
              model_skid[bank][entry].killed = 1'b1;
              seen_flush_kill++;
            end
          end
          model_state[bank][slot] = SlotFree;
          model_use[bank][slot] = 0;
          model_free_from[bank][slot] = cycle + 3;
          model_map[bank][model_key[bank][slot]] = -1;
        end
      end
    end
  endfunction

  // grants of the cycle, applied to the model in access order
  task automatic sample ();
    int releases_per_bank[NumBanks];
    int free_before[NumBanks];
    int lane_taken[NumBanks][NumSubBanks];
    int head_sub[NumBanks];
    int fill_sub_taken[NumBanks];

    for (int bank = 0; bank < NumBanks; bank++) begin
      releases_per_bank[bank] = 0;
      free_before[bank] = free_count(bank);
    end

    // fill readiness from the skid occupancy at the start of the cycle
    for (int bank = 0; bank < NumBanks; bank++) begin
      check(fill_ready[bank] == (model_skid[bank].size() < FillDepth), $sformatf(
            "bank %0d fill ready %0b with %0d buffered", bank, fill_ready[bank],
            model_skid[bank].size()));
      if (fill_valid[bank] && !fill_ready[bank]) seen_fill_backpressure++;
    end

    // allocation against the reserve rule
    for (int bank = 0; bank < NumBanks; bank++) begin
      int count = free_before[bank];
      bit expected = (count > SlotReserve) || (count > 0 && alloc[bank].use_reserve);
      check(alloc_ready[bank] == expected, $sformatf(
            "bank %0d alloc ready %0b, expected %0b with %0d free",
            bank,
            alloc_ready[bank],
            expected,
            count
            ));
      if (alloc_valid[bank] && !expected && count == 0) seen_full_refusal++;
      if (alloc_valid[bank] && !expected && count > 0) seen_reserve_refusal++;
      if (alloc_valid[bank] && expected && count <= SlotReserve) seen_reserve_grant++;
      if (alloc_valid[bank] && alloc_ready[bank]) begin
        int slot = int'(alloc_slot[bank]);
        int key = key_encode(
            int'(alloc[bank].cmd), int'(alloc[bank].operand), int'(alloc[bank].round)
        );
        check(
            slot < NumSlots && model_state[bank][slot] == SlotFree
              && cycle >= model_free_from[bank][slot],
            $sformatf("bank %0d allocated slot %0d that is not free", bank, slot));
        if (slot < NumSlots) begin
          if (key == model_last_freed_key[bank] && cycle - model_last_freed_cycle[bank] <= 2) begin
            seen_key_reuse++;
          end
          model_state[bank][slot] = SlotFilling;
          model_use[bank][slot] = 1;
          model_key[bank][slot] = key;
          model_ready_on_fill[bank][slot] = alloc[bank].ready_on_fill;
          model_shift[bank][slot] = (alloc[bank].operand == OperandB);
          model_fill_beat[bank][slot] = 0;
          model_fill_sent[bank][slot] = 0;
          model_written[bank][slot] = 0;
          model_read[bank][slot] = 0;
          model_result_sent[bank][slot] = 1'b0;
          model_map[bank][key] = slot;
        end
      end
    end

    if (flush_valid) begin
      model_flush(int'(flush_cmd));
      seen_flush++;
      flush_sel = -1;
    end

    // lane requests of the previous cycle take their sub-banks now, ahead of fills and the
    // writeback
    for (int bank = 0; bank < NumBanks; bank++) begin
      int kind_count[2] = '{0, 0};
      for (int sub = 0; sub < NumSubBanks; sub++) lane_taken[bank][sub] = 0;
      for (int writer = 0; writer < NumLaneSlices; writer++) begin
        if (lane_wr_prev_valid[writer] && int'(lane_wr_prev[writer].bank) == bank) begin
          lane_taken[bank][sub_of(bank, int'(lane_wr_prev[writer].slot), writer)]++;
        end
      end
      for (int reader = 0; reader < NumLaneReads; reader++) begin
        if (lane_rd_prev_valid[reader] && int'(lane_rd_prev[reader].bank) == bank) begin
          lane_taken[bank][sub_of(bank, int'(lane_rd_prev[reader].slot), reader % NumLaneSlices)]++;
          kind_count[reader/NumLaneSlices]++;
        end
      end
      if (kind_count[0] > 1 || kind_count[1] > 1) seen_port_conflict++;
      for (int sub = 0; sub < NumSubBanks; sub++) begin
        check(lane_taken[bank][sub] <= 1, $sformatf("bank %0d sub-bank %0d named by %0d lane requests",
                                                    bank, sub, lane_taken[bank][sub]));
      end
    end

    // lane result writes
    for (int writer = 0; writer < NumLaneSlices; writer++) begin
      if (lane_wr_prev_valid[writer]) begin
        int bank = int'(lane_wr_prev[writer].bank);
        int slot = int'(lane_wr_prev[writer].slot);
        model_data[bank][slot][lane_wr_prev[writer].beat] = lane_wr_prev[writer].data;
        model_written[bank][slot] |= 1 << lane_wr_prev[writer].beat;
      end
    end

    // the buffered fill at the head takes its sub-bank unless a lane access has it
    for (int bank = 0; bank < NumBanks; bank++) begin
      head_sub[bank] = -1;
      fill_sub_taken[bank] = -1;
      if (model_skid[bank].size() != 0) begin
        fill_entry_t head = model_skid[bank][0];
        head_sub[bank] = sub_of(bank, head.slot, head.beat);
        // the writeback gives way to the head's claim even when a flush drops the head now
        if (lane_taken[bank][head_sub[bank]] == 0) begin
          fill_sub_taken[bank] = head_sub[bank];
        end
        if (head.killed) begin
          void'(model_skid[bank].pop_front());
        end else begin
          if (lane_taken[bank][head_sub[bank]] != 0) begin
            seen_fill_blocked++;
          end else begin
            void'(model_skid[bank].pop_front());
            model_data[bank][head.slot][head.beat] = head.data;
            model_fill_beat[bank][head.slot]++;
            if (head.last) begin
              model_state[bank][head.slot] = model_ready_on_fill[bank][head.slot] ? SlotResultReady
                                                                                 : SlotSourceValid;
              model_role[bank][head.slot] = (chance(50) && !model_shift[bank][head.slot])
                                          ? RoleResult : RoleSource;
            end
          end
        end
      end
    end

    // writeback reads, granted only to the reserved port on the reserved sub-bank, when neither
    // a lane access nor the fill takes it
    for (int bank = 0; bank < NumBanks; bank++) begin
      int next_reserved = -1;
      int next_owned = -1;
      bit owned_free = (wb_owned[bank] >= 0) && (lane_taken[bank][wb_owned[bank]] == 0)
                    && (fill_sub_taken[bank] != wb_owned[bank]);
      if (wb_reserved[bank] >= 0) begin
        int port = wb_reserved[bank];
        if (!wb_rd_valid[port] || int'(wb_rd[port].bank) != bank) begin
          seen_wb_withdrawn++;
        end else if (sub_of(bank, int'(wb_rd[port].slot), int'(wb_rd[port].beat))
                     != wb_owned[bank]) begin
          seen_wb_moved++;
        end else if (lane_taken[bank][wb_owned[bank]] != 0) begin
          seen_class_conflict++;
        end else if (fill_sub_taken[bank] == wb_owned[bank]) begin
          seen_wb_behind_fill++;
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (wb_rd_valid[port] && int'(wb_rd[port].bank) == bank) begin
          int sub = sub_of(bank, int'(wb_rd[port].slot), int'(wb_rd[port].beat));
          bit expected = (port == wb_reserved[bank]) && (sub == wb_owned[bank]) && owned_free;
          check(wb_rd_ready[port] == expected, $sformatf(
                "bank %0d writeback read %0d ready %0b, expected %0b (reserved %0d, sub-bank %0d)",
                bank, port, wb_rd_ready[port], expected, wb_reserved[bank], wb_owned[bank]));
        end
      end

      // next reservation, the first requester after the last one reserved
      for (int step = 1; step <= NumPorts; step++) begin
        int port = (wb_last[bank] + step) % NumPorts;
        if (wb_rd_valid[port] && int'(wb_rd[port].bank) == bank) begin
          int sub = sub_of(bank, int'(wb_rd[port].slot), int'(wb_rd[port].beat));
          next_reserved = port;
          next_owned = (sub + (wb_rd_ready[port] ? 1 : 0)) % NumSubBanks;
          break;
        end
      end
      if (next_reserved >= 0) wb_last[bank] = next_reserved;
      wb_reserved[bank] = next_reserved;
      wb_owned[bank] = next_owned;
    end

    // reads, data as of the grant
    for (int reader = 0; reader < NumReaders; reader++) begin
      bit granted = (reader < NumLaneReads) ? lane_rd_prev_valid[reader] : wb_rd_ready[reader-NumLaneReads];
      buf_rreq_t request = (reader < NumLaneReads) ? lane_rd_prev[reader] : wb_rd[reader-NumLaneReads];
      if (granted) begin
        read_expect_t entry;
        int bank = int'(request.bank);
        int slot = int'(request.slot);
        entry.due  = cycle + BufReadLatency;
        entry.data = model_data[bank][slot][request.beat];
        read_expect[reader].push_back(entry);
        model_read[bank][slot] |= 1 << request.beat;
      end
    end

    // result ready after the writes of the cycle
    if (result_ready_valid) begin
      int bank = int'(result_ready.bank);
      int slot = int'(result_ready.slot);
      model_state[bank][slot] = SlotResultReady;
      model_result_sent[bank][slot] = 1'b1;
      model_read[bank][slot] = 0;
    end

    // releases
    for (int reader = 0; reader < NumReaders; reader++) begin
      bit granted = (reader < NumLaneReads) ? lane_rd_prev_valid[reader] : wb_rd_ready[reader-NumLaneReads];
      buf_rreq_t request = (reader < NumLaneReads) ? lane_rd_prev[reader] : wb_rd[reader-NumLaneReads];
      if (granted && request.release_use) begin
        releases_per_bank[int'(request.bank)]++;
        release_use(int'(request.bank), int'(request.slot));
      end
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (releases_per_bank[bank] > 1) seen_multi_free++;
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (wb_rd_ready[port]) begin
        wb_claim_read[port][wb_rd[port].beat] = 1'b1;
        if (wb_claim_read[port] == AllBeats) wb_claim[port] = -1;
      end
    end

    // lane lookups are never refused, writeback lookups one per bank
    for (int lane = 0; lane < 2; lane++) begin
      check(!lane_lookup_valid[lane] || lane_lookup_ready[lane],
            $sformatf("lane lookup %0d refused", lane));
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      int wb_granted = 0;
      for (int port = 0; port < NumPorts; port++) begin
        if (wb_lookup_valid[port] && int'(wb_lookup[port].bank) == bank) begin
          wb_granted += wb_lookup_ready[port];
        end
      end
      check(wb_granted <= 1, $sformatf("bank %0d granted %0d writeback lookups", bank, wb_granted));
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (wb_lookup_valid[port] && wb_lookup_ready[port]) wb_lookup_hold[port] = 1'b0;
    end

    // lookups see every event of the grant cycle
    for (int requester = 0; requester < NumLookups; requester++) begin
      bit granted = (requester < 2) ? lane_lookup_valid[requester] && lane_lookup_ready[requester]
                                    : wb_lookup_valid[requester-2] && wb_lookup_ready[requester-2];
      slot_lookup_t request = (requester < 2) ? lane_lookup[requester] : wb_lookup[requester-2];
      if (granted) begin
        lookup_expect_t answer = expect_lookup(request);
        if (answer.hit) seen_lookup_hit++;
        lookup_expect[requester].push_back(answer);
      end
    end

    // fills taken in this cycle join the skid buffer behind the head
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (fill_valid[bank] && fill_ready[bank]) begin
        fill_entry_t entry;
        entry.slot = int'(fill[bank].slot);
        entry.beat = int'(fill[bank].beat);
        entry.data = fill[bank].data;
        entry.last = fill[bank].last;
        entry.killed = 1'b0;
        model_skid[bank].push_back(entry);
        fill_hold[bank] = 1'b0;
      end
    end

    lane_rd_prev_valid = lane_rd_valid;
    lane_rd_prev = lane_rd;
    lane_wr_prev_valid = lane_wr_valid;
    lane_wr_prev = lane_wr;
  endtask

  // answers due this cycle, exact latency and contents
  task automatic check_answers();
    for (int reader = 0; reader < NumReaders; reader++) begin
      bit valid = (reader < NumLaneReads) ? lane_rd_rvalid[reader] : wb_rd_rvalid[reader-NumLaneReads];
      beat_data_t data = (reader < NumLaneReads) ? lane_rd_data[reader] : wb_rd_data[reader-NumLaneReads];
      bit due = (read_expect[reader].size() != 0) && (read_expect[reader][0].due == cycle);
      check(valid == due, $sformatf("reader %0d valid %0b, expected %0b", reader, valid, due));
      if (due) begin
        read_expect_t entry = read_expect[reader].pop_front();
        if (valid) begin
          check(data == entry.data, $sformatf("reader %0d data mismatch", reader));
        end
      end
    end
    for (int requester = 0; requester < NumLookups; requester++) begin
      bit valid = (requester < 2) ? lane_lookup_rsp_valid[requester] : wb_lookup_rsp_valid[requester-2];
      slot_lookup_rsp_t answer = (requester < 2) ? lane_lookup_rsp[requester] : wb_lookup_rsp[requester-2];
      bit due = (lookup_expect[requester].size() != 0) && (lookup_expect[requester][0].due == cycle);
      check(valid == due, $sformatf("lookup %0d valid %0b, expected %0b", requester, valid, due));
      if (due) begin
        lookup_expect_t expected = lookup_expect[requester].pop_front();
        if (valid) begin
          check(answer.hit == expected.hit, $sformatf(
                "lookup %0d hit %0b, expected %0b slot %0d state %0d", requester, answer.hit, expected.hit, expected.slot, expected.state));
          if (answer.hit && expected.hit) begin
            check(int'(answer.slot) == expected.slot && answer.state == expected.state, $sformatf(
                  "lookup %0d slot %0d state %0d, expected slot %0d state %0d",
                  requester,
                  answer.slot,
                  answer.state,
                  expected.slot,
                  expected.state
                  ));
          end
        end
      end
    end
  endtask

  task automatic new_phase();
    int rates[6] = '{0, 10, 30, 60, 90, 100};
    rate_alloc = rates[$urandom_range(5)];
    rate_fill = rates[1+$urandom_range(4)];
    rate_write = rates[$urandom_range(5)];
    rate_read = rates[$urandom_range(5)];
    rate_wb = rates[$urandom_range(5)];
    rate_lookup = rates[$urandom_range(5)];
    rate_reserve = rates[$urandom_range(3)];
  endtask

  task automatic in_reset(int cycles);
    drive_idle();
    rst_ni = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      check(
          lane_rd_rvalid == '0 && wb_rd_rvalid == '0 && lane_lookup_rsp_valid == '0
            && wb_lookup_rsp_valid == '0,
          "answer valid during reset");
    end
    model_reset();
    rst_ni = 1'b1;
  endtask

  // one cycle of the directed phases, requests already driven
  task automatic step();
    #2;
    sample ();
    @(posedge clk);
    #1;
    cycle++;
    check_answers();
  endtask

  // A and B congruent: slice k reads beat k of sector t - k from one bank at cycle t, and writes
  // it back into the A slot a fixed latency later. The lanes issue such a stream without
  // bubbles, so its requests must never name one sub-bank twice.
  task automatic congruent_stream(int latency, output int clashes);
    int sectors = NumBanks * (NumSlots / 2);
    int a_slot[] = new[sectors];
    int b_slot[] = new[sectors];
    bit filled;

    clashes = 0;
    directed = 1'b1;
    in_reset(3);
    check_answers();

    for (int index = 0; index < NumSlots; index++) begin
      drive_idle();
      for (int bank = 0; bank < NumBanks; bank++) begin
        int bank_sector = index / 2;
        alloc_valid[bank] = 1'b1;
        alloc[bank].cmd = cmd_idx_t'(bank_sector / NumRounds);
        alloc[bank].round = round_t'(bank_sector % NumRounds);
        alloc[bank].operand = (index % 2 != 0) ? OperandB : OperandA;
        alloc[bank].use_reserve = 1'b1;
        alloc[bank].ready_on_fill = 1'b0;
      end
      #2;
      for (int bank = 0; bank < NumBanks; bank++) begin
        int sector = bank + NumBanks * (index / 2);
        check(alloc_ready[bank], "stream allocation refused");
        if (index % 2 != 0) b_slot[sector] = int'(alloc_slot[bank]);
        else a_slot[sector] = int'(alloc_slot[bank]);
      end
      #0 step();
    end

    rate_alloc = 0;
    rate_fill = 100;
    rate_write = 0;
    rate_read = 0;
    rate_wb = 0;
    rate_lookup = 0;
    filled = 1'b0;
    for (int wait_cycle = 0; wait_cycle < 40 * NumSlots && !filled; wait_cycle++) begin
      drive();
      step();
      filled = 1'b1;
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          if (model_state[bank][slot] != SlotSourceValid) filled = 1'b0;
        end
      end
    end
    check(filled, "stream operands never filled");

    for (int time_step = 0; time_step < sectors + NumLaneSlices + latency + 2; time_step++) begin
      drive_idle();
      for (int slice = 0; slice < NumLaneSlices; slice++) begin
        int sector = time_step - slice;
        int written = time_step - latency - slice;
        if (sector >= 0 && sector < sectors) begin
          lane_rd_valid[slice] = 1'b1;
          lane_rd[slice] = '{port_idx_t'(sector % NumBanks), slot_idx_t'(a_slot[sector]),
                             beat_idx_t'(slice), 1'b0};
          lane_rd_valid[NumLaneSlices+slice] = 1'b1;
          lane_rd[NumLaneSlices+slice] = '{port_idx_t'(sector % NumBanks),
                                           slot_idx_t'(b_slot[sector]), beat_idx_t'(slice), 1'b0};
          lane_rd_key[NumLaneSlices+slice].shift = 1'b1;
        end
        if (written >= 0 && written < sectors) begin
          lane_wr_valid[slice] = 1'b1;
          lane_wr[slice].bank = port_idx_t'(written % NumBanks);
          lane_wr[slice].slot = slot_idx_t'(a_slot[written]);
          lane_wr[slice].beat = beat_idx_t'(slice);
          lane_wr[slice].data = random_beat();
        end
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int sub = 0; sub < NumSubBanks; sub++) lane_sub_used[bank][sub] = 1'b0;
      end
      for (int reader = 0; reader < NumLaneReads; reader++) begin
        if (lane_rd_valid[reader]
            && !lane_sub_take(int'(lane_rd[reader].bank),
                              (reader + ((reader >= NumLaneSlices) ? 2 : 0)) % NumSubBanks)) begin
          clashes++;
        end
      end
      for (int writer = 0; writer < NumLaneSlices; writer++) begin
        if (lane_wr_valid[writer]
            && !lane_sub_take(int'(lane_wr[writer].bank), writer % NumSubBanks)) begin
          clashes++;
        end
      end
      #1;
      #0 step();
    end

    drive_idle();
    repeat (LaneReadLatency + 2) step();
    directed = 1'b0;
  endtask


  // Link cases on bank 0, driven at the ports without the random model. Expected outcomes
  // follow the link rules: a link lands only on the producer's allocated slot before it is
  // data-complete, holds the slot through releases and flushes of the producer, and gives its
  // use back when the reader reads with release or is flushed.
  logic [QueueDepth-1:0] link_complete;
  int seen_link_grant;
  int seen_link_refusal;

  task automatic link_idle();
    drive_idle();
    data_complete = link_complete;
  endtask

  task automatic link_clock();
    @(posedge clk);
    #1;
  endtask

  // a one-cycle flush of a command, then time for its slots and map entries to clear
  task automatic link_flush(int cmd);
    link_idle();
    flush_valid = 1'b1;
    flush_cmd = cmd_idx_t'(cmd);
    link_clock();
    link_idle();
    repeat (4) link_clock();
  endtask

  // a command is data-complete before its entry is used again
  task automatic link_retire(int cmd);
    link_complete[cmd] = 1'b1;
    link_idle();
    repeat (2) link_clock();
    link_complete[cmd] = 1'b0;
    link_idle();
    link_clock();
  endtask

  task automatic link_alloc(int cmd, int round, bit ready_on_fill, output int slot,
                            input operand_e operand = OperandA);
    link_idle();
    alloc_valid[0] = 1'b1;
    alloc[0].cmd = cmd_idx_t'(cmd);
    alloc[0].operand = operand;
    alloc[0].round = round_t'(round);
    alloc[0].use_reserve = 1'b1;
    alloc[0].ready_on_fill = ready_on_fill;
    slot = -1;
    for (int tries = 0; tries < 20 && slot < 0; tries++) begin
      #1;
      if (alloc_ready[0]) slot = int'(alloc_slot[0]);
      link_clock();
    end
    check(slot >= 0, $sformatf("link case: allocation of command %0d refused", cmd));
    link_idle();
  endtask

  task automatic link_fill(int slot, output beat_data_t data[Beats]);
    for (int beat = 0; beat < Beats; beat++) begin
      bit taken = 1'b0;
      data[beat] = random_beat();
      link_idle();
      fill_valid[0] = 1'b1;
      fill[0].slot = slot_idx_t'(slot);
      fill[0].beat = beat_idx_t'(beat);
      fill[0].data = data[beat];
      fill[0].last = (beat == Beats - 1);
      for (int tries = 0; tries < 20 && !taken; tries++) begin
        #1;
        taken = fill_ready[0];
        link_clock();
      end
      check(taken, "link case: fill not taken");
    end
    link_idle();
    repeat (4) link_clock();
  endtask

  task automatic link_request(int reader, int round, int producer, int producer_round,
                              bit flush_producer, output bit ok, input bit result = 1'b0,
                              input operand_e operand = OperandA);
    bit done = 1'b0;
    ok = 1'b0;
    link_idle();
    link_valid[0] = 1'b1;
    link_req[0].cmd = cmd_idx_t'(reader);
    link_req[0].operand = operand;
    link_req[0].round = round_t'(round);
    link_req[0].producer = cmd_idx_t'(producer);
    link_req[0].producer_operand = OperandA;
    link_req[0].producer_round = round_t'(producer_round);
    link_req[0].result = result;
    if (flush_producer) begin
      flush_valid = 1'b1;
      flush_cmd = cmd_idx_t'(producer);
    end
    #1;
    check(!link_done[0], "link case: answer in the request cycle");
    link_clock();
    flush_valid = 1'b0;
    done = link_done[0];
    ok = link_ok[0];
    check(done, "link case: no answer in the cycle after the request");
    link_clock();
    link_idle();
    link_clock();
    if (ok) seen_link_grant++;
    else seen_link_refusal++;
  endtask

  task automatic link_lookup(int cmd, int round, output slot_lookup_rsp_t answer,
                             input operand_e operand = OperandA);
    bit granted = 1'b0;
    link_idle();
    wb_lookup_valid[0] = 1'b1;
    wb_lookup[0].bank = '0;
    wb_lookup[0].cmd = cmd_idx_t'(cmd);
    wb_lookup[0].operand = operand;
    wb_lookup[0].round = round_t'(round);
    for (int tries = 0; tries < 20 && !granted; tries++) begin
      #1;
      granted = wb_lookup_ready[0];
      link_clock();
    end
    link_idle();
    answer = '0;
    for (int tries = 0; tries < 10; tries++) begin
      #1;
      if (wb_lookup_rsp_valid[0]) begin
        answer = wb_lookup_rsp[0];
        break;
      end
      link_clock();
    end
    check(granted, "link case: lookup not granted");
    repeat (2) link_clock();
  endtask

  task automatic link_read(int slot, bit release_use, output beat_data_t data[Beats]);
    for (int beat = 0; beat < Beats; beat++) begin
      bit granted = 1'b0;
      bit returned = 1'b0;
      link_idle();
      wb_rd_valid[0] = 1'b1;
      wb_rd[0].bank = '0;
      wb_rd[0].slot = slot_idx_t'(slot);
      wb_rd[0].beat = beat_idx_t'(beat);
      wb_rd[0].release_use = release_use && (beat == Beats - 1);
      for (int tries = 0; tries < 20 && !granted; tries++) begin
        #1;
        granted = wb_rd_ready[0];
        link_clock();
      end
      link_idle();
      data[beat] = '0;
      for (int tries = 0; tries < 10 && !returned; tries++) begin
        #1;
        if (wb_rd_rvalid[0]) begin
          returned = 1'b1;
          data[beat] = wb_rd_data[0];
        end
        link_clock();
      end
      check(granted && returned, "link case: writeback read not served");
    end
    repeat (4) link_clock();
  endtask

  // Lane b reads of beats 0 to 7 by readers 8 to 15 in consecutive cycles, the last with
  // release_use and the reader's key, as the lanes read a linked source b (a slot without the
  // b mapping, read crossed)
  task automatic link_lane_b_read(int slot, int cmd, int round, output beat_data_t data[Beats]);
    int returned = 0;
    for (int beat = 0; beat < Beats; beat++) data[beat] = '0;
    for (int cycle_index = 0; cycle_index < Beats + LaneReadLatency + 2; cycle_index++) begin
      link_idle();
      if (cycle_index < Beats) begin
        lane_rd_valid[NumLaneSlices+cycle_index] = 1'b1;
        lane_rd[NumLaneSlices+cycle_index].bank = '0;
        lane_rd[NumLaneSlices+cycle_index].slot = slot_idx_t'(slot);
        lane_rd[NumLaneSlices+cycle_index].beat = beat_idx_t'(cycle_index);
        lane_rd[NumLaneSlices+cycle_index].release_use = (cycle_index == Beats - 1);
        lane_rd_key[NumLaneSlices+cycle_index].shift = 1'b0;
        lane_rd_key[NumLaneSlices+cycle_index].cmd = cmd_idx_t'(cmd);
        lane_rd_key[NumLaneSlices+cycle_index].round = round_t'(round);
      end
      #1;
      for (int beat = 0; beat < Beats; beat++) begin
        if (lane_rd_rvalid[NumLaneSlices+beat]) begin
          data[beat] = lane_rd_data[NumLaneSlices+beat];
          returned++;
        end
      end
      link_clock();
    end
    link_idle();
    repeat (4) link_clock();
    check(returned == Beats, $sformatf("link case: %0d of %0d lane b beats returned", returned,
                                       Beats));
  endtask

  // result-ready of one slot, and optionally a flush in the same cycle
  task automatic link_result(int slot, int flush = -1);
    link_idle();
    result_ready_valid = 1'b1;
    result_ready.bank = '0;
    result_ready.slot = slot_idx_t'(slot);
    if (flush >= 0) begin
      flush_valid = 1'b1;
      flush_cmd = cmd_idx_t'(flush);
    end
    link_clock();
    link_idle();
    repeat (4) link_clock();
  endtask

  function automatic void link_expect_read(slot_lookup_rsp_t answer, int read_slot, bit ready,
                                           string what);
    check(answer.hit && int'(answer.read_slot) == read_slot && answer.read_ready == ready,
          $sformatf("link case %s: lookup hit %0b read slot %0d ready %0b, expected read slot %0d ready %0b",
                    what, answer.hit, answer.read_slot, answer.read_ready, read_slot, ready));
  endfunction

  function automatic void link_expect(slot_lookup_rsp_t answer, bit hit, int slot,
                                      slot_state_e state, string what);
    check(answer.hit == hit && (!hit || (int'(answer.slot) == slot && answer.state == state)),
          $sformatf("link case %s: lookup hit %0b slot %0d state %0d, expected hit %0b slot %0d state %0d",
                    what, answer.hit, answer.slot, answer.state, hit, slot, state));
  endfunction

  task automatic link_cases();
    int producer_slot;
    int result_slot;
    int other_slot;
    int filler;
    bit ok;
    beat_data_t written[Beats];
    beat_data_t read_back[Beats];
    slot_lookup_rsp_t answer;

    directed = 1'b1;
    link_complete = '0;
    in_reset(3);
    link_idle();
    link_clock();

    // grant, read through the link, producer releases first
    link_alloc(0, 0, 1'b1, producer_slot);
    link_fill(producer_slot, written);
    link_request(1, 0, 0, 0, 1'b0, ok);
    check(ok, "link case: link to a filled result slot refused");
    link_lookup(1, 0, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "linked entry");
    link_read(producer_slot, 1'b1, read_back);
    link_lookup(1, 0, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "link holds the slot");
    link_read(producer_slot, 1'b1, read_back);
    check(read_back == written, "link case: reader read other data than the producer's result");
    link_lookup(1, 0, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "slot freed by the last use");
    link_retire(0);
    link_retire(1);

    // a linked reader sees the producer's state, source-valid until the result is ready
    link_alloc(2, 0, 1'b0, producer_slot);
    link_fill(producer_slot, written);
    link_request(3, 0, 2, 0, 1'b0, ok);
    check(ok, "link case: link to a source-valid slot refused");
    link_lookup(3, 0, answer);
    link_expect(answer, 1'b1, producer_slot, SlotSourceValid, "link before the result");

    // refusals: producer data-complete, producer without a slot, producer flushed in the check
    link_read(producer_slot, 1'b1, read_back);
    link_complete[2] = 1'b1;
    link_request(1, 1, 2, 0, 1'b0, ok);
    check(!ok, "link case: link to a data-complete producer granted");
    link_complete[2] = 1'b0;
    link_request(1, 2, 2, 5, 1'b0, ok);
    check(!ok, "link case: link to a producer without a slot granted");
    link_alloc(0, 1, 1'b1, other_slot);
    link_fill(other_slot, written);
    link_request(1, 3, 0, 1, 1'b1, ok);
    check(!ok, "link case: link in the flush cycle of its producer granted");
    link_lookup(0, 1, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "flushed producer without links");
    link_retire(0);
    link_retire(1);

    // the producer left at data-complete, the reader's entry still reaches the slot
    link_lookup(3, 0, answer);
    link_expect(answer, 1'b1, producer_slot, SlotSourceValid, "link after the producer left");
    link_read(producer_slot, 1'b1, read_back);
    link_lookup(3, 0, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "slot freed by its last link");
    link_retire(3);

    // a flushed reader gives its link use back and leaves the producer's slot
    link_alloc(0, 2, 1'b1, producer_slot);
    link_fill(producer_slot, written);
    link_request(1, 4, 0, 2, 1'b0, ok);
    check(ok, "link case: second link refused");
    link_flush(1);
    link_lookup(1, 4, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "flushed reader");
    link_lookup(0, 2, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "producer after the reader flush");
    link_read(producer_slot, 1'b1, read_back);
    link_lookup(0, 2, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "producer release after the reader flush");
    link_retire(0);
    link_retire(1);

    // a flushed producer leaves a linked slot, a new slot of its key is flushed alone
    link_alloc(2, 1, 1'b1, producer_slot);
    link_fill(producer_slot, written);
    link_request(3, 1, 2, 1, 1'b0, ok);
    check(ok, "link case: third link refused");
    link_flush(2);
    link_lookup(2, 1, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "flushed producer");
    link_lookup(3, 1, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "link after its producer flush");
    link_retire(2);
    link_lookup(3, 1, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "link after its producer retired");
    link_alloc(2, 1, 1'b1, other_slot);
    check(other_slot != producer_slot, "link case: linked slot allocated again");
    link_flush(2);
    link_lookup(3, 1, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "link after a second flush");
    link_read(producer_slot, 1'b1, read_back);
    check(read_back == written, "link case: flushed producer's result lost");
    link_lookup(3, 1, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "orphan freed by its reader");
    link_retire(2);
    link_retire(3);

    // a data-complete reader's link entry is cleared
    link_alloc(0, 3, 1'b1, producer_slot);
    link_fill(producer_slot, written);
    link_request(1, 5, 0, 3, 1'b0, ok);
    check(ok, "link case: fourth link refused");
    link_read(producer_slot, 1'b1, read_back);
    link_complete[1] = 1'b1;
    link_idle();
    repeat (2) link_clock();
    link_complete[1] = 1'b0;
    link_lookup(1, 5, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "data-complete reader");
    link_lookup(0, 3, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "producer after its reader left");
    link_read(producer_slot, 1'b1, read_back);
    link_lookup(0, 3, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "producer release after its reader left");
    link_retire(0);

    // A source b link. The lanes read the producer's slot crossed and give the use back under
    // the reader's key, so a later flush of the reader leaves the producer's own use in place.
    link_alloc(0, 0, 1'b1, producer_slot);
    link_fill(producer_slot, written);
    link_request(1, 0, 0, 0, 1'b0, ok, 1'b0, OperandB);
    check(ok, "link case: source b link refused");
    link_lookup(1, 0, answer, OperandB);
    link_expect_read(answer, producer_slot, 1'b1, "source b link");
    check(!answer.read_shift, "link case: source b link read with the b mapping");
    link_lane_b_read(producer_slot, 1, 0, read_back);
    check(read_back == written, "link case: crossed lane b read returned other data");
    link_lookup(1, 0, answer, OperandB);
    link_expect(answer, 1'b0, 0, SlotFree, "source b entry after the lanes' release");
    link_flush(1);
    link_lookup(0, 0, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "producer after a read b link flush");
    link_read(producer_slot, 1'b1, read_back);
    link_lookup(0, 0, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "producer release after a read b link flush");
    link_retire(0);
    link_retire(1);

    // a source b link that the lanes never read is given back by the reader's flush
    link_alloc(2, 1, 1'b1, producer_slot);
    link_fill(producer_slot, written);
    link_request(3, 1, 2, 1, 1'b0, ok, 1'b0, OperandB);
    check(ok, "link case: second source b link refused");
    link_flush(3);
    link_lookup(3, 1, answer, OperandB);
    link_expect(answer, 1'b0, 0, SlotFree, "flushed source b link");
    link_read(producer_slot, 1'b1, read_back);
    link_lookup(2, 1, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "producer release after an unread b link flush");
    link_retire(2);
    link_retire(3);

    // A lane source a linked with a result slot. The lanes read the producer's slot once its
    // result is ready and write the fresh slot, and the link use ends with the reader's result.
    link_alloc(0, 0, 1'b0, producer_slot);
    link_fill(producer_slot, written);
    link_request(1, 0, 0, 0, 1'b0, ok, 1'b1);
    check(ok, "link case: result link refused");
    link_lookup(1, 0, answer);
    result_slot = int'(answer.slot);
    check(answer.hit && answer.state == SlotSourceValid && result_slot != producer_slot,
          "link case: result link without a fresh source-valid slot");
    link_expect_read(answer, producer_slot, 1'b0, "result link before the producer's result");
    link_result(producer_slot);
    link_lookup(1, 0, answer);
    link_expect_read(answer, producer_slot, 1'b1, "result link after the producer's result");
    link_result(result_slot);
    link_lookup(1, 0, answer);
    link_expect(answer, 1'b1, result_slot, SlotResultReady, "result slot after its result");
    link_lookup(0, 0, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "producer after the reader's result");
    link_read(producer_slot, 1'b1, read_back);
    check(read_back == written, "link case: producer data changed under a result link");
    link_lookup(0, 0, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "producer freed after the reader's result");
    link_read(result_slot, 1'b1, read_back);
    link_lookup(1, 0, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "result slot freed by its writeback");
    link_retire(0);
    link_retire(1);

    // a flushed result link gives the producer's use back once
    link_alloc(2, 0, 1'b0, producer_slot);
    link_fill(producer_slot, written);
    link_request(3, 0, 2, 0, 1'b0, ok, 1'b1);
    check(ok, "link case: second result link refused");
    link_flush(3);
    link_lookup(3, 0, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "flushed result link");
    link_lookup(2, 0, answer);
    link_expect(answer, 1'b1, producer_slot, SlotSourceValid, "producer after a result link flush");
    link_read(producer_slot, 1'b1, read_back);
    link_lookup(2, 0, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "producer release after a result link flush");
    link_retire(2);
    link_retire(3);

    // the reader's result and its flush in one cycle give the use back once
    link_alloc(0, 1, 1'b1, producer_slot);
    link_fill(producer_slot, written);
    link_request(1, 1, 0, 1, 1'b0, ok, 1'b1);
    check(ok, "link case: third result link refused");
    link_lookup(1, 1, answer);
    result_slot = int'(answer.slot);
    link_expect_read(answer, producer_slot, 1'b1, "result link to a copy result");
    link_result(result_slot, 1);
    link_lookup(1, 1, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "result slot flushed with its result");
    link_lookup(0, 1, answer);
    link_expect(answer, 1'b1, producer_slot, SlotResultReady, "producer after result and flush");
    link_read(producer_slot, 1'b1, read_back);
    link_lookup(0, 1, answer);
    link_expect(answer, 1'b0, 0, SlotFree, "producer release after result and flush");
    link_retire(0);
    link_retire(1);

    // cap: a link needs more free slots than the reserve, and linked slots do not count
    link_alloc(2, 2, 1'b1, producer_slot);
    link_fill(producer_slot, written);
    for (int slot = 0; slot < int'(SlotsPerBank) - int'(SlotReserve) - 2; slot++) begin
      int key = slot % NumRounds;
      int group = slot / NumRounds;
      link_alloc(group % 2 == 0 ? 3 : 0, key, 1'b0, filler, group < 2 ? OperandD : OperandB);
    end
    link_request(1, 6, 2, 2, 1'b0, ok);
    check(ok, "link case: link with one slot above the reserve refused");
    link_request(1, 7, 2, 2, 1'b0, ok);
    check(ok, "link case: second link with one slot above the reserve refused");
    link_alloc(0, 6, 1'b0, filler, OperandA);
    link_request(3, 2, 2, 2, 1'b0, ok);
    check(!ok, "link case: link with the reserve alone free granted");

    link_idle();
    repeat (4) link_clock();
    check(seen_link_grant >= 8 && seen_link_refusal >= 4, "link cases not all exercised");
    $display("links: %0d granted, %0d refused", seen_link_grant, seen_link_refusal);
    in_reset(3);
    directed = 1'b0;
  endtask

  initial begin
    begin
      int unsigned seed = Seed;
      void'($value$plusargs("SEED=%d", seed));
      void'($urandom(seed));
    end
    passed = 0;
    failed = 0;
    cycle  = 0;
    directed = 1'b0;
    drive_idle();
    new_phase();
    @(posedge clk);
    #1;
    in_reset(3);

    for (cycle = 0; cycle < int'(NumCycles); cycle++) begin
      // a reset in mid-traffic, with traffic from the first cycle after it
      if (cycle == int'(NumCycles) / 2) begin
        in_reset(4);
      end
      if (cycle % 400 == 0) begin
        new_phase();
      end
      // fill up the banks now and then
      if (cycle % 2000 == 1000) begin
        rate_alloc = 100;
        rate_read = 0;
        rate_wb = 0;
      end
      check_answers();
      drive();
      #2;
      sample ();
      @(posedge clk);
      #1;
    end

    // the b mapping keeps a congruent stream free of clashes at the lanes' write distance
    if (NumBanks >= NumLaneSlices) begin
      int clashes;
      congruent_stream(StreamLatency, clashes);
      check(clashes == 0, $sformatf(
            "congruent stream at latency %0d named a sub-bank twice %0d times", StreamLatency,
            clashes));
      $display("congruent stream: latency %0d, %0d clashes", StreamLatency, clashes);
    end

    link_cases();

    check(seen_fill_backpressure > 0, "fill backpressure not exercised");
    check(seen_fill_blocked > 0, "fill behind a lane access not exercised");
    check(seen_wb_behind_fill > 0, "writeback behind a fill not exercised");
    check(seen_wb_withdrawn > 0, "withdrawn writeback reservation not exercised");
    check(seen_wb_moved > 0, "writeback request off its reserved sub-bank not exercised");
    check(seen_flush > 0, "flush not exercised");
    check(seen_flush_kill > 0, "flush of a buffered fill not exercised");
    check(seen_port_conflict > 0, "two lane reads of one kind in one bank not exercised");
    check(seen_full_refusal > 0, "full bank refusal not exercised");
    check(seen_reserve_refusal > 0, "reserve refusal not exercised");
    check(seen_reserve_grant > 0, "reserve grant not exercised");
    check(seen_multi_free > 0, "several releases in one bank not exercised");
    check(seen_lookup_hit > 0, "lookup hit not exercised");
    check(seen_class_conflict > 0, "writeback behind a lane access not exercised");
    check(seen_key_reuse > 0, "key reuse bank_sector two cycles of its release not exercised");
    $display(
        "scenarios: full %0d reserve-refused %0d reserve-granted %0d multi-free %0d hits %0d conflicts %0d reuse %0d",
        seen_full_refusal, seen_reserve_refusal, seen_reserve_grant, seen_multi_free,
        seen_lookup_hit, seen_class_conflict, seen_key_reuse);
    $display(
        "fills: backpressure %0d blocked %0d, writeback behind fill %0d, flushes %0d killed %0d, port conflicts %0d",
        seen_fill_backpressure, seen_fill_blocked, seen_wb_behind_fill, seen_flush,
        seen_flush_kill, seen_port_conflict);
    $display("writeback reservations: withdrawn %0d, request moved %0d", seen_wb_withdrawn,
             seen_wb_moved);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
