module mpim_fetch_reads
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  localparam int unsigned QueueIdxW = $clog2(QueueDepth),
  localparam int unsigned ReadErrKeyW = SectorIdxW + 2,
  localparam int unsigned TagW = $clog2(VaultReadTags),
  localparam int unsigned TagCountW = $clog2(VaultReadTags + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // per-entry fields
  input logic [QueueDepth-1:0]       fetch_entry_visible_i,
  input logic [QueueDepth-1:0]       fetch_entry_run_i,
  input logic [QueueDepth-1:0]       fetch_entry_wide_i,
  input logic [QueueDepth-1:0][63:0] fetch_entry_scalar_i,
  input logic [ TagCountW-1:0]       fetch_tag_limit_i,

  // resources for the next allocation request
  input  logic            tag_claim_i,
  output logic [TagW-1:0] tag_next_o,
  output logic            tag_ready_o,
  output logic            ar_ready_o,
  output logic            fill_job_ready_o,

  // the allocation request in flight and its answer
  input logic                 alloc_fire_i,
  input logic [QueueIdxW-1:0] alloc_entry_i,
  input logic                 alloc_fill_i,
  input logic                 alloc_operand_b_i,
  input logic [     TagW-1:0] alloc_tag_i,
  input sector_idx_t          alloc_sector_i,
  input sector_addr_t         alloc_addr_i,
  input slot_idx_t            alloc_slot_i,

  // sector reads
  output logic          fetch_vp_ar_valid_o,
  output engine_rreq_t  fetch_vp_ar_o,
  input  logic          vp_fetch_ar_ready_i,
  input  logic          vp_fetch_r_valid_i,
  input  engine_rdata_t vp_fetch_r_i,
  output logic          fetch_vp_r_ready_o,

  // fills
  output logic       fetch_opbuf_fill_valid_o,
  output slot_fill_t fetch_opbuf_fill_o,
  input  logic       opbuf_fetch_fill_ready_i,

  // per-entry sectors still to be filled, and first read error
  output logic [QueueDepth-1:0]                  entry_pending_o,
  output logic [QueueDepth-1:0][ReadErrKeyW-1:0] walker_err_key_o,
  output logic [ TagCountW-1:0]                  walker_tags_held_o
);

  localparam int unsigned Rounds = MaxSectors / NumPorts;
  localparam int unsigned PendingW = $clog2(2 * Rounds + 1);
  localparam int unsigned ArDepth = 3;
  localparam int unsigned FillJobs = 2;
  localparam int unsigned SkidDepth = 2;

  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [PendingW-1:0] pending_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [TagCountW-1:0] tag_count_t;
  typedef logic [ReadErrKeyW-1:0] err_key_t;

  typedef struct packed {
    slot_idx_t slot;
    entry_t entry;
    logic operand_b;
    sector_idx_t sector;
    beat_idx_t beat;
    logic err;
  } tag_info_t;

  typedef struct packed {
    slot_idx_t slot;
    entry_t entry;
  } fill_job_t;

  // what the answered request starts
  logic alloc_run;
  logic alloc_used;
  logic ar_push;
  logic fill_job_push;
  logic [VaultReadTags-1:0] tag_busy_q;
  tag_info_t [VaultReadTags-1:0] tag_info_q;
  tag_count_t tag_count_q;
  logic [$clog2(ArDepth+1)-1:0] ar_count;
  logic [$clog2(FillJobs+1)-1:0] fill_job_count;

  assign alloc_run = fetch_entry_run_i[alloc_entry_i];
  assign alloc_used = alloc_fire_i && alloc_run;
  assign ar_push = alloc_used && !alloc_fill_i;
  assign fill_job_push = alloc_used && alloc_fill_i;

  assign tag_ready_o = (tag_count_q < fetch_tag_limit_i) && !(&tag_busy_q);
  assign ar_ready_o = (32'(ar_count) + 32'(ar_push)) < ArDepth;
  assign fill_job_ready_o = (32'(fill_job_count) + 32'(fill_job_push)) < FillJobs;

  always_comb begin
    logic [VaultReadTags-1:0] free;
    logic [VaultReadTags-1:0] below;
    free = ~tag_busy_q;
    below = free << 1;
    for (int unsigned shift = 1; shift < VaultReadTags; shift = shift * 2) begin
      below = below | (below << shift);
    end
    free = free & ~below;
    tag_next_o = '0;
    for (int unsigned tag = 0; tag < VaultReadTags; tag++) begin
      tag_next_o |= free[tag] ? tag_t'(tag) : '0;
    end
  end

  // sector reads. A read offered to the port stays offered until the port takes it, so after
  // ENGINE_READ_TAGS is lowered one read per port that was waiting for a free tag or behind a
  // host piece can still go out. Every later read waits until fewer than the new limit are out.
  engine_rreq_t ar_request;
  logic ar_queued;
  logic ar_open;
  logic ar_fire;
  logic ar_shown_q;
  tag_count_t ar_out_q;
  logic read_done;

  assign ar_request = '{tag: engine_tag_t'(alloc_tag_i), sector: alloc_addr_i};
  assign ar_open = ar_shown_q || (ar_out_q < fetch_tag_limit_i);
  assign fetch_vp_ar_valid_o = ar_queued && ar_open;
  assign ar_fire = fetch_vp_ar_valid_o && vp_fetch_ar_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_shown_q <= 1'b0;
      ar_out_q   <= '0;
    end else begin
      ar_shown_q <= fetch_vp_ar_valid_o && !vp_fetch_ar_ready_i;
      ar_out_q   <= ar_out_q + tag_count_t'(ar_fire) - tag_count_t'(read_done);
    end
  end

  mpim_fifo #(
    .data_t(engine_rreq_t),
    .Depth (ArDepth)
  ) u_ar_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(ar_push),
    .push_data_i (ar_request),
    /* verilator lint_off PINCONNECTEMPTY */  // space is counted before the request
    .push_ready_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .pop_valid_o (ar_queued),
    .pop_data_o  (fetch_vp_ar_o),
    .pop_ready_i (ar_fire),
    .count_o     (ar_count)
  );

  // read data skid, then the tag lookup
  logic skid_valid;
  engine_rdata_t skid_beat;
  logic skid_pop;
  logic fill_free;
  tag_t skid_tag;
  tag_info_t skid_info;
  logic read_err;
  err_key_t read_err_key;

  mpim_fifo #(
    .data_t(engine_rdata_t),
    .Depth (SkidDepth)
  ) u_r_skid (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(vp_fetch_r_valid_i),
    .push_data_i (vp_fetch_r_i),
    .push_ready_o(fetch_vp_r_ready_o),
    .pop_valid_o (skid_valid),
    .pop_data_o  (skid_beat),
    .pop_ready_i (fill_free),
    /* verilator lint_off PINCONNECTEMPTY */  // ready comes from the fill level inside
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign skid_pop = skid_valid && fill_free;
  assign skid_tag = tag_t'(skid_beat.tag);
  assign skid_info = tag_info_q[skid_tag];
  assign read_done = skid_pop && skid_beat.last;
  assign read_err = skid_info.err || skid_beat.err;
  assign read_err_key = {1'b0, skid_info.sector, skid_info.operand_b};

  // read tags
  logic tag_cancel;

  assign tag_cancel = alloc_fire_i && !alloc_run && !alloc_fill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q  <= '0;
      tag_count_q <= '0;
    end else begin
      for (int tag = 0; tag < VaultReadTags; tag++) begin
        if (tag_claim_i && (tag_next_o == tag_t'(tag))) begin
          tag_busy_q[tag] <= 1'b1;
        end else if ((tag_cancel && (alloc_tag_i == tag_t'(tag)))
                     || (read_done && (skid_tag == tag_t'(tag)))) begin
          tag_busy_q[tag] <= 1'b0;
        end
      end
      tag_count_q <= tag_count_q + tag_count_t'(tag_claim_i) - tag_count_t'(tag_cancel)
                   - tag_count_t'(read_done);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int tag = 0; tag < VaultReadTags; tag++) begin
      if (ar_push && (alloc_tag_i == tag_t'(tag))) begin
        tag_info_q[tag] <= '{
            slot: alloc_slot_i,
            entry: alloc_entry_i,
            operand_b: alloc_operand_b_i,
            sector: alloc_sector_i,
            beat: '0,
            err: 1'b0
        };
      end else if (skid_pop && (skid_tag == tag_t'(tag))) begin
        tag_info_q[tag].beat <= tag_info_q[tag].beat + 1'b1;
        tag_info_q[tag].err  <= tag_info_q[tag].err || skid_beat.err;
      end
    end
  end

  assign walker_tags_held_o = tag_count_q;

  // fill pattern jobs
  logic fill_job_valid;
  fill_job_t fill_job;
  logic fill_job_beat;
  logic fill_job_done;
  beat_idx_t fill_beat_q;
  beat_data_t fill_pattern;
  logic [63:0] fill_scalar;
  fill_job_t fill_job_new;

  assign fill_job_new = '{slot: alloc_slot_i, entry: alloc_entry_i};

  assign fill_job_beat = fill_job_valid && fill_free && !skid_valid;
  assign fill_job_done = fill_job_beat && (fill_beat_q == beat_idx_t'(BeatsPerSector - 1));
  assign fill_scalar = fetch_entry_scalar_i[fill_job.entry];
  assign fill_pattern = fetch_entry_wide_i[fill_job.entry] ? {(VaultDataW / 64) {fill_scalar}}
                                                           : {(VaultDataW / 32) {fill_scalar[31:0]}};

  mpim_fifo #(
    .data_t(fill_job_t),
    .Depth (FillJobs)
  ) u_fill_jobs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(fill_job_push),
    .push_data_i (fill_job_new),
    /* verilator lint_off PINCONNECTEMPTY */  // space is counted before the request
    .push_ready_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .pop_valid_o (fill_job_valid),
    .pop_data_o  (fill_job),
    .pop_ready_i (fill_job_done),
    .count_o     (fill_job_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_beat_q <= '0;
    end else if (fill_job_beat) begin
      fill_beat_q <= fill_beat_q + 1'b1;
    end
  end

  // fill port, read data first
  logic fill_valid_q;
  slot_fill_t fill_q;
  entry_t fill_entry_q;
  logic fill_fire;

  assign fill_free = !fill_valid_q || opbuf_fetch_fill_ready_i;
  assign fill_fire = fill_valid_q && opbuf_fetch_fill_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else if (fill_free) begin
      fill_valid_q <= skid_valid || fill_job_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop) begin
      fill_q <= '{slot: skid_info.slot, beat: skid_info.beat, data: skid_beat.data, last: skid_beat.last};
      fill_entry_q <= skid_info.entry;
    end else if (fill_job_beat) begin
      fill_q <= '{
          slot: fill_job.slot,
          beat: fill_beat_q,
          data: fill_pattern,
          last: (fill_beat_q == beat_idx_t'(BeatsPerSector - 1))
      };
      fill_entry_q <= fill_job.entry;
    end
  end

  assign fetch_opbuf_fill_valid_o = fill_valid_q;
  assign fetch_opbuf_fill_o = fill_q;

  // per-entry outstanding sectors and first read error. A key of all ones
  // means no error, so a failing read always wins over it.
  pending_t [QueueDepth-1:0] pending_q;
  err_key_t [QueueDepth-1:0] err_key_q;
  entry_t err_entry;
  logic err_record;

  // a cancelled command raises no error of its own
  assign err_entry = skid_info.entry;
  assign err_record = read_done && read_err && fetch_entry_run_i[err_entry]
                      && (read_err_key < err_key_q[err_entry]);

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic pending_inc;
    logic pending_dec;
    logic err_take;

    assign pending_inc = alloc_used && (alloc_entry_i == entry_t'(entry));
    assign pending_dec = fill_fire && fill_q.last && (fill_entry_q == entry_t'(entry));
    assign err_take = err_record && (err_entry == entry_t'(entry));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[entry] <= '0;
      end else if (pending_inc != pending_dec) begin
        pending_q[entry] <= pending_inc ? pending_q[entry] + 1'b1 : pending_q[entry] - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_key_q[entry] <= '1;
      end else if (!fetch_entry_visible_i[entry]) begin
        err_key_q[entry] <= '1;
      end else if (err_take) begin
        err_key_q[entry] <= read_err_key;
      end
    end

    assign entry_pending_o[entry] = (pending_q[entry] != '0);
  end

  // the key clears while the entry is not visible, so a reused entry never
  // shows the error of its previous command
  assign walker_err_key_o = err_key_q;

endmodule
