module mpim_tb_vault
  import mpim_tb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  int unsigned         port_index_i,
    input  logic        [  5:0] awid,
    input  logic        [ 39:0] awaddr,
    input  logic        [  7:0] awlen,
    input  logic        [  2:0] awsize,
    input  logic        [  1:0] awburst,
    input  logic                awvalid,
    output logic                awready,
    input  logic        [255:0] wdata,
    input  logic        [ 31:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic        [  5:0] bid,
    output logic        [  1:0] bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic        [  5:0] arid,
    input  logic        [ 39:0] araddr,
    input  logic        [  7:0] arlen,
    input  logic        [  2:0] arsize,
    input  logic        [  1:0] arburst,
    input  logic                arvalid,
    output logic                arready,
    output logic        [  5:0] rid,
    output logic        [255:0] rdata,
    output logic        [  1:0] rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready
);

  typedef struct packed {
    logic [5:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic [1:0]  resp;
    logic [63:0] due;
  } request_t;

  request_t reads[$];
  request_t writes[$];
  request_t responses[$];
  tb_random random;
  int read_selected;
  int response_selected;
  longint unsigned now;
  int unsigned read_held_cycles;
  int unsigned record_seqs[$];

  localparam int unsigned ReadHoldLimit = 16;

  function automatic int unsigned latency();
    return vault_latency_min + random.next() % (vault_latency_max - vault_latency_min + 1);
  endfunction

  function automatic bit stall();
    return (random.next() % 100) < vault_stall_pct;
  endfunction

  function automatic logic [1:0] error_resp();
    return (random.next() % 2) ? RespSlverr : RespDecerr;
  endfunction

  function automatic string name();
    return $sformatf("vault %0d", port_index_i);
  endfunction

  // protocol checks on requests
  function automatic void check_request(logic [5:0] id, logic [39:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, bit is_write);
    string channel = is_write ? "aw" : "ar";
    logic [39:0] last = addr + (40'(len) << 5);
    if (size != 3'd5 || burst != 2'b01)
      tb_error($sformatf("%s %s id %0h: size %0d burst %0d", name(), channel, id, size, burst));
    if (addr[PortBits+7:8] != PortBits'(port_index_i))
      tb_error($sformatf("%s %s addr %h belongs to another port", name(), channel, addr));
    if (addr[4:0] != 0 || last[39:8] != addr[39:8])
      tb_error($sformatf(
               "%s %s addr %h len %0d unaligned or crosses a sector", name(), channel, addr, len));
    if (id >= 6'h20) begin
      if (len < 1 || len > 7)
        tb_error($sformatf("%s %s host piece id %0h len %0d", name(), channel, id, len));
    end else if (!is_write || id == 6'h00) begin
      if (len != 7 || addr[7:0] != 0)
        tb_error($sformatf(
                 "%s %s engine id %0h addr %h len %0d not a sector", name(), channel, id, addr, len
                 ));
    end else if (id == 6'h01) begin
      if (len != 0) tb_error($sformatf("%s aw record len %0d", name(), len));
    end else begin
      tb_error($sformatf("%s aw id %0h not allowed", name(), id));
    end
  endfunction

  // a new limit applies a few cycles after its apb write, and lowering it only stops new reads
  localparam int unsigned TagLimitSettle = 8;

  // an ar already presented when the limit drops cannot be taken back
  bit ar_waiting;
  longint unsigned ar_presented_cycle;

  function automatic int unsigned engine_read_limit();
    int unsigned limit = mpim_tb.apb.engine_read_tags;
    if (ar_presented_cycle < mpim_tb.apb.engine_read_tags_cycle + TagLimitSettle &&
        mpim_tb.apb.engine_read_tags_previous > limit)
      limit = mpim_tb.apb.engine_read_tags_previous;
    return limit;
  endfunction

  function automatic void check_engine_tag(logic [5:0] id);
    int unsigned engine_reads = 0;
    foreach (reads[i]) begin
      if (reads[i].id == id)
        tb_error($sformatf("%s engine tag %0h reused while outstanding", name(), id));
      if (reads[i].id < 6'h20) engine_reads++;
    end
    if (engine_reads >= engine_read_limit())
      tb_error($sformatf(
               "%s more than %0d engine reads outstanding", name(), engine_read_limit()));
  endfunction

  function automatic void capture_record(logic [39:0] addr, logic [255:0] data, logic [31:0] strb);
    int unsigned seq = data[31:0];
    int unsigned slots = 32'd1 << ring_size_log2;
    logic [39:0] expected_addr = ring_base_addr + 40'((seq & ((32'd1 << ring_size_log2) - 1)) * 32);
    if (strb != '1) tb_error($sformatf("%s record %0d strobes %h", name(), seq, strb));
    if (addr != expected_addr)
      tb_error($sformatf("%s record %0d at %h, expected %h", name(), seq, addr, expected_addr));
    if (records_seen.exists(seq)) tb_error($sformatf("%s record %0d written twice", name(), seq));
    if (seq >= slots && seq - slots >= mpim_tb.ring_consumer)
      tb_error($sformatf(
               "%s record %0d written with RING_CONSUMER at %0d, ring of %0d",
               name(),
               seq,
               mpim_tb.ring_consumer,
               slots
               ));
    records_seen[seq] = data;
    records_seen_cycle[seq] = cycle;
    record_seqs.push_back(seq);
  endfunction

  // requests on sectors that a test holds are not due, and hold the rest of their id
  function automatic bit held(logic [39:0] addr, bit is_response);
    if (is_response) return mpim_tb.vault_hold_response_sector.exists(addr[39:8]);
    return mpim_tb.vault_hold_read_sector.exists(addr[39:8]);
  endfunction

  // first request of its id that is due
  function automatic int pick(ref request_t queue[$], input bit is_response = 1'b0);
    int candidates[$];
    bit [63:0] busy_ids = '0;
    foreach (queue[i]) begin
      if (!busy_ids[queue[i].id] && queue[i].due <= now && !held(queue[i].addr, is_response))
        candidates.push_back(i);
      busy_ids[queue[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[random.next()%candidates.size()];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (random == null) random = stream_random(StreamVault + port_index_i);
      reads.delete();
      writes.delete();
      responses.delete();
      record_seqs.delete();
      read_selected = -1;
      response_selected = -1;
      read_held_cycles = 0;
      ar_waiting = 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      bid <= '0;
      bresp <= '0;
      vault_reads_outstanding[port_index_i] = 0;
      vault_engine_reads_outstanding[port_index_i] = 0;
    end else begin
      automatic bit read_held = rvalid && !rready;
      automatic bit response_held = bvalid && !bready;
      if (arvalid && !ar_waiting) ar_presented_cycle = cycle;
      ar_waiting = arvalid && !arready;
      now++;

      // read beat out
      if (rvalid && rready) begin
        automatic request_t request = reads[read_selected];
        request.beat++;
        vault_data_beats++;
        if (request.beat > request.len) reads.delete(read_selected);
        else reads[read_selected] = request;
      end

      // write response out
      if (bvalid && bready) begin
        if (responses[response_selected].id == 6'h01) begin
          records_acknowledged++;
          if (record_seqs.size() > 0) mpim_model_record_acknowledged(int'(record_seqs.pop_front()));
        end
        responses.delete(response_selected);
      end

      // read request in
      if (arvalid && arready) begin
        request_t request;
        check_request(arid, araddr, arlen, arsize, arburst, 1'b0);
        if (arid < 6'h20) check_engine_tag(arid);
        request.id   = arid;
        request.addr = araddr;
        request.len  = arlen;
        request.beat = 0;
        request.due  = now + latency();
        request.resp = read_error_sector.exists(araddr[39:8]) ? error_resp() : RespOkay;
        reads.push_back(request);
      end

      // write request in
      if (awvalid && awready) begin
        request_t request;
        check_request(awid, awaddr, awlen, awsize, awburst, 1'b1);
        request.id   = awid;
        request.addr = awaddr;
        request.len  = awlen;
        request.beat = 0;
        request.due  = 0;
        request.resp = write_error_sector.exists(awaddr[39:8]) ? error_resp() : RespOkay;
        writes.push_back(request);
      end

      // write beat in
      if (wvalid && wready) begin
        automatic request_t request = writes[0];
        automatic logic [39:0] beat_addr = request.addr + 40'(request.beat) * 32;
        vault_data_beats++;
        if (wlast != (request.beat == request.len))
          tb_error($sformatf(
                   "%s wlast %0d on beat %0d of %0d", name(), wlast, request.beat, request.len + 1
                   ));
        if (request.id == 6'h01) capture_record(beat_addr, wdata, wstrb);
        if (request.resp == RespOkay) image_write(beat_addr, wdata, wstrb, request.id != 6'h01);
        request.beat++;
        if (request.beat > request.len) begin
          request.due = now + latency();
          responses.push_back(request);
          void'(writes.pop_front());
        end else begin
          writes[0] = request;
        end
      end

      vault_reads_outstanding[port_index_i] = reads.size();
      vault_engine_reads_outstanding[port_index_i] = 0;
      foreach (reads[i])
      if (reads[i].id < 6'h20) vault_engine_reads_outstanding[port_index_i]++;

      // one data beat per cycle, read or write
      // a read beat stalled for long gives its slot to writes, so the port cannot deadlock on
      // an engine that holds rready low until its writes drain
      read_held_cycles = read_held ? read_held_cycles + 1 : 0;
      if (read_held) begin
        wready <= read_held_cycles > ReadHoldLimit && writes.size() > 0 &&
            !mpim_tb.vault_hold_wready[port_index_i];
      end else begin
        automatic int selected = vault_hold_reads || stall() ? -1 : pick(reads);
        automatic bit write_wanted = writes.size() > 0 && !stall() &&
            !mpim_tb.vault_hold_wready[port_index_i];
        if (selected >= 0 && write_wanted && random.next() % 2 == 0) selected = -1;
        read_selected = selected;
        if (selected >= 0) begin
          automatic request_t request = reads[selected];
          rvalid <= 1'b1;
          rid <= request.id;
          rdata <= image_read(request.addr + 40'(request.beat) * 32);
          rresp <= request.resp;
          rlast <= request.beat == request.len;
          wready <= 1'b0;
        end else begin
          rvalid <= 1'b0;
          wready <= write_wanted;
        end
      end

      if (!response_held) begin
        automatic bit hold = vault_hold_responses[port_index_i] || stall();
        automatic int selected = hold ? -1 : pick(responses, 1'b1);
        response_selected = selected;
        if (selected >= 0) begin
          bvalid <= 1'b1;
          bid <= responses[selected].id;
          bresp <= responses[selected].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      arready <= reads.size() < VaultMaxReads && !stall();
      awready <= writes.size() < 8 && !stall();
    end
  end

endmodule
