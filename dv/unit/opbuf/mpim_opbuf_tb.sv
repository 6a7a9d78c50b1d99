module mpim_opbuf_tb;
  import mpim_pkg::*;

  parameter int unsigned NumPorts = 4;
  parameter int unsigned QueueDepth = 8;
  parameter int unsigned SlotsPerBank = 8;
  parameter int unsigned SlotReserve = 2;
  parameter int unsigned NumCycles = 20000;
  parameter int unsigned Seed = 1;

  // read data returns this many cycles after the grant
  localparam int unsigned BufReadLatency = 3;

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
  logic             [              1:0] lane_lookup_valid;
  slot_lookup_t     [              1:0] lane_lookup;
  logic             [              1:0] lane_lookup_ready;
  logic             [              1:0] lane_lookup_rsp_valid;
  slot_lookup_rsp_t [              1:0] lane_lookup_rsp;
  logic             [ NumLaneReads-1:0] lane_rd_valid;
  buf_rreq_t        [ NumLaneReads-1:0] lane_rd;
  logic             [ NumLaneReads-1:0] lane_rd_ready;
  logic             [ NumLaneReads-1:0] lane_rd_rvalid;
  beat_data_t       [ NumLaneReads-1:0] lane_rd_data;
  logic             [NumLaneSlices-1:0] lane_wr_valid;
  buf_wreq_t        [NumLaneSlices-1:0] lane_wr;
  logic             [NumLaneSlices-1:0] lane_wr_ready;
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
    .lanes_opbuf_lookup_valid_i(lane_lookup_valid),
    .lanes_opbuf_lookup_i(lane_lookup),
    .opbuf_lanes_lookup_ready_o(lane_lookup_ready),
    .opbuf_lanes_lookup_rsp_valid_o(lane_lookup_rsp_valid),
    .opbuf_lanes_lookup_rsp_o(lane_lookup_rsp),
    .lanes_opbuf_rd_valid_i(lane_rd_valid),
    .lanes_opbuf_rd_i(lane_rd),
    .opbuf_lanes_rd_ready_o(lane_rd_ready),
    .opbuf_lanes_rd_valid_o(lane_rd_rvalid),
    .opbuf_lanes_rd_data_o(lane_rd_data),
    .lanes_opbuf_wr_valid_i(lane_wr_valid),
    .lanes_opbuf_wr_i(lane_wr),
    .opbuf_lanes_wr_ready_o(lane_wr_ready),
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
    .opbuf_wb_rd_data_o(wb_rd_data)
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
    end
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
  int lane_read_cands[$];
  int wb_read_cands[$];
  int held_slots[NumBanks][$];
  bit release_requested[NumBanks*NumSlots];

  function automatic void gather();
    write_cands.delete();
    result_cands.delete();
    lane_read_cands.delete();
    wb_read_cands.delete();
    for (int ref_id = 0; ref_id < NumBanks * NumSlots; ref_id++) begin
      release_requested[ref_id] = 1'b0;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      fill_slots[bank].delete();
      held_slots[bank].delete();
      for (int slot = 0; slot < NumSlots; slot++) begin
        int ref_id = bank * NumSlots + slot;
        case (model_state[bank][slot])
          SlotFilling: begin
            fill_slots[bank].push_back(slot);
            held_slots[bank].push_back(slot);
          end
          SlotSourceValid: begin
            held_slots[bank].push_back(slot);
            lane_read_cands.push_back(ref_id);
            if (model_role[bank][slot] == RoleResult) begin
              if (model_written[bank][slot] == AllBeats) begin
                result_cands.push_back(ref_id);
              end else begin
                write_cands.push_back(ref_id);
              end
            end
          end
          SlotResultReady: begin
            held_slots[bank].push_back(slot);
            wb_read_cands.push_back(ref_id);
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

  // a consumer reads unread beats first and releases with the last one
  function automatic buf_rreq_t consumer_read(int ref_id, bit may_release);
    buf_rreq_t request;
    int bank = ref_id / NumSlots;
    int slot = ref_id % NumSlots;
    int beat = $urandom_range(Beats - 1);
    if (may_release && chance(80)) begin
      for (int probe = 0; probe < Beats; probe++) begin
        if (!model_read[bank][slot][(beat+probe)%Beats]) begin
          beat = (beat + probe) % Beats;
          break;
        end
      end
    end
    request.bank = port_idx_t'(bank);
    request.slot = slot_idx_t'(slot);
    request.beat = beat_idx_t'(beat);
    // one release request per slot and cycle, or two grants would free it twice
    request.release_use = may_release && ((model_read[bank][slot] | (1 << beat)) == AllBeats)
                       && !release_requested[ref_id];
    if (request.release_use) begin
      release_requested[ref_id] = 1'b1;
    end
    return request;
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

  // drive one cycle of requests from the model
  task automatic drive();
    gather();

    for (int bank = 0; bank < NumBanks; bank++) begin
      alloc_valid[bank] = chance(rate_alloc);
      alloc[bank].use_reserve = chance(rate_reserve);
      alloc[bank].ready_on_fill = chance(40);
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
        if (key < 0) begin
          alloc_valid[bank] = 1'b0;
        end else begin
          alloc[bank].operand = operand_e'(key / KeysPerOperand);
          alloc[bank].cmd = cmd_idx_t'((key % KeysPerOperand) / NumRounds);
          alloc[bank].round = round_t'(key % NumRounds);
        end
      end

      fill_valid[bank] = 1'b0;
      fill[bank] = '0;
      if (fill_slots[bank].size() != 0 && chance(rate_fill)) begin
        int slot = pick(fill_slots[bank]);
        fill_valid[bank] = 1'b1;
        fill[bank].slot  = slot_idx_t'(slot);
        fill[bank].beat  = beat_idx_t'(model_fill_beat[bank][slot]);
        fill[bank].data  = random_beat();
        fill[bank].last  = (model_fill_beat[bank][slot] == Beats - 1);
      end
    end

    for (int writer = 0; writer < NumLaneSlices; writer++) begin
      lane_wr_valid[writer] = 1'b0;
      lane_wr[writer] = '0;
      if (write_cands.size() != 0 && chance(rate_write)) begin
        int ref_id = pick(write_cands);
        lane_wr_valid[writer] = 1'b1;
        lane_wr[writer].bank  = port_idx_t'(ref_id / NumSlots);
        lane_wr[writer].slot  = slot_idx_t'(ref_id % NumSlots);
        lane_wr[writer].beat  = beat_idx_t'($urandom_range(Beats - 1));
        lane_wr[writer].data  = random_beat();
      end
    end

    result_ready_valid = 1'b0;
    result_ready = '0;
    if (result_cands.size() != 0 && chance(50)) begin
      int ref_id = pick(result_cands);
      result_ready_valid = 1'b1;
      result_ready.bank  = port_idx_t'(ref_id / NumSlots);
      result_ready.slot  = slot_idx_t'(ref_id % NumSlots);
    end

    for (int reader = 0; reader < NumLaneReads; reader++) begin
      lane_rd_valid[reader] = 1'b0;
      lane_rd[reader] = '0;
      if (lane_read_cands.size() != 0 && chance(rate_read)) begin
        int ref_id = pick(lane_read_cands);
        int bank = ref_id / NumSlots;
        int slot = ref_id % NumSlots;
        // a slot named in this cycle's result-ready is no longer a lane source
        if (!(result_ready_valid && int'(result_ready.bank) == bank && int'(result_ready.slot) == slot)) begin
          lane_rd_valid[reader] = 1'b1;
          lane_rd[reader] = consumer_read(ref_id, model_role[bank][slot] == RoleSource);
        end
      end
    end

    for (int port = 0; port < NumPorts; port++) begin
      wb_rd_valid[port] = 1'b0;
      wb_rd[port] = '0;
      if (wb_read_cands.size() != 0 && chance(rate_wb)) begin
        wb_rd_valid[port] = 1'b1;
        wb_rd[port] = consumer_read(pick(wb_read_cands), 1'b1);
      end
      wb_lookup_valid[port] = chance(rate_lookup);
      wb_lookup[port] = random_lookup();
    end

    for (int lane = 0; lane < 2; lane++) begin
      lane_lookup_valid[lane] = chance(rate_lookup);
      lane_lookup[lane] = random_lookup();
    end
  endtask

  task automatic drive_idle();
    alloc_valid = '0;
    alloc = '0;
    fill_valid = '0;
    fill = '0;
    lane_lookup_valid = '0;
    lane_lookup = '0;
    lane_rd_valid = '0;
    lane_rd = '0;
    lane_wr_valid = '0;
    lane_wr = '0;
    result_ready_valid = 1'b0;
    result_ready = '0;
    wb_lookup_valid = '0;
    wb_lookup = '0;
    wb_rd_valid = '0;
    wb_rd = '0;
  endtask

  // grants of the cycle, applied to the model in access order
  task automatic sample ();
    int releases_per_bank[NumBanks];
    int free_before[NumBanks];

    for (int bank = 0; bank < NumBanks; bank++) begin
      releases_per_bank[bank] = 0;
      free_before[bank] = free_count(bank);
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
          model_fill_beat[bank][slot] = 0;
          model_written[bank][slot] = 0;
          model_read[bank][slot] = 0;
          model_result_sent[bank][slot] = 1'b0;
          model_map[bank][key] = slot;
        end
      end
    end

    // fills, always accepted
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (fill_valid[bank]) begin
        int slot = int'(fill[bank].slot);
        model_data[bank][slot][fill[bank].beat] = fill[bank].data;
        model_fill_beat[bank][slot]++;
        if (fill[bank].last) begin
          model_state[bank][slot] = model_ready_on_fill[bank][slot] ? SlotResultReady : SlotSourceValid;
          model_role[bank][slot] = chance(50) ? RoleResult : RoleSource;
        end
      end
    end

    // lane result writes
    for (int writer = 0; writer < NumLaneSlices; writer++) begin
      if (lane_wr_ready[writer]) begin
        int bank = int'(lane_wr[writer].bank);
        int slot = int'(lane_wr[writer].slot);
        model_data[bank][slot][lane_wr[writer].beat] = lane_wr[writer].data;
        model_written[bank][slot] |= 1 << lane_wr[writer].beat;
      end
    end

    // per sub-bank: fill, then lane writes, then lane reads, then writeback reads
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int sub = 0; sub < 4; sub++) begin
        int wanted[4] = '{0, 0, 0, 0};
        int granted[4] = '{0, 0, 0, 0};
        int top_class = 4;
        int granted_class = 4;
        if (fill_valid[bank] && int'(fill[bank].beat[1:0]) == sub) begin
          wanted[0]++;
          granted[0]++;
        end
        for (int writer = 0; writer < NumLaneSlices; writer++) begin
          if (lane_wr_valid[writer] && int'(lane_wr[writer].bank) == bank
              && int'(lane_wr[writer].beat[1:0]) == sub) begin
            wanted[1]++;
            granted[1] += lane_wr_ready[writer];
          end
        end
        for (int reader = 0; reader < NumLaneReads; reader++) begin
          if (lane_rd_valid[reader] && int'(lane_rd[reader].bank) == bank
              && int'(lane_rd[reader].beat[1:0]) == sub) begin
            wanted[2]++;
            granted[2] += lane_rd_ready[reader];
          end
        end
        for (int port = 0; port < NumPorts; port++) begin
          if (wb_rd_valid[port] && int'(wb_rd[port].bank) == bank && int'(wb_rd[port].beat[1:0]) == sub) begin
            wanted[3]++;
            granted[3] += wb_rd_ready[port];
          end
        end
        for (int class_id = 3; class_id >= 0; class_id--) begin
          if (wanted[class_id] != 0) top_class = class_id;
          if (granted[class_id] != 0) granted_class = class_id;
        end
        check(
            granted[0] + granted[1] + granted[2] + granted[3] == ((top_class < 4) ? 1 : 0)
              && granted_class == top_class,
            $sformatf(
            "bank %0d sub-bank %0d granted class %0d, highest request class %0d",
            bank,
            sub,
            granted_class,
            top_class
            ));
      end
    end

    // reads, data as of the grant
    for (int reader = 0; reader < NumReaders; reader++) begin
      bit granted = (reader < NumLaneReads) ? lane_rd_ready[reader] : wb_rd_ready[reader-NumLaneReads];
      buf_rreq_t request = (reader < NumLaneReads) ? lane_rd[reader] : wb_rd[reader-NumLaneReads];
      bit requested = (reader < NumLaneReads) ? lane_rd_valid[reader] : wb_rd_valid[reader-NumLaneReads];
      if (granted) begin
        read_expect_t entry;
        int bank = int'(request.bank);
        int slot = int'(request.slot);
        entry.due  = cycle + BufReadLatency;
        entry.data = model_data[bank][slot][request.beat];
        read_expect[reader].push_back(entry);
        model_read[bank][slot] |= 1 << request.beat;
      end
      // a writeback read that lost its sub-bank to a lane read
      if (requested && !granted && reader >= NumLaneReads) begin
        for (int lane = 0; lane < NumLaneReads; lane++) begin
          if (lane_rd_ready[lane] && lane_rd[lane].bank == request.bank
              && lane_rd[lane].beat[1:0] == request.beat[1:0]) begin
            seen_class_conflict++;
          end
        end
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
      bit granted = (reader < NumLaneReads) ? lane_rd_ready[reader] : wb_rd_ready[reader-NumLaneReads];
      buf_rreq_t request = (reader < NumLaneReads) ? lane_rd[reader] : wb_rd[reader-NumLaneReads];
      if (granted && request.release_use) begin
        releases_per_bank[int'(request.bank)]++;
        release_use(int'(request.bank), int'(request.slot));
      end
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (releases_per_bank[bank] > 1) seen_multi_free++;
    end

    // one lookup per bank, lanes first
    for (int bank = 0; bank < NumBanks; bank++) begin
      int lane_wanted = 0;
      int wb_wanted = 0;
      int lane_granted = 0;
      int wb_granted = 0;
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_lookup_valid[lane] && int'(lane_lookup[lane].bank) == bank) begin
          lane_wanted++;
          lane_granted += lane_lookup_ready[lane];
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (wb_lookup_valid[port] && int'(wb_lookup[port].bank) == bank) begin
          wb_wanted++;
          wb_granted += wb_lookup_ready[port];
        end
      end
      check(
          (lane_wanted != 0) ? (lane_granted == 1 && wb_granted == 0)
                               : (lane_granted == 0 && wb_granted == ((wb_wanted != 0) ? 1 : 0)),
          $sformatf("bank %0d lookup grants lane %0d writeback %0d", bank, lane_granted, wb_granted
          ));
    end

    // lookups see every event of the grant cycle
    for (int requester = 0; requester < NumLookups; requester++) begin
      bit granted = (requester < 2) ? lane_lookup_ready[requester] : wb_lookup_ready[requester-2];
      slot_lookup_t request = (requester < 2) ? lane_lookup[requester] : wb_lookup[requester-2];
      if (granted) begin
        lookup_expect_t answer = expect_lookup(request);
        if (answer.hit) seen_lookup_hit++;
        lookup_expect[requester].push_back(answer);
      end
    end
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
                "lookup %0d hit %0b, expected %0b", requester, answer.hit, expected.hit));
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

  initial begin
    begin
      int unsigned seed = Seed;
      void'($value$plusargs("SEED=%d", seed));
      void'($urandom(seed));
    end
    passed = 0;
    failed = 0;
    cycle  = 0;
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

    check(seen_full_refusal > 0, "full bank refusal not exercised");
    check(seen_reserve_refusal > 0, "reserve refusal not exercised");
    check(seen_reserve_grant > 0, "reserve grant not exercised");
    check(seen_multi_free > 0, "several releases in one bank not exercised");
    check(seen_lookup_hit > 0, "lookup hit not exercised");
    check(seen_class_conflict > 0, "read class conflict not exercised");
    check(seen_key_reuse > 0, "key reuse within two cycles of its release not exercised");
    $display(
        "scenarios: full %0d reserve-refused %0d reserve-granted %0d multi-free %0d hits %0d conflicts %0d reuse %0d",
        seen_full_refusal, seen_reserve_refusal, seen_reserve_grant, seen_multi_free,
        seen_lookup_hit, seen_class_conflict, seen_key_reuse);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
