module mpim_fetch_walker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned Port = 0,
  localparam int unsigned QueueIdxW = $clog2(QueueDepth),
  localparam int unsigned ReadErrKeyW = SectorIdxW + 2,
  localparam int unsigned WalkerKeyW = 1 + 2 * QueueIdxW,
  localparam int unsigned TagCountW = $clog2(VaultReadTags + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // per-entry fields shared by every walker
  input logic         [QueueDepth-1:0]                 fetch_entry_visible_i,
  input logic         [QueueDepth-1:0]                 fetch_entry_from_head_i,
  input logic         [ QueueIdxW-1:0]                 fetch_head_index_i,
  input logic         [QueueDepth-1:0]                 fetch_entry_work_i,
  input logic         [QueueDepth-1:0]                 fetch_entry_run_i,
  input logic         [QueueDepth-1:0]                 fetch_entry_fill_i,
  input logic         [QueueDepth-1:0]                 fetch_entry_two_i,
  input logic         [QueueDepth-1:0]                 fetch_entry_ready_on_fill_i,
  input logic         [QueueDepth-1:0][SectorCntW-1:0] fetch_entry_sectors_i,
  input sector_addr_t [QueueDepth-1:0]                 fetch_entry_first_base_i,
  input sector_addr_t [QueueDepth-1:0]                 fetch_entry_second_base_i,
  input logic         [QueueDepth-1:0]                 fetch_entry_wide_i,
  input logic         [QueueDepth-1:0][          63:0] fetch_entry_scalar_i,
  input logic         [QueueDepth-1:0]                 seq_src_wait_i,
  input src_producer_t [QueueDepth-1:0]                fetch_entry_a_producer_i,
  input src_producer_t [QueueDepth-1:0]                fetch_entry_b_producer_i,
  input logic         [ TagCountW-1:0]                 fetch_tag_limit_i,

  // oldest command still allocating over all walkers
  output logic [WalkerKeyW-1:0] walker_key_o,
  input  logic                  fetch_oldest_valid_i,
  input  logic [ QueueIdxW-1:0] fetch_oldest_entry_i,

  // per-entry progress of this port
  output logic [QueueDepth-1:0]                  walker_done_o,
  output logic [QueueDepth-1:0][ReadErrKeyW-1:0] walker_err_key_o,

  // sector reads
  output logic          fetch_vp_ar_valid_o,
  output engine_rreq_t  fetch_vp_ar_o,
  input  logic          vp_fetch_ar_ready_i,
  input  logic          vp_fetch_r_valid_i,
  input  engine_rdata_t vp_fetch_r_i,
  output logic          fetch_vp_r_ready_o,

  // slot allocation and fills
  output logic        fetch_opbuf_alloc_valid_o,
  output slot_alloc_t fetch_opbuf_alloc_o,
  input  logic        opbuf_fetch_alloc_ready_i,
  input  slot_idx_t   opbuf_fetch_alloc_slot_i,
  output logic        fetch_opbuf_fill_valid_o,
  output slot_fill_t  fetch_opbuf_fill_o,
  input  logic        opbuf_fetch_fill_ready_i,

  // links to an older command's result
  output logic       fetch_opbuf_link_valid_o,
  output slot_link_t fetch_opbuf_link_o,
  input  logic       opbuf_fetch_link_done_i,
  input  logic       opbuf_fetch_link_ok_i,

  // tag use and stalls
  output logic [TagCountW-1:0] walker_tags_held_o,
  output logic                 walker_tag_claim_o,
  output logic                 walker_tag_stall_o,
  output logic                 walker_slot_stall_o
);

  localparam int unsigned PortSelW = $clog2(NumPorts);
  localparam int unsigned UpperW = SectorAddrW - PortSelW;
  localparam int unsigned RoundBits = SectorIdxW - PortSelW;
  localparam int unsigned Rounds = MaxSectors / NumPorts;
  localparam int unsigned VisitW = RoundBits + 1;
  localparam int unsigned RoundCountW = $clog2(Rounds + 1);
  localparam int unsigned TagW = $clog2(VaultReadTags);

  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [PortSelW-1:0] port_sel_t;
  typedef logic [UpperW-1:0] upper_t;
  typedef logic [RoundBits-1:0] port_round_t;
  typedef logic [VisitW-1:0] visit_t;
  typedef logic [RoundCountW-1:0] round_count_t;
  typedef logic [TagW-1:0] tag_t;

  typedef logic [SectorIdxW+1:0] producer_offset_t;

  // producer sectors that a source reads, as an offset and a count
  typedef struct packed {
    producer_offset_t offset;
    logic [SectorCntW-1:0] sectors;
  } walk_hold_t;

  // a lane operation's linked source a takes a result slot in the same bank with its link
  typedef struct packed {
    cmd_idx_t entry;
    walk_hold_t hold;
    logic [SectorCntW-1:0] whole;
    logic home;
    logic fill;
  } walk_producer_t;

  typedef struct packed {
    upper_t upper;
    port_sel_t offset;
  } walk_operand_t;

  typedef struct packed {
    entry_t entry;
    logic fill;
    logic ready_on_fill;
    logic two;
    logic b_first;
    walk_operand_t a;
    walk_operand_t b;
    walk_producer_t a_producer;
    walk_producer_t b_producer;
    visit_t last;
  } walk_cmd_t;

  typedef struct packed {
    entry_t entry;
    logic fill;
    tag_t tag;
    sector_idx_t sector;
    sector_addr_t addr;
  } alloc_side_t;

  function automatic logic [QueueDepth-1:0] lowest_set(logic [QueueDepth-1:0] bits);
    logic [QueueDepth-1:0] below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < QueueDepth; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  function automatic entry_t encode_entry(logic [QueueDepth-1:0] onehot);
    entry_t index;
    index = '0;
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      index |= onehot[entry] ? entry_t'(entry) : '0;
    end
    return index;
  endfunction

  // the first sector at this port, a borrow past the base port moves to the next round
  function automatic walk_operand_t place_operand(sector_addr_t base);
    logic [PortSelW:0] offset;
    offset = {1'b0, port_sel_t'(Port)} - {1'b0, base[PortSelW-1:0]};
    return '{
        upper: base[SectorAddrW-1:PortSelW] + upper_t'(offset[PortSelW]),
        offset: offset[PortSelW-1:0]
    };
  endfunction

  // sectors of one operand at this port, offset + r * NumPorts below the count
  function automatic round_count_t port_sectors(port_sel_t offset,
                                                logic [SectorCntW-1:0] sectors);
    logic [SectorCntW-1:0] span;
    span = sectors - SectorCntW'(offset) - 1'b1;
    return (SectorCntW'(offset) < sectors) ? round_count_t'(span >> PortSelW) + 1'b1 : '0;
  endfunction

  // next command with work here, oldest first
  logic [QueueDepth-1:0] todo_q;
  logic [QueueDepth-1:0] candidate;
  logic [QueueDepth-1:0] candidate_young;
  logic [QueueDepth-1:0] candidate_onehot;
  logic candidate_any;
  entry_t candidate_entry;
  logic pick_valid_q;
  entry_t pick_entry_q;
  logic pick_load;
  logic cur_take;

  assign candidate = todo_q & fetch_entry_visible_i & fetch_entry_work_i & fetch_entry_run_i;
  assign candidate_young = candidate & fetch_entry_from_head_i;
  assign candidate_onehot = lowest_set((candidate_young != '0) ? candidate_young : candidate);
  assign candidate_any = (candidate != '0);
  assign candidate_entry = encode_entry(candidate_onehot);
  assign pick_load = !pick_valid_q || cur_take;

  // an entry is armed while it is not visible, so a reused entry starts afresh
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      todo_q <= '1;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (!fetch_entry_visible_i[entry]) begin
          todo_q[entry] <= 1'b1;
        end else if (pick_load && candidate_onehot[entry]) begin
          todo_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_entry_q <= '0;
    end else if (pick_load) begin
      pick_valid_q <= candidate_any;
      pick_entry_q <= candidate_entry;
    end
  end

  // fields of the picked command at this port
  walk_cmd_t pick_cmd;
  walk_operand_t pick_a;
  walk_operand_t pick_b;
  round_count_t pick_a_sectors;
  round_count_t pick_b_sectors;
  logic pick_b_first;
  logic [SectorCntW-1:0] pick_sectors;

  assign pick_sectors = fetch_entry_sectors_i[pick_entry_q];

  // the producer valid bits are read live at each visit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walk_producer_t walk_producer(src_producer_t producer);
    return '{
        entry: producer.entry,
        hold: '{offset: producer.offset, sectors: producer.sectors},
        whole: producer.whole,
        home: producer.home,
        fill: producer.fill
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  walk_producer_t pick_a_producer;
  walk_producer_t pick_b_producer;

  assign pick_a_producer = walk_producer(fetch_entry_a_producer_i[pick_entry_q]);
  assign pick_b_producer = walk_producer(fetch_entry_b_producer_i[pick_entry_q]);

  assign pick_a = place_operand(fetch_entry_first_base_i[pick_entry_q]);
  assign pick_b = place_operand(fetch_entry_second_base_i[pick_entry_q]);
  assign pick_a_sectors = port_sectors(pick_a.offset, pick_sectors);
  assign pick_b_sectors = fetch_entry_two_i[pick_entry_q] ? port_sectors(pick_b.offset, pick_sectors)
                                                          : '0;
  assign pick_b_first = fetch_entry_two_i[pick_entry_q] && (pick_b.offset < pick_a.offset);

  assign pick_cmd = '{
          entry: pick_entry_q,
          fill: fetch_entry_fill_i[pick_entry_q],
          ready_on_fill: fetch_entry_ready_on_fill_i[pick_entry_q],
          two: fetch_entry_two_i[pick_entry_q],
          b_first: pick_b_first,
          a: pick_a,
          b: pick_b,
          a_producer: pick_a_producer,
          b_producer: pick_b_producer,
          last: visit_t'(pick_a_sectors) + visit_t'(pick_b_sectors) - 1'b1
      };

  // current command and its visits
  logic cur_valid_q;
  walk_cmd_t cur_q;
  visit_t visit_q;
  logic cur_run;
  logic cur_wait;
  logic visit_phase;
  port_round_t visit_round;
  logic visit_b;
  walk_operand_t visit_operand;
  operand_e visit_source;
  sector_idx_t visit_sector;
  sector_addr_t visit_addr;
  logic visit_last;
  logic alloc_load;
  logic cur_drop;
  logic visit_step;
  logic link_step;
  logic alloc_free;

  assign cur_run = fetch_entry_run_i[cur_q.entry];
  assign cur_wait = seq_src_wait_i[cur_q.entry] && !cur_q.fill;
  assign visit_phase = cur_q.two && visit_q[0];
  assign visit_round = cur_q.two ? port_round_t'(visit_q >> 1) : port_round_t'(visit_q);
  assign visit_b = (visit_phase != cur_q.b_first);
  assign visit_operand = visit_b ? cur_q.b : cur_q.a;
  assign visit_source = visit_b ? OperandB : cur_q.fill ? OperandD : OperandA;
  assign visit_sector = {visit_round, visit_operand.offset};
  assign visit_addr = {visit_operand.upper + upper_t'(visit_round), port_sel_t'(Port)};
  assign visit_last = (visit_q == cur_q.last);
  assign cur_drop = cur_valid_q && !cur_run;
  assign visit_step = alloc_load || link_step;
  assign cur_take = !cur_valid_q || cur_drop || (visit_step && visit_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      visit_q <= '0;
    end else if (cur_take) begin
      cur_valid_q <= pick_valid_q;
      visit_q <= '0;
    end else if (visit_step) begin
      visit_q <= visit_q + 1'b1;
    end
  end

  // A sector that a live producer writes is linked to its result or waits for it to be
  // data-complete. The producer index of the sector is the reader index plus the offset.
  logic visit_source_live;
  walk_producer_t visit_producer;
  walk_hold_t visit_hold;
  producer_offset_t visit_producer_sector;
  logic visit_held;
  logic visit_link;
  logic link_refused_q;
  logic link_valid_q;
  logic link_current_q;
  slot_link_t link_q;
  logic link_answer;
  logic link_load;

  assign visit_source_live = visit_b ? fetch_entry_b_producer_i[cur_q.entry].valid
                                     : fetch_entry_a_producer_i[cur_q.entry].valid;
  assign visit_producer = visit_b ? cur_q.b_producer : cur_q.a_producer;
  assign visit_hold = visit_producer.hold;
  assign visit_producer_sector = producer_offset_t'(visit_sector) + visit_hold.offset;
  assign visit_held = visit_source_live && !cur_q.fill && !visit_producer_sector[SectorIdxW+1]
                   && (visit_producer_sector[SectorIdxW:0] < visit_hold.sectors);
  assign visit_link = visit_held && visit_producer.home && !link_refused_q
                   && (visit_producer_sector[SectorIdxW:0] < visit_producer.whole);

  assign link_answer = link_valid_q && opbuf_fetch_link_done_i;
  assign link_step = link_answer && opbuf_fetch_link_ok_i && link_current_q && !cur_drop;
  // a link waits for the allocation ahead of it, which may be the producer's own slot
  assign link_load = cur_valid_q && cur_run && !cur_wait && visit_link && !link_valid_q
                  && alloc_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_current_q <= 1'b0;
      link_refused_q <= 1'b0;
    end else begin
      if (link_load) begin
        link_valid_q <= 1'b1;
      end else if (link_answer) begin
        link_valid_q <= 1'b0;
      end

      if (cur_take) begin
        link_current_q <= 1'b0;
      end else if (link_load) begin
        link_current_q <= 1'b1;
      end

      if (cur_take || visit_step) begin
        link_refused_q <= 1'b0;
      end else if (link_answer && !opbuf_fetch_link_ok_i && link_current_q) begin
        link_refused_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_load) begin
      link_q <= '{
          cmd: cmd_idx_t'(cur_q.entry),
          operand: visit_source,
          round: round_t'(visit_round),
          producer: visit_producer.entry,
          producer_operand: visit_producer.fill ? OperandD : OperandA,
          producer_round: round_t'(visit_producer_sector[SectorIdxW-1:PortSelW]),
          result: !cur_q.ready_on_fill && !visit_b
      };
    end
  end

  assign fetch_opbuf_link_valid_o = link_valid_q;
  assign fetch_opbuf_link_o = link_q;

  always_ff @(posedge clk_i) begin
    if (cur_take && pick_valid_q) begin
      cur_q <= pick_cmd;
    end
  end

  // resources are taken when the request is raised, so that a raised
  // request never has to be withdrawn
  logic alloc_valid_q;
  slot_alloc_t alloc_q;
  alloc_side_t alloc_side_q;
  logic alloc_fire;
  logic alloc_operand_b;
  logic resource_ready;
  logic tag_claim;
  logic tag_ready;
  logic ar_ready;
  logic fill_job_ready;
  tag_t tag_next;

  assign alloc_fire = alloc_valid_q && opbuf_fetch_alloc_ready_i;
  assign alloc_free = !alloc_valid_q || alloc_fire;
  assign resource_ready = cur_q.fill ? fill_job_ready : (tag_ready && ar_ready);
  assign alloc_load = cur_valid_q && cur_run && !cur_wait && !visit_held && !link_valid_q
                   && alloc_free && resource_ready;
  assign tag_claim = alloc_load && !cur_q.fill;
  assign alloc_operand_b = (alloc_q.operand == OperandB);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
    end else if (alloc_free) begin
      alloc_valid_q <= alloc_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_load) begin
      alloc_q <= '{
          cmd: cmd_idx_t'(cur_q.entry),
          operand: visit_source,
          round: round_t'(visit_round),
          use_reserve: fetch_oldest_valid_i && (fetch_oldest_entry_i == cur_q.entry),
          ready_on_fill: cur_q.ready_on_fill
      };
      alloc_side_q <= '{
          entry: cur_q.entry,
          fill: cur_q.fill,
          tag: tag_next,
          sector: visit_sector,
          addr: visit_addr
      };
    end
  end

  assign fetch_opbuf_alloc_valid_o = alloc_valid_q;
  assign fetch_opbuf_alloc_o = alloc_q;
  assign walker_tag_claim_o = tag_claim;

  // oldest of this walker's commands for the reserve
  entry_t key_entry;
  logic key_valid;

  always_comb begin
    key_entry = pick_entry_q;
    if (alloc_valid_q) begin
      key_entry = alloc_side_q.entry;
    end else if (cur_valid_q) begin
      key_entry = cur_q.entry;
    end
  end

  assign key_valid = alloc_valid_q || cur_valid_q || pick_valid_q;
  assign walker_key_o = {!key_valid, entry_t'(key_entry - fetch_head_index_i), key_entry};

  // tags, reads, fills and per-entry progress of the reads
  logic [QueueDepth-1:0] entry_pending;

  mpim_fetch_reads #(
    .NumPorts  (NumPorts),
    .QueueDepth(QueueDepth)
  ) u_reads (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .fetch_entry_visible_i   (fetch_entry_visible_i),
    .fetch_entry_run_i       (fetch_entry_run_i),
    .fetch_entry_wide_i      (fetch_entry_wide_i),
    .fetch_entry_scalar_i    (fetch_entry_scalar_i),
    .fetch_tag_limit_i       (fetch_tag_limit_i),
    .tag_claim_i             (tag_claim),
    .tag_next_o              (tag_next),
    .tag_ready_o             (tag_ready),
    .ar_ready_o              (ar_ready),
    .fill_job_ready_o        (fill_job_ready),
    .alloc_fire_i            (alloc_fire),
    .alloc_entry_i           (alloc_side_q.entry),
    .alloc_fill_i            (alloc_side_q.fill),
    .alloc_operand_b_i       (alloc_operand_b),
    .alloc_tag_i             (alloc_side_q.tag),
    .alloc_sector_i          (alloc_side_q.sector),
    .alloc_addr_i            (alloc_side_q.addr),
    .alloc_slot_i            (opbuf_fetch_alloc_slot_i),
    .fetch_vp_ar_valid_o     (fetch_vp_ar_valid_o),
    .fetch_vp_ar_o           (fetch_vp_ar_o),
    .vp_fetch_ar_ready_i     (vp_fetch_ar_ready_i),
    .vp_fetch_r_valid_i      (vp_fetch_r_valid_i),
    .vp_fetch_r_i            (vp_fetch_r_i),
    .fetch_vp_r_ready_o      (fetch_vp_r_ready_o),
    .fetch_opbuf_fill_valid_o(fetch_opbuf_fill_valid_o),
    .fetch_opbuf_fill_o      (fetch_opbuf_fill_o),
    .opbuf_fetch_fill_ready_i(opbuf_fetch_fill_ready_i),
    .entry_pending_o         (entry_pending),
    .walker_err_key_o        (walker_err_key_o),
    .walker_tags_held_o      (walker_tags_held_o)
  );

  // progress seen from this port, held back in the first cycle of a reused
  // entry because its todo bit clears one cycle late
  logic [QueueDepth-1:0] done_q;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_progress
    logic busy;

    assign busy = (todo_q[entry] && fetch_entry_work_i[entry] && fetch_entry_run_i[entry])
                  || (pick_valid_q && (pick_entry_q == entry_t'(entry)))
                  || (cur_valid_q && (cur_q.entry == entry_t'(entry)))
                  || (alloc_valid_q && (alloc_side_q.entry == entry_t'(entry)))
                  || (link_valid_q && (link_q.cmd == cmd_idx_t'(entry)))
                  || entry_pending[entry];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_q[entry] <= 1'b0;
      end else begin
        done_q[entry] <= !busy && fetch_entry_visible_i[entry];
      end
    end
  end

  assign walker_done_o = done_q;

  // stalls
  assign walker_tag_stall_o = cur_valid_q && cur_run && !cur_wait && !visit_held && !cur_q.fill
                              && !(tag_ready && ar_ready);
  assign walker_slot_stall_o = alloc_valid_q && !opbuf_fetch_alloc_ready_i;

endmodule
