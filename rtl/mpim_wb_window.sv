module mpim_wb_window
  import mpim_pkg::*;
#(
  parameter int unsigned QueueDepth = DefQueueDepth,
  localparam int unsigned QueueIdxW = $clog2(QueueDepth)
) (
  input logic clk_i,
  input logic rst_ni,

  // d sectors in command order
  input  logic                 item_valid_i,
  output logic                 item_ready_o,
  input  logic [QueueIdxW-1:0] item_entry_i,
  input  round_t               item_round_i,
  input  sector_idx_t          item_sector_i,
  input  port_idx_t            item_bank_i,
  input  operand_e             item_operand_i,
  input  sector_addr_t         item_addr_i,
  input  logic                 item_last_i,
  input  logic [ SectorOffW:0] item_last_bytes_i,

  // slot lookups
  output logic             wb_opbuf_lookup_valid_o,
  output slot_lookup_t     wb_opbuf_lookup_o,
  input  logic             opbuf_wb_lookup_ready_i,
  input  logic             opbuf_wb_lookup_rsp_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the read slot and its readiness serve the lanes
  input  slot_lookup_rsp_t opbuf_wb_lookup_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // oldest item, its slot once result-ready, and whether a lookup of it is in flight
  output logic                 head_valid_o,
  output logic [QueueIdxW-1:0] head_entry_o,
  output sector_idx_t          head_sector_o,
  output port_idx_t            head_bank_o,
  output sector_addr_t         head_addr_o,
  output logic                 head_last_o,
  output logic [ SectorOffW:0] head_last_bytes_o,
  output logic                 head_ready_o,
  output slot_idx_t            head_slot_o,
  output logic                 head_busy_o,
  input  logic                 head_pop_i
);

  localparam int unsigned WindowDepth = 4;
  localparam int unsigned WindowIdxW = $clog2(WindowDepth);

  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [WindowIdxW-1:0] window_idx_t;
  typedef logic [WindowIdxW:0] window_ptr_t;

  typedef struct packed {
    entry_t entry;
    round_t round;
    sector_idx_t sector;
    port_idx_t bank;
    operand_e operand;
    sector_addr_t addr;
    logic last;
    logic [SectorOffW:0] last_bytes;
  } item_t;

  item_t window_q[WindowDepth];
  logic [WindowDepth-1:0] ready_q;
  logic [WindowDepth-1:0] busy_q;
  slot_idx_t [WindowDepth-1:0] slot_q;
  window_ptr_t push_ptr_q;
  window_ptr_t pop_ptr_q;
  window_ptr_t window_count;
  window_idx_t push_idx;
  window_idx_t pop_idx;
  logic item_push;
  logic window_pop;

  assign window_count = push_ptr_q - pop_ptr_q;
  assign push_idx = push_ptr_q[WindowIdxW-1:0];
  assign pop_idx = pop_ptr_q[WindowIdxW-1:0];
  assign item_ready_o = (window_count != window_ptr_t'(WindowDepth));
  assign item_push = item_valid_i && item_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ptr_q <= '0;
      pop_ptr_q  <= '0;
    end else begin
      if (item_push) begin
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (window_pop) begin
        pop_ptr_q <= pop_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_push) begin
      window_q[push_idx] <= '{
          entry: item_entry_i,
          round: item_round_i,
          sector: item_sector_i,
          bank: item_bank_i,
          operand: item_operand_i,
          addr: item_addr_i,
          last: item_last_i,
          last_bytes: item_last_bytes_i
      };
    end
  end

  // lookups, oldest waiting item first, repeated until the result is ready
  logic [WindowDepth-1:0] occupied;
  logic [WindowDepth-1:0] lookup_wanted;
  logic lookup_any;
  window_idx_t lookup_idx;
  logic lookup_valid_q;
  slot_lookup_t lookup_q;
  window_idx_t lookup_item_q;
  logic lookup_load;
  logic lookup_fire;
  logic answer_valid;
  window_idx_t answer_idx;
  logic answer_ready;

  for (genvar item = 0; item < WindowDepth; item++) begin : g_occupied
    window_idx_t age;

    assign age = window_idx_t'(item) - pop_idx;
    assign occupied[item] = ({1'b0, age} < window_count);
    assign lookup_wanted[item] = occupied[item] && !ready_q[item] && !busy_q[item];
  end

  always_comb begin
    lookup_any = 1'b0;
    lookup_idx = pop_idx;
    for (int age = WindowDepth - 1; age >= 0; age--) begin
      if (lookup_wanted[pop_idx+window_idx_t'(age)]) begin
        lookup_any = 1'b1;
        lookup_idx = pop_idx + window_idx_t'(age);
      end
    end
  end

  assign lookup_fire = lookup_valid_q && opbuf_wb_lookup_ready_i;
  assign lookup_load = lookup_any && (!lookup_valid_q || lookup_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_load) begin
      lookup_valid_q <= 1'b1;
    end else if (lookup_fire) begin
      lookup_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_load) begin
      lookup_q <= '{
          bank: window_q[lookup_idx].bank,
          cmd: cmd_idx_t'(window_q[lookup_idx].entry),
          operand: window_q[lookup_idx].operand,
          round: window_q[lookup_idx].round
      };
      lookup_item_q <= lookup_idx;
    end
  end

  assign wb_opbuf_lookup_valid_o = lookup_valid_q;
  assign wb_opbuf_lookup_o = lookup_q;

  mpim_fifo #(
    .data_t(window_idx_t),
    .Depth (WindowDepth)
  ) u_answer_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(lookup_fire),
    .push_data_i (lookup_item_q),
    /* verilator lint_off PINCONNECTEMPTY */  // one lookup in flight per busy item at most
    .push_ready_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .pop_valid_o (answer_valid),
    .pop_data_o  (answer_idx),
    .pop_ready_i (opbuf_wb_lookup_rsp_valid_i),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign answer_ready = opbuf_wb_lookup_rsp_valid_i && answer_valid && opbuf_wb_lookup_rsp_i.hit
                        && (opbuf_wb_lookup_rsp_i.state == SlotResultReady);

  for (genvar item = 0; item < WindowDepth; item++) begin : g_item_state
    logic answered;

    assign answered = opbuf_wb_lookup_rsp_valid_i && answer_valid
                      && (answer_idx == window_idx_t'(item));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[item] <= 1'b0;
        busy_q[item]  <= 1'b0;
      end else begin
        if (item_push && (push_idx == window_idx_t'(item))) begin
          ready_q[item] <= 1'b0;
        end else if (answered && answer_ready) begin
          ready_q[item] <= 1'b1;
        end
        if (lookup_load && (lookup_idx == window_idx_t'(item))) begin
          busy_q[item] <= 1'b1;
        end else if (answered) begin
          busy_q[item] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (answered && answer_ready) begin
        slot_q[item] <= opbuf_wb_lookup_rsp_i.slot;
      end
    end
  end

  // oldest item
  /* verilator lint_off UNUSEDSIGNAL */  // round and operand only serve the lookup
  item_t head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head = window_q[pop_idx];
  assign window_pop = head_pop_i;
  assign head_valid_o = (window_count != '0);
  assign head_entry_o = head.entry;
  assign head_sector_o = head.sector;
  assign head_bank_o = head.bank;
  assign head_addr_o = head.addr;
  assign head_last_o = head.last;
  assign head_last_bytes_o = head.last_bytes;
  assign head_ready_o = ready_q[pop_idx];
  assign head_slot_o = slot_q[pop_idx];
  assign head_busy_o = busy_q[pop_idx];

endmodule
