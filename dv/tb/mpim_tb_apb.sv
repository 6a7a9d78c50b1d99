module mpim_tb_apb
  import mpim_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  typedef struct {
    int unsigned addr;
    bit is_write;
    logic [31:0] data;
    logic [3:0] strb;
  } request_t;

  request_t requests[$];
  int unsigned issued;
  int unsigned completed;
  logic [31:0] last_data;
  bit last_error;

  // engine read-tag limit as last written, and the one before it
  localparam int unsigned RegEngineReadTags = 'h014;
  int unsigned engine_read_tags = EngineReadTags;
  int unsigned engine_read_tags_previous = EngineReadTags;
  longint unsigned engine_read_tags_cycle;

  // one access at a time, in request order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psel <= 1'b0;
      penable <= 1'b0;
      completed = issued;
      engine_read_tags = EngineReadTags;
      engine_read_tags_previous = EngineReadTags;
      requests.delete();
    end else if (psel && penable) begin
      if (pready) begin
        last_data  = prdata;
        last_error = pslverr;
        psel <= 1'b0;
        penable <= 1'b0;
        completed++;
      end
    end else if (psel) begin
      penable <= 1'b1;
    end else if (requests.size() > 0) begin
      automatic request_t request = requests.pop_front();
      psel   <= 1'b1;
      pwrite <= request.is_write;
      paddr  <= 12'(request.addr);
      pwdata <= request.data;
      pstrb  <= request.is_write ? request.strb : 4'h0;
    end
  end

  // a reset in the middle returns whatever was on the bus
  task automatic access (input int unsigned addr, input bit is_write, input logic [31:0] data,
                         input logic [3:0] strb, output logic [31:0] read_data, output bit error);
    int unsigned ticket;
    while (!rst_ni) @(posedge clk_i);
    requests.push_back('{addr, is_write, data, strb});
    ticket = ++issued;
    wait (completed >= ticket);
    read_data = last_data;
    error = last_error;
  endtask

  task automatic write(input int unsigned addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit error;
    access (addr, 1'b1, data, strb, unused, error);
  endtask

  task automatic read(input int unsigned addr, output logic [31:0] data);
    bit error;
    access (addr, 1'b0, '0, 4'h0, data, error);
  endtask

  task automatic read_error(input int unsigned addr, output logic [31:0] data, output bit error);
    access (addr, 1'b0, '0, 4'h0, data, error);
  endtask

  // completed accesses in order
  always @(posedge clk_i) begin
    if (rst_ni && psel && penable && pready) begin
      automatic tb_event arrival = new();
      arrival.apb_addr  = int'(paddr);
      arrival.apb_data  = pwrite ? pwdata : prdata;
      arrival.apb_error = pslverr;
      if (pwrite) begin
        automatic int expected_error = apb_write_error(int'(paddr), pwdata, pstrb);
        if (paddr == 12'(RegEngineReadTags) || (paddr >= 12'h0A8 && paddr < 12'h0B0))
          expected_error = mpim_model_apb_write_expect(int'(paddr), pwdata, pstrb) == 2 ? 1 : 0;
        if (paddr == 12'(RegEngineReadTags) && !pslverr) begin
          engine_read_tags_previous = engine_read_tags;
          engine_read_tags = pwdata;
          engine_read_tags_cycle = cycle;
        end
        arrival.kind = EventApbWrite;
        if (expected_error != 2 && int'(pslverr) != expected_error)
          tb_error($sformatf(
                   "apb write %03h data %08h strb %h: pslverr %0d, expected %0d",
                   paddr,
                   pwdata,
                   pstrb,
                   pslverr,
                   expected_error
                   ));
        if (!pslverr) apb_arrivals.push_back(arrival);
      end else begin
        arrival.kind = EventApbRead;
        apb_arrivals.push_back(arrival);
      end
    end
  end

endmodule
