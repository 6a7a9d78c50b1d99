module mpim_cover_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter logic [AddrW-1:0] ApertureBase = DefApertureBase
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [HostIdW-1:0]   s_axi_awid,
  input logic [AddrW-1:0]     s_axi_awaddr,
  input logic [7:0]           s_axi_awlen,
  input logic [2:0]           s_axi_awsize,
  input logic [1:0]           s_axi_awburst,
  input logic                 s_axi_awvalid,
  input logic                 s_axi_awready,
  input logic [HostDataW-1:0] s_axi_wdata,
  input logic [HostStrbW-1:0] s_axi_wstrb,
  input logic                 s_axi_wvalid,
  input logic                 s_axi_wready,
  input logic [HostIdW-1:0]   s_axi_bid,
  input logic [1:0]           s_axi_bresp,
  input logic                 s_axi_bvalid,
  input logic                 s_axi_bready,
  input logic [HostIdW-1:0]   s_axi_arid,
  input logic [2:0]           s_axi_arsize,
  input logic [1:0]           s_axi_arburst,
  input logic                 s_axi_arvalid,
  input logic                 s_axi_arready,
  input logic [HostIdW-1:0]   s_axi_rid,
  input logic [1:0]           s_axi_rresp,
  input logic                 s_axi_rlast,
  input logic                 s_axi_rvalid,
  input logic                 s_axi_rready,

  input logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_awid,
  input logic [NumPorts-1:0]                 m_axi_awvalid,
  input logic [NumPorts-1:0]                 m_axi_awready,
  input logic [NumPorts-1:0][VaultDataW-1:0] m_axi_wdata,
  input logic [NumPorts-1:0]                 m_axi_wlast,
  input logic [NumPorts-1:0]                 m_axi_wvalid,
  input logic [NumPorts-1:0]                 m_axi_wready,
  input logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_bid,
  input logic [NumPorts-1:0][1:0]            m_axi_bresp,
  input logic [NumPorts-1:0]                 m_axi_bvalid,
  input logic [NumPorts-1:0]                 m_axi_bready,
  input logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_arid,
  input logic [NumPorts-1:0]                 m_axi_arvalid,
  input logic [NumPorts-1:0]                 m_axi_arready,
  input logic [NumPorts-1:0][VaultIdW-1:0]   m_axi_rid,
  input logic [NumPorts-1:0][1:0]            m_axi_rresp,
  input logic [NumPorts-1:0]                 m_axi_rlast,
  input logic [NumPorts-1:0]                 m_axi_rvalid,
  input logic [NumPorts-1:0]                 m_axi_rready,

  input logic [ApbAddrW-1:0] paddr,
  input logic                psel,
  input logic                penable,
  input logic                pwrite,
  input logic [ApbDataW-1:0] pwdata,
  input logic                pready,
  input logic [ApbDataW-1:0] prdata,
  input logic                pslverr,

  input logic irq_o
);

  localparam int unsigned EngineReadTagsReset = 15;
  localparam logic [VaultIdW-1:0] RecordId = 6'h01;
  localparam logic [VaultIdW-1:0] HostIdBase = 6'h20;

  typedef struct packed {
    logic       descriptor;
    logic [7:0] opcode;
    logic [3:0] elem_type;
    logic [2:0] cond;
    logic       b_scalar;
    logic [31:0] length;
  } host_write_t;

  // descriptors, in acceptance order
  host_write_t host_writes[int unsigned][$];
  host_write_t accepted[int unsigned];
  int unsigned accepted_count;
  logic aw_fire;
  logic b_fire;
  host_write_t aw_write;
  host_write_t b_write;
  logic descriptor_refused;
  logic descriptor_accepted;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign b_fire = s_axi_bvalid && s_axi_bready;

  always_comb begin
    aw_write = '0;
    aw_write.descriptor = s_axi_awaddr[AddrW-1:12] == ApertureBase[AddrW-1:12] &&
        s_axi_awlen == 0 && s_axi_awsize == 3'd6 && s_axi_awburst == 2'b01 &&
        s_axi_awaddr[5:0] == 0 && s_axi_wstrb == '1;
    aw_write.opcode = s_axi_wdata[7:0];
    aw_write.elem_type = s_axi_wdata[11:8];
    aw_write.cond = s_axi_wdata[14:12];
    aw_write.b_scalar = s_axi_wdata[15];
    aw_write.length = s_axi_wdata[95:64];
    b_write = '0;
    if (host_writes.exists(s_axi_bid) && host_writes[s_axi_bid].size() > 0)
      b_write = host_writes[s_axi_bid][0];
  end

  assign descriptor_accepted = b_fire && b_write.descriptor && s_axi_bresp == 2'b00;
  assign descriptor_refused = b_fire && b_write.descriptor && s_axi_bresp != 2'b00;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_writes.delete();
      accepted.delete();
      accepted_count = 0;
    end else begin
      if (descriptor_accepted) accepted[accepted_count++] = b_write;
      if (b_fire && host_writes.exists(s_axi_bid) && host_writes[s_axi_bid].size() > 0)
        void'(host_writes[s_axi_bid].pop_front());
      if (aw_fire) host_writes[s_axi_awid].push_back(aw_write);
    end
  end

  // completion records, joined to their descriptors by SEQ
  logic [VaultIdW-1:0] write_ids[NumPorts][$];
  logic [NumPorts-1:0] record_beat;
  logic record_fire;
  logic [255:0] record_data;
  host_write_t record_command;
  logic [3:0] record_status;
  logic record_executed;

  always_comb begin
    record_fire = 1'b0;
    record_data = '0;
    for (int port = 0; port < NumPorts; port++) begin
      record_beat[port] = m_axi_wvalid[port] && m_axi_wready[port] &&
          write_ids[port].size() > 0 && write_ids[port][0] == RecordId;
      if (record_beat[port]) begin
        record_fire = 1'b1;
        record_data = m_axi_wdata[port];
      end
    end
    record_command = '0;
    if (accepted.exists(record_data[31:0])) record_command = accepted[record_data[31:0]];
  end

  assign record_status = record_data[55:52];
  assign record_executed = record_fire && (record_status == 4'h0 || record_status == 4'h1);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int port = 0; port < NumPorts; port++) write_ids[port].delete();
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (m_axi_wvalid[port] && m_axi_wready[port] && m_axi_wlast[port] &&
            write_ids[port].size() > 0)
          void'(write_ids[port].pop_front());
        if (m_axi_awvalid[port] && m_axi_awready[port]) write_ids[port].push_back(m_axi_awid[port]);
      end
    end
  end

  // every opcode and type executed, every status, condition and flag recorded.
  // The points are written out one per line, because coverage merges the points of a
  // generate loop into one.
