module mpim_regs
  import mpim_pkg::*;
#(
    parameter int unsigned NumPorts = DefNumPorts,
    parameter int unsigned QueueDepth = DefQueueDepth,
    parameter bit FpEnable = 1'b1,
    parameter int unsigned EngineReadTags = DefEngineReadTags
) (
    input logic clk_i,
    input logic rst_ni,

    // apb slave
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [         3:0] apb_pstrb_i,
    output logic                apb_pready_o,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pslverr_o,

    // sequencer
    output region_t      [NumRegions-1:0] regs_seq_regions_o,
    output logic         [    NumCtx-1:0] regs_seq_ctx_enable_o,
    output sector_addr_t                  regs_seq_ring_base_o,
    output logic         [           4:0] regs_seq_ring_size_log2_o,
    output logic         [          31:0] regs_seq_ring_consumer_o,
    output logic                          regs_seq_halt_clear_o,
    output logic                          regs_host_desc_hold_o,
    input  logic         [          31:0] seq_regs_ring_producer_i,
    input  logic                          seq_regs_halted_i,
    input  logic                          seq_regs_busy_i,
    input  logic                          seq_regs_unchecked_i,
    input  logic         [   CmdPtrW-1:0] seq_regs_free_entries_i,
    input  logic                          seq_regs_ring_wait_i,
    input  logic                          seq_regs_record_posted_i,
    input  logic                          seq_regs_fault_taken_i,
    input  logic                          seq_regs_cancelled_i,
    input  logic                          seq_regs_write_error_i,

    // activity of the other units
    input logic host_regs_refused_i,
    input logic host_regs_held_i,
    input logic fetch_regs_tag_stall_i,
    input logic fetch_regs_slot_stall_i,
    input logic lanes_regs_active_i,
    input logic lanes_regs_operand_wait_i,
    input logic wb_regs_stall_i,

    output logic irq_o,

    output tag_limit_t regs_fetch_tag_limit_o,
    input  logic       host_regs_hold_event_i
);

  localparam int unsigned NumCounters = 14;
  localparam int unsigned CounterW = 64;
  localparam int unsigned CounterIdxW = 4;
  localparam int unsigned NumIrqs = 4;
  localparam int unsigned MaxRingSizeLog2 = 16;
  localparam logic [4:0] RingSizeLog2Reset = 5'd4;

  // word offsets
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrBuild = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrControl = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrCtxEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrEngineReadTags = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrRingBase = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrRingSize = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrRingProducer = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrRingConsumer = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrCounterFirst = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrCounterLast = 12'h0AC;
  localparam logic [ApbAddrW-1:0] AddrRegionFirst = 12'h400;
  localparam logic [ApbAddrW-1:0] AddrRegionLast = 12'h7FC;

  // region table words
  localparam logic [1:0] RegionWordBase = 2'd0;
  localparam logic [1:0] RegionWordLimit = 2'd1;
  localparam logic [1:0] RegionWordCtrl = 2'd2;

  typedef enum logic [CounterIdxW-1:0] {
    CountBusy = 4'd0,
    CountLanesActive = 4'd1,
    CountFetchTagStall = 4'd2,
    CountFetchSlotStall = 4'd3,
    CountLanesOperandWait = 4'd4,
    CountWbStall = 4'd5,
    CountRingWait = 4'd6,
    CountHostHeld = 4'd7,
    CountCommands = 4'd8,
    CountFaults = 4'd9,
    CountCancelled = 4'd10,
    CountRefused = 4'd11,
    CountWriteErrors = 4'd12,
    CountHostHeldAccesses = 4'd13
  } counter_e;

  typedef enum logic [1:0] {
    IrqCompletion = 2'd0,
    IrqFault = 2'd1,
    IrqWriteError = 2'd2,
    IrqRefused = 2'd3
  } irq_e;

  // apb phases
  logic ready_q;
  logic ready;
  logic setup;
  logic access;
  logic write_access;
  logic ordered_write;
  logic ordered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign setup  = apb_psel_i && !apb_penable_i;
  assign access = apb_psel_i && apb_penable_i && ready;

  // address decode
  logic aligned;
  logic hit_region;
  logic hit_counter;
  logic mapped;
  logic write_ok;
  logic ring_size_ok;
  logic read_tags_ok;
  logic [RegionIdxW-1:0] region_index;
  logic [1:0] region_word;
  logic [CounterIdxW-1:0] counter_index;
  logic counter_high;

  assign aligned = (apb_paddr_i[1:0] == 2'b00);
  assign hit_region = (apb_paddr_i >= AddrRegionFirst) && (apb_paddr_i <= AddrRegionLast);
  assign hit_counter = (apb_paddr_i >= AddrCounterFirst) && (apb_paddr_i <= AddrCounterLast);
  assign region_index = apb_paddr_i[4+:RegionIdxW];
  assign region_word = apb_paddr_i[3:2];
  assign counter_index = CounterIdxW'((apb_paddr_i - AddrCounterFirst) >> 3);
  assign counter_high = apb_paddr_i[2];

  always_comb begin
    mapped = hit_region || hit_counter;
    if (apb_paddr_i inside {AddrId, AddrBuild, AddrStatus, AddrControl, AddrCtxEnable,
                            AddrEngineReadTags, AddrRingBase, AddrRingSize, AddrRingProducer, AddrRingConsumer,
                            AddrIrqStatus, AddrIrqEnable}) begin
      mapped = 1'b1;
    end
    mapped = mapped && aligned;
  end

  assign ring_size_ok = (apb_pwdata_i <= ApbDataW'(MaxRingSizeLog2));
  assign read_tags_ok = (apb_pwdata_i != '0) && (apb_pwdata_i <= ApbDataW'(VaultReadTags));
  assign write_ok = mapped && (apb_pstrb_i == 4'hF)
                 && ((apb_paddr_i != AddrRingSize) || ring_size_ok)
                 && ((apb_paddr_i != AddrEngineReadTags) || read_tags_ok);
  assign write_access = access && apb_pwrite_i && write_ok;

  // A write that changes what the accept checks read waits until every descriptor accepted up
  // to its setup phase is checked, and the host port takes no descriptor while it waits.
  assign ordered_write = apb_pwrite_i && write_ok && (hit_region || (apb_paddr_i == AddrCtxEnable)
                      || ((apb_paddr_i == AddrControl) && apb_pwdata_i[0]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ordered_q <= 1'b0;
    end else if (setup) begin
      ordered_q <= ordered_write;
    end else if (access) begin
      ordered_q <= 1'b0;
    end
  end

  assign ready = ready_q && !(ordered_q && seq_regs_unchecked_i);

  // control registers
  region_t [NumRegions-1:0] regions_q;
  logic [NumCtx-1:0] ctx_enable_q;
  sector_addr_t ring_base_q;
  logic [4:0] ring_size_log2_q;
  logic [31:0] ring_consumer_q;
  logic [NumIrqs-1:0] irq_enable_q;
  tag_limit_t read_tags_q;
  logic halt_clear_q;
  logic counter_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_enable_q <= '0;
      ring_base_q <= '0;
      ring_size_log2_q <= RingSizeLog2Reset;
      ring_consumer_q <= '0;
      irq_enable_q <= '0;
      read_tags_q <= tag_limit_t'(EngineReadTags);
      halt_clear_q <= 1'b0;
    end else begin
      halt_clear_q <= write_access && (apb_paddr_i == AddrControl) && apb_pwdata_i[0];
      if (write_access && (apb_paddr_i == AddrCtxEnable)) begin
        ctx_enable_q <= apb_pwdata_i[NumCtx-1:0];
      end
      if (write_access && (apb_paddr_i == AddrRingBase)) begin
        ring_base_q <= apb_pwdata_i;
      end
      if (write_access && (apb_paddr_i == AddrRingSize)) begin
        ring_size_log2_q <= apb_pwdata_i[4:0];
      end
      if (write_access && (apb_paddr_i == AddrRingConsumer)) begin
        ring_consumer_q <= apb_pwdata_i;
      end
      if (write_access && (apb_paddr_i == AddrIrqEnable)) begin
        irq_enable_q <= apb_pwdata_i[NumIrqs-1:0];
      end
      if (write_access && (apb_paddr_i == AddrEngineReadTags)) begin
        read_tags_q <= apb_pwdata_i[TagLimitW-1:0];
      end
    end
  end

  assign counter_clear = write_access && (apb_paddr_i == AddrControl) && apb_pwdata_i[1];

  // region table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regions_q <= '0;
    end else begin
      for (int region = 0; region < NumRegions; region++) begin
        if (write_access && hit_region && (region_index == RegionIdxW'(region))) begin
          case (region_word)
            RegionWordBase: regions_q[region].base <= apb_pwdata_i;
            RegionWordLimit: regions_q[region].limit <= apb_pwdata_i;
            RegionWordCtrl: begin
              regions_q[region].valid <= apb_pwdata_i[0];
              regions_q[region].read <= apb_pwdata_i[1];
              regions_q[region].write <= apb_pwdata_i[2];
              regions_q[region].ctx_mask <= apb_pwdata_i[16+:NumCtx];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // activity, registered before counting
  logic [NumCounters-1:0] count_event_q;
  logic [NumCounters-1:0] count_event;

  always_comb begin
    count_event = '0;
    count_event[CountBusy] = seq_regs_busy_i;
    count_event[CountLanesActive] = lanes_regs_active_i;
    count_event[CountFetchTagStall] = fetch_regs_tag_stall_i;
    count_event[CountFetchSlotStall] = fetch_regs_slot_stall_i;
    count_event[CountLanesOperandWait] = lanes_regs_operand_wait_i;
    count_event[CountWbStall] = wb_regs_stall_i;
    count_event[CountRingWait] = seq_regs_ring_wait_i;
    count_event[CountHostHeld] = host_regs_held_i;
    count_event[CountCommands] = seq_regs_record_posted_i;
    count_event[CountFaults] = seq_regs_fault_taken_i;
    count_event[CountCancelled] = seq_regs_cancelled_i;
    count_event[CountRefused] = host_regs_refused_i;
    count_event[CountWriteErrors] = seq_regs_write_error_i;
    count_event[CountHostHeldAccesses] = host_regs_hold_event_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_event_q <= '0;
    end else begin
      count_event_q <= count_event;
    end
  end

  // counters
  logic [NumCounters-1:0][CounterW-1:0] counter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int counter = 0; counter < NumCounters; counter++) begin
        if (counter_clear) begin
          counter_q[counter] <= '0;
        end else if (count_event_q[counter]) begin
          counter_q[counter] <= counter_q[counter] + 1'b1;
        end
      end
    end
  end

  // interrupts
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_set;
  logic [NumIrqs-1:0] irq_clear;
  logic irq_q;

  assign irq_set[IrqCompletion] = count_event_q[CountCommands];
  assign irq_set[IrqFault] = count_event_q[CountFaults];
  assign irq_set[IrqWriteError] = count_event_q[CountWriteErrors];
  assign irq_set[IrqRefused] = count_event_q[CountRefused];
  assign irq_clear = (write_access && (apb_paddr_i == AddrIrqStatus)) ? apb_pwdata_i[NumIrqs-1:0]
                                                                       : '0;

  // a cause raised in the cycle of its clear stays set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= ((irq_status_q & irq_enable_q) != '0);
    end
  end

  // read data, formed in the setup phase
  logic [ApbDataW-1:0] read_data;
  logic [ApbDataW-1:0] read_data_q;
  logic slave_error_q;
  logic [ApbDataW-1:0] counter_shadow_q;
  logic counter_low_read;

  always_comb begin
    read_data = '0;
    if (hit_region) begin
      case (region_word)
        RegionWordBase: read_data = regions_q[region_index].base;
        RegionWordLimit: read_data = regions_q[region_index].limit;
        RegionWordCtrl: begin
          read_data[0] = regions_q[region_index].valid;
          read_data[1] = regions_q[region_index].read;
          read_data[2] = regions_q[region_index].write;
          read_data[16+:NumCtx] = regions_q[region_index].ctx_mask;
        end
        default: ;
      endcase
    end else if (hit_counter) begin
      read_data = counter_high ? counter_shadow_q : counter_q[counter_index][ApbDataW-1:0];
    end else begin
      case (apb_paddr_i)
        AddrId: read_data = BlockId;
        AddrBuild: begin
          read_data[7:0] = BlockVersion;
          read_data[8] = FpEnable;
          read_data[23:16] = 8'(NumPorts);
          read_data[31:24] = 8'(QueueDepth);
        end
        AddrStatus: begin
          read_data[0] = seq_regs_halted_i;
          read_data[1] = seq_regs_busy_i;
          read_data[8+:CmdPtrW] = seq_regs_free_entries_i;
        end
        AddrCtxEnable: read_data[NumCtx-1:0] = ctx_enable_q;
        AddrEngineReadTags: read_data[TagLimitW-1:0] = read_tags_q;
        AddrRingBase: read_data = ring_base_q;
        AddrRingSize: read_data[4:0] = ring_size_log2_q;
        AddrRingProducer: read_data = seq_regs_ring_producer_i;
        AddrRingConsumer: read_data = ring_consumer_q;
        AddrIrqStatus: read_data[NumIrqs-1:0] = irq_status_q;
        AddrIrqEnable: read_data[NumIrqs-1:0] = irq_enable_q;
        default: ;
      endcase
    end
    if (!aligned) begin
      read_data = '0;
    end
  end

  assign counter_low_read = setup && !apb_pwrite_i && hit_counter && aligned && !counter_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
      slave_error_q <= 1'b0;
      counter_shadow_q <= '0;
    end else begin
      if (setup) begin
        read_data_q   <= apb_pwrite_i ? '0 : read_data;
        slave_error_q <= apb_pwrite_i ? !write_ok : !mapped;
      end
      if (counter_low_read) begin
        counter_shadow_q <= counter_q[counter_index][CounterW-1:ApbDataW];
      end
    end
  end

  // outputs
  assign apb_pready_o = ready;
  assign apb_prdata_o = read_data_q;
  assign apb_pslverr_o = access && slave_error_q;

  assign regs_seq_regions_o = regions_q;
  assign regs_seq_ctx_enable_o = ctx_enable_q;
  assign regs_seq_ring_base_o = ring_base_q;
  assign regs_seq_ring_size_log2_o = ring_size_log2_q;
  assign regs_seq_ring_consumer_o = ring_consumer_q;
  assign regs_seq_halt_clear_o = halt_clear_q;
  assign regs_host_desc_hold_o = ordered_q;
  assign irq_o = irq_q;

  assign regs_fetch_tag_limit_o = read_tags_q;

endmodule
