module mpim_host_write_rsp
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned WriteBursts = 16,
  localparam int unsigned WriteIdxW = $clog2(WriteBursts),
  localparam int unsigned PortW = $clog2(NumPorts)
) (
  input logic clk_i,
  input logic rst_ni,

  // bursts in acceptance order, with their last w beat
  output logic                 free_o,
  output logic [WriteIdxW-1:0] alloc_idx_o,
  input  logic                 alloc_i,
  input  logic [  HostIdW-1:0] alloc_id_i,
  input  logic                 wdone_i,
  input  logic [WriteIdxW-1:0] wdone_idx_i,

  // pieces sent, and the burst that leaves the issue stage or is refused there
  input  logic                                 aw_fire_i,
  input  logic [  WriteIdxW-1:0]               aw_idx_i,
  input  logic [      PortW-1:0]               aw_port_i,
  input  logic                                 walked_i,
  input  logic                                 error_i,
  input  logic [  WriteIdxW-1:0]               issue_idx_i,
  input  logic [WriteBursts-1:0]               owed_i,
  output logic [WriteBursts-1:0][NumPorts-1:0] pending_o,
  output logic [WriteBursts-1:0]               acked_o,

  // piece responses
  input logic        [NumPorts-1:0] vp_host_b_valid_i,
  input piece_wrsp_t [NumPorts-1:0] vp_host_b_i,

  // host b
  output host_b_t host_b_o,
  output logic    host_b_valid_o,
  input  logic    host_b_ready_i
);

  logic [WriteBursts-1:0] write_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // writes keep no issue order of their own
  logic [WriteBursts-1:0] write_promote;
  logic [WriteBursts-1:0] write_issue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WriteBursts-1:0][HostIdW-1:0] write_id;
  logic [WriteBursts-1:0] write_walked_q;
  logic [WriteBursts-1:0] write_sent;
  logic [WriteBursts-1:0] write_wdone_q;
  logic [WriteBursts-1:0] write_err_q;
  logic [WriteBursts-1:0][NumPorts-1:0] write_pending_q;
  logic [WriteBursts-1:0][NumPorts-1:0] write_rsp;
  logic [WriteBursts-1:0] write_rsp_err;
  logic [WriteBursts-1:0] write_complete;
  /* verilator lint_off UNUSED */
  // the arbiter index is used, its one-hot grant is not
  logic [WriteBursts-1:0] b_grant;
  /* verilator lint_on UNUSED */
  logic [WriteIdxW-1:0] b_idx;
  logic b_any;
  logic b_load;
  logic b_valid_q;
  host_b_t b_q;

  // write bursts in acceptance order per id
  mpim_host_order #(
    .Entries(WriteBursts)
  ) u_write_order (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .free_valid_o(free_o),
    .free_idx_o(alloc_idx_o),
    .alloc_i(alloc_i),
    .alloc_id_i(alloc_id_i),
    .alloc_issued_i(1'b1),
    .issued_i(1'b0),
    .issued_idx_i('0),
    .release_i(b_load),
    .release_idx_i(b_idx),
    .head_o(write_head),
    .id_o(write_id),
    .promote_o(write_promote),
    .issue_ready_o(write_issue_ready)
  );

  // a write is sent once it has left the issue stage and no hold entry owes a piece of it
  assign write_sent = write_walked_q & ~owed_i;

  // piece responses
  always_comb begin
    for (int entry = 0; entry < WriteBursts; entry++) begin
      write_rsp_err[entry] = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        write_rsp[entry][port] = vp_host_b_valid_i[port] &&
            (vp_host_b_i[port].piece == HostPieceW'(entry));
        write_rsp_err[entry] = write_rsp_err[entry] ||
            (write_rsp[entry][port] && vp_host_b_i[port].err);
      end
      write_complete[entry] = write_head[entry] && write_sent[entry] && write_wdone_q[entry] &&
          (write_pending_q[entry] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_walked_q <= '0;
      write_wdone_q <= '0;
      write_err_q <= '0;
      write_pending_q <= '0;
    end else begin
      for (int entry = 0; entry < WriteBursts; entry++) begin
        if (alloc_i && (alloc_idx_o == WriteIdxW'(entry))) begin
          write_walked_q[entry] <= 1'b0;
          write_err_q[entry] <= 1'b0;
          write_pending_q[entry] <= '0;
        end else begin
          if (walked_i && (issue_idx_i == WriteIdxW'(entry))) begin
            write_walked_q[entry] <= 1'b1;
          end
          if ((error_i && (issue_idx_i == WriteIdxW'(entry))) || write_rsp_err[entry]) begin
            write_err_q[entry] <= 1'b1;
          end
          for (int port = 0; port < NumPorts; port++) begin
            if (aw_fire_i && (aw_idx_i == WriteIdxW'(entry)) && (aw_port_i == PortW'(port))) begin
              write_pending_q[entry][port] <= 1'b1;
            end else if (write_rsp[entry][port]) begin
              write_pending_q[entry][port] <= 1'b0;
            end
          end
        end
        if (wdone_i && (wdone_idx_i == WriteIdxW'(entry))) begin
          write_wdone_q[entry] <= 1'b1;
        end else if (alloc_i && (alloc_idx_o == WriteIdxW'(entry))) begin
          write_wdone_q[entry] <= 1'b0;
        end
      end
    end
  end

  // merged host b
  mpim_rr_arb #(
    .NumReq(WriteBursts)
  ) u_b_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(write_complete),
    .advance_i(b_load),
    .grant_o(b_grant),
    .grant_idx_o(b_idx),
    .grant_valid_o(b_any)
  );

  assign b_load = b_any && (!b_valid_q || host_b_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (!b_valid_q || host_b_ready_i) begin
      b_valid_q <= b_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_q <= '{id: write_id[b_idx], resp: write_err_q[b_idx] ? AxiRespSlvErr : AxiRespOkay};
    end
  end

  assign host_b_o = b_q;
  assign host_b_valid_o = b_valid_q;

  // write responses back from every piece
  always_comb begin
    for (int entry = 0; entry < WriteBursts; entry++) begin
      acked_o[entry] = write_sent[entry] && write_wdone_q[entry] && (write_pending_q[entry] == '0);
    end
  end

  assign pending_o = write_pending_q;

endmodule
