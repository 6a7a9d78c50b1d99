module mpim_opbuf_fill_skid
  import mpim_pkg::*;
#(
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned Depth = 4,
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank),
  localparam int unsigned PtrW = $clog2(Depth),
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic       push_valid_i,
  input  slot_fill_t push_i,
  output logic       push_ready_o,

  // slots flushed in this cycle
  input logic [SlotsPerBank-1:0] kill_i,

  output logic                  head_valid_o,
  output slot_fill_t            head_o,
  output logic                  head_kill_o,
  output logic       [PtrW-1:0] head_index_o,
  input  logic                  pop_i,

  // data of an entry popped in the previous cycle
  input  logic       [PtrW-1:0] data_index_i,
  output beat_data_t            data_o
);

  slot_fill_t storage_q[Depth];
  logic [Depth-1:0] kill_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  // ready from the registered count, so the fetch never sees the arbitration
  assign push_ready_o = (count_q != CountW'(Depth));
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_i && head_valid_o;

  assign head_valid_o = (count_q != '0);
  assign head_o = storage_q[read_ptr_q];
  assign head_kill_o = kill_q[read_ptr_q] || kill_i[storage_q[read_ptr_q].slot[BankSlotW-1:0]];
  assign head_index_o = read_ptr_q;

  // A popped entry is rewritten at the earliest by a push one cycle after
  // the pop, so its data is still in place while the ram writes it.
  assign data_o = storage_q[data_index_i].data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PtrW'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PtrW'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // entries of a flushed slot drain without touching the ram
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (push && (write_ptr_q == PtrW'(entry))) begin
          kill_q[entry] <= kill_i[push_i.slot[BankSlotW-1:0]];
        end else if (kill_i[storage_q[entry].slot[BankSlotW-1:0]]) begin
          kill_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= push_i;
    end
  end

endmodule
