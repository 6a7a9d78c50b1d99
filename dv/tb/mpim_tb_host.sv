module mpim_tb_host
  import mpim_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic [  7:0] s_axi_awid,
    output logic [ 39:0] s_axi_awaddr,
    output logic [  7:0] s_axi_awlen,
    output logic [  2:0] s_axi_awsize,
    output logic [  1:0] s_axi_awburst,
    output logic         s_axi_awvalid,
    input  logic         s_axi_awready,
    output logic [511:0] s_axi_wdata,
    output logic [ 63:0] s_axi_wstrb,
    output logic         s_axi_wlast,
    output logic         s_axi_wvalid,
    input  logic         s_axi_wready,
    input  logic [  7:0] s_axi_bid,
    input  logic [  1:0] s_axi_bresp,
    input  logic         s_axi_bvalid,
    output logic         s_axi_bready,
    output logic [  7:0] s_axi_arid,
    output logic [ 39:0] s_axi_araddr,
    output logic [  7:0] s_axi_arlen,
    output logic [  2:0] s_axi_arsize,
    output logic [  1:0] s_axi_arburst,
    output logic         s_axi_arvalid,
    input  logic         s_axi_arready,
    input  logic [  7:0] s_axi_rid,
    input  logic [511:0] s_axi_rdata,
    input  logic [  1:0] s_axi_rresp,
    input  logic         s_axi_rlast,
    input  logic         s_axi_rvalid,
    output logic         s_axi_rready
);

  int unsigned gap_max = 3;
  int unsigned stall_pct = 10;

  host_txn write_queue[$];
  host_txn read_queue[$];
  host_txn write_current;
  host_txn read_current;
  host_txn aw_txn;
  host_txn ar_txn;
  int unsigned write_beat;
  bit write_aw_done;
  int unsigned write_gap;
  int unsigned aw_lag;
  int unsigned w_lag;
  int unsigned read_gap;
  tb_random write_random = stream_random(StreamHostWrite);
  tb_random read_random = stream_random(StreamHostRead);
  tb_random response_random = stream_random(StreamHostResponse);

  host_txn writes_by_id[int unsigned][$];
  host_txn reads_by_id[int unsigned][$];
  int unsigned outstanding;
  longint unsigned first_accept_cycle;
  bit first_accept_seen;

  // requests from the tests
  function automatic host_txn new_txn(host_kind_e kind, logic [39:0] addr, int unsigned beats,
                                      logic [7:0] id);
    host_txn txn = new();
    txn.kind = kind;
    txn.id = id;
    txn.addr = addr;
    txn.len = 8'(beats - 1);
    txn.size = 3'd6;
    txn.burst = 2'b01;
    return txn;
  endfunction

  function automatic void classify(host_txn txn);
    int unsigned bytes = (int'(txn.len) + 1) * 64;
    bit legal_burst = burst_legal(txn.addr, txn.len, txn.size, txn.burst);
    if (in_aperture(txn.addr)) begin
      bit full_strobe = txn.kind != KindRead && txn.wstrb[0] == '1;
      txn.legal = 1'b0;
      if (txn.kind != KindRead && legal_burst && txn.len == 0 && full_strobe)
        txn.kind = KindDescriptor;
      else txn.expect_error = 1'b1;
    end else begin
      txn.legal = legal_burst;
      if (!legal_burst) txn.expect_error = 1'b1;
      else txn.expect_error = range_has_error(txn.addr, bytes, txn.kind != KindRead);
    end
    for (int beat = 0; beat <= int'(txn.len); beat++) txn.beat_error.push_back(txn.expect_error);
    if (txn.kind == KindRead && !txn.legal) begin
      txn.expect_in = 1'b1;
    end
    if (txn.kind == KindWrite && txn.legal) mark_touched(txn.addr, bytes);
  endfunction

  function automatic host_txn write(logic [39:0] addr, logic [511:0] data[$], logic [63:0] strb[$],
                                    logic [7:0] id, logic [2:0] size = 3'd6,
                                    logic [1:0] burst = 2'b01);
    host_txn txn = new_txn(KindWrite, addr, data.size(), id);
    txn.size  = size;
    txn.burst = burst;
    txn.wdata = data;
    txn.wstrb = strb;
    classify(txn);
    write_queue.push_back(txn);
    outstanding++;
    return txn;
  endfunction

  function automatic host_txn read(logic [39:0] addr, int unsigned beats, logic [7:0] id,
                                   logic [2:0] size = 3'd6, logic [1:0] burst = 2'b01);
    host_txn txn = new_txn(KindRead, addr, beats, id);
    txn.size  = size;
    txn.burst = burst;
    classify(txn);
    read_queue.push_back(txn);
    outstanding++;
    return txn;
  endfunction

  function automatic host_txn descriptor(logic [511:0] desc, logic [11:0] offset = 0);
    logic [511:0] data[$];
    logic [ 63:0] strb[$];
    data.push_back(desc);
    strb.push_back('1);
    if (desc[319:296] == 0 && desc[95:64] <= 16384)
      mark_touched({desc[295:264], 8'b0}, (int'(desc[95:64]) + 255) & ~255);
    return write(ApertureBase + 40'({offset[11:6], 6'b0}), data, strb, 8'($urandom));
  endfunction

  function automatic void abandon();
    write_queue.delete();
    read_queue.delete();
    writes_by_id.delete();
    reads_by_id.delete();
    write_current = null;
    read_current = null;
    outstanding = 0;
    first_accept_seen = 1'b0;
  endfunction

  function automatic int unsigned gap(tb_random random);
    return gap_max == 0 ? 0 : random.next() % (gap_max + 1);
  endfunction

  // aw with w
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid  <= 1'b0;
      write_current = null;
      write_gap = 0;
      aw_lag = 0;
      w_lag = 0;
    end else begin
      automatic bit aw_held = s_axi_awvalid && !s_axi_awready;
      automatic bit w_held = s_axi_wvalid && !s_axi_wready;
      if (s_axi_awvalid && s_axi_awready) write_aw_done = 1'b1;
      if (s_axi_wvalid && s_axi_wready) write_beat++;
      if (write_current != null && write_aw_done && write_beat > write_current.len)
        write_current = null;
      if (write_gap > 0) write_gap--;

      if (write_current == null && write_queue.size() > 0 && write_gap == 0) begin
        write_current = write_queue.pop_front();
        write_aw_done = 1'b0;
        write_beat = 0;
        aw_lag = write_current.aw_lag;
        w_lag = write_current.w_lag;
        s_axi_awvalid <= aw_lag == 0;
        aw_txn <= write_current;
        s_axi_awid <= write_current.id;
        s_axi_awaddr <= write_current.addr;
        s_axi_awlen <= write_current.len;
        s_axi_awsize <= write_current.size;
        s_axi_awburst <= write_current.burst;
        s_axi_wvalid <= w_lag == 0;
        s_axi_wdata <= write_current.wdata[0];
        s_axi_wstrb <= write_current.wstrb[0];
        s_axi_wlast <= write_current.len == 0;
        write_gap = gap(write_random);
      end else begin
        // a lagging aw or first w beat comes up when its lag runs out
        if (aw_lag > 0) begin
          aw_lag--;
          s_axi_awvalid <= aw_lag == 0;
        end else if (!aw_held) begin
          s_axi_awvalid <= 1'b0;
        end
        if (w_lag > 0) begin
          w_lag--;
          s_axi_wvalid <= w_lag == 0;
        end else if (!w_held) begin
          if (write_current != null && write_beat > 0 && write_beat <= write_current.len &&
              write_gap == 0) begin
            s_axi_wvalid <= 1'b1;
            s_axi_wdata  <= write_current.wdata[write_beat];
            s_axi_wstrb  <= write_current.wstrb[write_beat];
            s_axi_wlast  <= write_beat == write_current.len;
            write_gap = gap(write_random);
          end else begin
            s_axi_wvalid <= 1'b0;
          end
        end
      end
    end
  end

  // ar
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axi_arvalid <= 1'b0;
      read_current = null;
      read_gap = 0;
    end else begin
      if (read_gap > 0) read_gap--;
      if (s_axi_arvalid && !s_axi_arready) begin
        s_axi_arvalid <= 1'b1;
      end else if (read_queue.size() > 0 && read_gap == 0) begin
        read_current = read_queue.pop_front();
        s_axi_arvalid <= 1'b1;
        ar_txn <= read_current;
        s_axi_arid <= read_current.id;
        s_axi_araddr <= read_current.addr;
        s_axi_arlen <= read_current.len;
        s_axi_arsize <= read_current.size;
        s_axi_arburst <= read_current.burst;
        read_gap = gap(read_random);
      end else begin
        s_axi_arvalid <= 1'b0;
      end
    end
  end

  // response backpressure
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axi_bready <= 1'b0;
      s_axi_rready <= 1'b0;
    end else begin
      s_axi_bready <= (response_random.next() % 100) >= stall_pct;
      s_axi_rready <= (response_random.next() % 100) >= stall_pct;
    end
  end

  // acceptance order and responses
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (s_axi_awvalid && s_axi_awready) begin
        automatic host_txn txn = aw_txn;
        automatic tb_event arrival = new();
        if (!(s_axi_wvalid && s_axi_wready))
          tb_error($sformatf("host aw id %0h accepted without its first w beat", s_axi_awid));
        if (!first_accept_seen) first_accept_cycle = cycle;
        first_accept_seen = 1'b1;
        txn.accept_cycle  = cycle;
        if (txn.kind == KindDescriptor) begin
          txn.refusal_allowed = queue_may_be_full();
          descriptors_sent++;
          descriptors_pending++;
        end
        writes_by_id[txn.id].push_back(txn);
        arrival.kind = EventHost;
        arrival.txn  = txn;
        arrivals.push_back(arrival);
      end

      if (s_axi_arvalid && s_axi_arready) begin
        automatic host_txn txn = ar_txn;
        automatic tb_event arrival = new();
        if (!first_accept_seen) first_accept_cycle = cycle;
        first_accept_seen = 1'b1;
        txn.accept_cycle  = cycle;
        reads_by_id[txn.id].push_back(txn);
        arrival.kind = EventHost;
        arrival.txn  = txn;
        arrivals.push_back(arrival);
      end

      if (s_axi_bvalid && s_axi_bready) begin
        if (!writes_by_id.exists(s_axi_bid) || writes_by_id[s_axi_bid].size() == 0) begin
          tb_error($sformatf("host b id %0h with no write outstanding", s_axi_bid));
        end else begin
          automatic host_txn txn = writes_by_id[s_axi_bid].pop_front();
          txn.response_in = 1'b1;
          txn.bresp = s_axi_bresp;
          txn.done = 1'b1;
          txn.done_cycle = cycle;
          outstanding--;
          if (txn.kind == KindDescriptor) begin
            if (s_axi_bresp != RespOkay && s_axi_bresp != RespSlverr)
              tb_error($sformatf("descriptor bresp %0d", s_axi_bresp));
            if (s_axi_bresp != RespOkay) descriptors_refused++;
          end else if (txn.expect_error && s_axi_bresp != RespSlverr) begin
            tb_error($sformatf(
                     "host write id %0h addr %h: bresp %0d, expected SLVERR",
                     txn.id,
                     txn.addr,
                     s_axi_bresp
                     ));
          end else if (!txn.expect_error && s_axi_bresp != RespOkay) begin
            tb_error(
                $sformatf(
                "host write id %0h addr %h: bresp %0d, expected OKAY", txn.id, txn.addr, s_axi_bresp
                ));
          end
        end
      end

      if (s_axi_rvalid && s_axi_rready) begin
        if (!reads_by_id.exists(s_axi_rid) || reads_by_id[s_axi_rid].size() == 0) begin
          tb_error($sformatf("host r id %0h with no read outstanding", s_axi_rid));
        end else begin
          automatic host_txn txn = reads_by_id[s_axi_rid][0];
          txn.rdata.push_back(s_axi_rdata);
          txn.rresp.push_back(s_axi_rresp);
          if (s_axi_rlast != (txn.rdata.size() == int'(txn.len) + 1))
            tb_error($sformatf(
                     "host r id %0h rlast %0d on beat %0d of %0d",
                     s_axi_rid,
                     s_axi_rlast,
                     txn.rdata.size(),
                     txn.len + 1
                     ));
          if (txn.rdata.size() == int'(txn.len) + 1) begin
            void'(reads_by_id[s_axi_rid].pop_front());
            txn.done = 1'b1;
            txn.done_cycle = cycle;
            outstanding--;
            compare_read(txn);
          end
        end
      end
    end
  end

endmodule