`define MPIM_CP_OPCODE_TYPE(NAME, OPCODE, TYPE) \
  cp_``NAME: cover property (@(posedge clk_i) disable iff (!rst_ni) \
    record_executed && record_command.opcode == OPCODE && record_command.elem_type == TYPE);

  `MPIM_CP_OPCODE_TYPE(copy_i32, 8'h01, 4'd0)
  `MPIM_CP_OPCODE_TYPE(copy_u32, 8'h01, 4'd1)
  `MPIM_CP_OPCODE_TYPE(copy_i64, 8'h01, 4'd2)
  `MPIM_CP_OPCODE_TYPE(copy_u64, 8'h01, 4'd3)
  `MPIM_CP_OPCODE_TYPE(copy_f32, 8'h01, 4'd4)
  `MPIM_CP_OPCODE_TYPE(copy_f64, 8'h01, 4'd5)
  `MPIM_CP_OPCODE_TYPE(fill_i32, 8'h02, 4'd0)
  `MPIM_CP_OPCODE_TYPE(fill_u32, 8'h02, 4'd1)
  `MPIM_CP_OPCODE_TYPE(fill_i64, 8'h02, 4'd2)
  `MPIM_CP_OPCODE_TYPE(fill_u64, 8'h02, 4'd3)
  `MPIM_CP_OPCODE_TYPE(fill_f32, 8'h02, 4'd4)
  `MPIM_CP_OPCODE_TYPE(fill_f64, 8'h02, 4'd5)
  `MPIM_CP_OPCODE_TYPE(add_i32, 8'h10, 4'd0)
  `MPIM_CP_OPCODE_TYPE(add_u32, 8'h10, 4'd1)
  `MPIM_CP_OPCODE_TYPE(add_i64, 8'h10, 4'd2)
  `MPIM_CP_OPCODE_TYPE(add_u64, 8'h10, 4'd3)
  `MPIM_CP_OPCODE_TYPE(sub_i32, 8'h11, 4'd0)
  `MPIM_CP_OPCODE_TYPE(sub_u32, 8'h11, 4'd1)
  `MPIM_CP_OPCODE_TYPE(sub_i64, 8'h11, 4'd2)
  `MPIM_CP_OPCODE_TYPE(sub_u64, 8'h11, 4'd3)
  `MPIM_CP_OPCODE_TYPE(min_i32, 8'h12, 4'd0)
  `MPIM_CP_OPCODE_TYPE(min_u32, 8'h12, 4'd1)
  `MPIM_CP_OPCODE_TYPE(min_i64, 8'h12, 4'd2)
  `MPIM_CP_OPCODE_TYPE(min_u64, 8'h12, 4'd3)
  `MPIM_CP_OPCODE_TYPE(max_i32, 8'h13, 4'd0)
  `MPIM_CP_OPCODE_TYPE(max_u32, 8'h13, 4'd1)
  `MPIM_CP_OPCODE_TYPE(max_i64, 8'h13, 4'd2)
  `MPIM_CP_OPCODE_TYPE(max_u64, 8'h13, 4'd3)
  `MPIM_CP_OPCODE_TYPE(and_i32, 8'h14, 4'd0)
  `MPIM_CP_OPCODE_TYPE(and_u32, 8'h14, 4'd1)
  `MPIM_CP_OPCODE_TYPE(and_i64, 8'h14, 4'd2)
  `MPIM_CP_OPCODE_TYPE(and_u64, 8'h14, 4'd3)
  `MPIM_CP_OPCODE_TYPE(or_i32, 8'h15, 4'd0)
  `MPIM_CP_OPCODE_TYPE(or_u32, 8'h15, 4'd1)
  `MPIM_CP_OPCODE_TYPE(or_i64, 8'h15, 4'd2)
  `MPIM_CP_OPCODE_TYPE(or_u64, 8'h15, 4'd3)
  `MPIM_CP_OPCODE_TYPE(xor_i32, 8'h16, 4'd0)
  `MPIM_CP_OPCODE_TYPE(xor_u32, 8'h16, 4'd1)
  `MPIM_CP_OPCODE_TYPE(xor_i64, 8'h16, 4'd2)
  `MPIM_CP_OPCODE_TYPE(xor_u64, 8'h16, 4'd3)
  `MPIM_CP_OPCODE_TYPE(sll_i32, 8'h17, 4'd0)
  `MPIM_CP_OPCODE_TYPE(sll_u32, 8'h17, 4'd1)
  `MPIM_CP_OPCODE_TYPE(sll_i64, 8'h17, 4'd2)
  `MPIM_CP_OPCODE_TYPE(sll_u64, 8'h17, 4'd3)
  `MPIM_CP_OPCODE_TYPE(srl_i32, 8'h18, 4'd0)
  `MPIM_CP_OPCODE_TYPE(srl_u32, 8'h18, 4'd1)
  `MPIM_CP_OPCODE_TYPE(srl_i64, 8'h18, 4'd2)
  `MPIM_CP_OPCODE_TYPE(srl_u64, 8'h18, 4'd3)
  `MPIM_CP_OPCODE_TYPE(sra_i32, 8'h19, 4'd0)
  `MPIM_CP_OPCODE_TYPE(sra_u32, 8'h19, 4'd1)
  `MPIM_CP_OPCODE_TYPE(sra_i64, 8'h19, 4'd2)
  `MPIM_CP_OPCODE_TYPE(sra_u64, 8'h19, 4'd3)
  `MPIM_CP_OPCODE_TYPE(cmpsel_i32, 8'h1A, 4'd0)
  `MPIM_CP_OPCODE_TYPE(cmpsel_u32, 8'h1A, 4'd1)
  `MPIM_CP_OPCODE_TYPE(cmpsel_i64, 8'h1A, 4'd2)
  `MPIM_CP_OPCODE_TYPE(cmpsel_u64, 8'h1A, 4'd3)
  `MPIM_CP_OPCODE_TYPE(fadd_f32, 8'h20, 4'd4)
  `MPIM_CP_OPCODE_TYPE(fadd_f64, 8'h20, 4'd5)
  `MPIM_CP_OPCODE_TYPE(fsub_f32, 8'h21, 4'd4)
  `MPIM_CP_OPCODE_TYPE(fsub_f64, 8'h21, 4'd5)
  `MPIM_CP_OPCODE_TYPE(fmul_f32, 8'h22, 4'd4)
  `MPIM_CP_OPCODE_TYPE(fmul_f64, 8'h22, 4'd5)
  `MPIM_CP_OPCODE_TYPE(fma_f32, 8'h23, 4'd4)
  `MPIM_CP_OPCODE_TYPE(fma_f64, 8'h23, 4'd5)

`define MPIM_CP_RECORD(NAME, CONDITION) \
  cp_``NAME: cover property (@(posedge clk_i) disable iff (!rst_ni) CONDITION);

  `MPIM_CP_RECORD(status_ok, record_fire && record_status == 4'h0)
  `MPIM_CP_RECORD(status_write_error, record_fire && record_status == 4'h1)
  `MPIM_CP_RECORD(status_cancelled, record_fire && record_status == 4'h2)
  `MPIM_CP_RECORD(status_context_disabled, record_fire && record_status == 4'h3)
  `MPIM_CP_RECORD(status_invalid, record_fire && record_status == 4'h8)
  `MPIM_CP_RECORD(status_unsupported, record_fire && record_status == 4'h9)
  `MPIM_CP_RECORD(status_region_fault, record_fire && record_status == 4'hA)
  `MPIM_CP_RECORD(status_read_error, record_fire && record_status == 4'hB)

  `MPIM_CP_RECORD(cmpsel_eq, record_executed && record_command.opcode == 8'h1A && record_command.cond == 3'd0)
  `MPIM_CP_RECORD(cmpsel_ne, record_executed && record_command.opcode == 8'h1A && record_command.cond == 3'd1)
  `MPIM_CP_RECORD(cmpsel_lt, record_executed && record_command.opcode == 8'h1A && record_command.cond == 3'd2)
  `MPIM_CP_RECORD(cmpsel_le, record_executed && record_command.opcode == 8'h1A && record_command.cond == 3'd3)
  `MPIM_CP_RECORD(cmpsel_gt, record_executed && record_command.opcode == 8'h1A && record_command.cond == 3'd4)
  `MPIM_CP_RECORD(cmpsel_ge, record_executed && record_command.opcode == 8'h1A && record_command.cond == 3'd5)

  `MPIM_CP_RECORD(flag_nx, record_executed && record_data[56])
  `MPIM_CP_RECORD(flag_uf, record_executed && record_data[57])
  `MPIM_CP_RECORD(flag_of, record_executed && record_data[58])
  `MPIM_CP_RECORD(flag_nv, record_executed && record_data[59])

  `MPIM_CP_RECORD(fault_operand_a, record_fire && record_data[61:60] == 2'd0)
  `MPIM_CP_RECORD(fault_operand_b, record_fire && record_data[61:60] == 2'd1)
  `MPIM_CP_RECORD(fault_operand_destination, record_fire && record_data[61:60] == 2'd2)

  cp_b_scalar_integer: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_executed && record_command.b_scalar && record_command.opcode < 8'h20);

  cp_b_scalar_fp: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_executed && record_command.b_scalar && record_command.opcode >= 8'h20);

  // lengths
  cp_zero_length: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_executed && record_command.length == 0);

  cp_full_length: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_executed && record_command.length == 32'd16384);

  cp_partial_copy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_executed && record_command.opcode == 8'h01 && record_command.length[7:0] != 0);

  cp_partial_fill: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_executed && record_command.opcode == 8'h02 && record_command.length[7:0] != 0);

  cp_partial_two_sources: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_executed && record_command.opcode >= 8'h10 && !record_command.b_scalar &&
    record_command.length[7:0] != 0);

  cp_partial_scalar_b: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_executed && record_command.b_scalar && record_command.length[7:0] != 0);

  // queue, ring and halt
  logic apb_fire;
  logic [ApbDataW-1:0] ring_size_q;
  logic [ApbDataW-1:0] ring_consumer_q;
  logic [ApbDataW-1:0] records_written_q;
  logic [5:0] engine_read_tags_q;

  assign apb_fire = psel && penable && pready;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_size_q <= 4;
      ring_consumer_q <= '0;
      records_written_q <= '0;
      engine_read_tags_q <= 6'(EngineReadTagsReset);
    end else begin
      if (apb_fire && pwrite && !pslverr) begin
        if (paddr == 12'h024) ring_size_q <= pwdata;
        if (paddr == 12'h02C) ring_consumer_q <= pwdata;
        if (paddr == 12'h014) engine_read_tags_q <= pwdata[5:0];
      end
      if (record_fire) records_written_q <= records_written_q + 1'b1;
    end
  end

  cp_descriptor_refused: cover property (@(posedge clk_i) disable iff (!rst_ni)
    descriptor_refused);

  cp_queue_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_fire && !pwrite && paddr == 12'h008 && !pslverr && prdata[13:8] == 0);

  cp_ring_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
    records_written_q - ring_consumer_q >= (ApbDataW'(1) << ring_size_q[4:0]));

  cp_ring_wrap: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_fire && record_data[31:0] >= (32'd1 << ring_size_q[4:0]));

  cp_halted: cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_fire && !pwrite && paddr == 12'h008 && !pslverr && prdata[0]);

  cp_halt_clear: cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_fire && pwrite && paddr == 12'h00C && pwdata[0] && !pslverr);

  cp_counter_clear: cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_fire && pwrite && paddr == 12'h00C && pwdata[1] && !pslverr);

  cp_apb_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni) apb_fire && pslverr);

  // operand buffer full, host accesses held, records waiting for the ring, seen in counters
  cp_fetch_slot_stall: cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_fire && !pwrite && paddr == 12'h058 && prdata != 0);

  cp_host_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_fire && !pwrite && paddr == 12'h0A8 && prdata != 0);

  cp_ring_wait: cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_fire && !pwrite && paddr == 12'h070 && prdata != 0);

  // interrupts
  `MPIM_CP_RECORD(irq_completion, apb_fire && !pwrite && paddr == 12'h030 && prdata[0])
  `MPIM_CP_RECORD(irq_fault, apb_fire && !pwrite && paddr == 12'h030 && prdata[1])
  `MPIM_CP_RECORD(irq_write_error, apb_fire && !pwrite && paddr == 12'h030 && prdata[2])
  `MPIM_CP_RECORD(irq_refused, apb_fire && !pwrite && paddr == 12'h030 && prdata[3])

  cp_irq_out: cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o);

  // host port
  int unsigned read_accepts;
  int unsigned read_order[int unsigned][$];
  int unsigned reads_open[$];
  logic read_burst_open_q;
  logic read_reordered;

  always_comb begin
    read_reordered = 1'b0;
    if (s_axi_rvalid && s_axi_rready && !read_burst_open_q && read_order.exists(s_axi_rid) &&
        read_order[s_axi_rid].size() > 0 && reads_open.size() > 0)
      read_reordered = read_order[s_axi_rid][0] != reads_open[0];
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_accepts = 0;
      read_order.delete();
      reads_open.delete();
      read_burst_open_q <= 1'b0;
    end else begin
      if (s_axi_rvalid && s_axi_rready) begin
        read_burst_open_q <= !s_axi_rlast;
        if (s_axi_rlast && read_order.exists(s_axi_rid) && read_order[s_axi_rid].size() > 0) begin
          automatic int unsigned done = read_order[s_axi_rid].pop_front();
          foreach (reads_open[i])
          if (reads_open[i] == done) begin
            reads_open.delete(i);
            break;
          end
        end
      end
      if (s_axi_arvalid && s_axi_arready) begin
        read_order[s_axi_arid].push_back(read_accepts);
        reads_open.push_back(read_accepts);
        read_accepts++;
      end
    end
  end

  cp_host_read_reordered: cover property (@(posedge clk_i) disable iff (!rst_ni) read_reordered);

  cp_host_read_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_rvalid && s_axi_rready && s_axi_rresp == 2'b10);

  cp_host_write_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire && !b_write.descriptor && s_axi_bresp == 2'b10);

  cp_host_illegal_read: cover property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_arvalid && s_axi_arready && (s_axi_arsize != 3'd6 || s_axi_arburst != 2'b01));

  // vault ports
  logic [NumPorts-1:0] engine_tags_full;
  logic [NumPorts-1:0] reads_all_tags;
  logic [NumPorts-1:0] engine_read_error;
  logic [NumPorts-1:0] engine_write_error;
  logic [NumPorts-1:0] record_write_error;
  logic [NumPorts-1:0] host_piece_read;
  logic [NumPorts-1:0] host_piece_write;
  logic any_read_outstanding;
  int unsigned engine_reads[NumPorts];
  int unsigned all_reads[NumPorts];

  always_comb begin
    any_read_outstanding = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      engine_tags_full[port] = engine_reads[port] >= engine_read_tags_q;
      reads_all_tags[port] = all_reads[port] >= 32;
      engine_read_error[port] = m_axi_rvalid[port] && m_axi_rready[port] &&
          m_axi_rid[port] < HostIdBase && m_axi_rresp[port] != 2'b00;
      engine_write_error[port] = m_axi_bvalid[port] && m_axi_bready[port] &&
          m_axi_bid[port] == 6'h00 && m_axi_bresp[port] != 2'b00;
      record_write_error[port] = m_axi_bvalid[port] && m_axi_bready[port] &&
          m_axi_bid[port] == RecordId && m_axi_bresp[port] != 2'b00;
      host_piece_read[port] = m_axi_arvalid[port] && m_axi_arready[port] &&
          m_axi_arid[port] >= HostIdBase;
      host_piece_write[port] = m_axi_awvalid[port] && m_axi_awready[port] &&
          m_axi_awid[port] >= HostIdBase;
      if (all_reads[port] != 0) any_read_outstanding = 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int port = 0; port < NumPorts; port++) begin
        engine_reads[port] = 0;
        all_reads[port] = 0;
      end
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        automatic bit issue = m_axi_arvalid[port] && m_axi_arready[port];
        automatic bit done = m_axi_rvalid[port] && m_axi_rready[port] && m_axi_rlast[port];
        if (issue) all_reads[port]++;
        if (done && all_reads[port] > 0) all_reads[port]--;
        if (issue && m_axi_arid[port] < HostIdBase) engine_reads[port]++;
        if (done && m_axi_rid[port] < HostIdBase && engine_reads[port] > 0) engine_reads[port]--;
      end
    end
  end

  cp_engine_tags_full: cover property (@(posedge clk_i) disable iff (!rst_ni) |engine_tags_full);

  cp_port_reads_32: cover property (@(posedge clk_i) disable iff (!rst_ni) |reads_all_tags);

  cp_engine_read_error: cover property (@(posedge clk_i) disable iff (!rst_ni) |engine_read_error);

  cp_engine_write_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
    |engine_write_error);

  cp_record_write_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
    |record_write_error);

  cp_host_piece_with_engine_reads: cover property (@(posedge clk_i) disable iff (!rst_ni)
    |(host_piece_read & engine_tags_full));

  cp_host_write_beside_engine_write: cover property (@(posedge clk_i) disable iff (!rst_ni)
    |(host_piece_write & m_axi_wvalid));

  // reset in mid-traffic, and an access in the first cycle a master can drive after it
  logic traffic_q;
  logic [1:0] edges_since_reset_q;
  logic first_cycle;

  always @(posedge clk_i) begin
    traffic_q <= rst_ni && (any_read_outstanding || (|m_axi_awvalid) || (|m_axi_wvalid));
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges_since_reset_q <= '0;
    else if (edges_since_reset_q != 2'd3) edges_since_reset_q <= edges_since_reset_q + 1'b1;
  end

  assign first_cycle = rst_ni && edges_since_reset_q <= 2'd1;

  cp_reset_under_traffic: cover property (@(posedge clk_i) !rst_ni && traffic_q);

  cp_first_cycle_read: cover property (@(posedge clk_i)
    first_cycle && s_axi_arvalid && s_axi_arready);

  cp_first_cycle_write: cover property (@(posedge clk_i) first_cycle && aw_fire);

endmodule

`undef MPIM_CP_OPCODE_TYPE
`undef MPIM_CP_RECORD

bind mpim_top mpim_cover_checker #(.NumPorts(NumPorts)) u_mpim_cover_checker (.*);
