package mpim_tb_pkg;

  // MPIM_TB_SMALL selects the four-port, four-command size that formal also uses
`ifdef MPIM_TB_SMALL
  localparam int unsigned NumPorts = 4;
  localparam int unsigned QueueDepth = 4;
`else
  localparam int unsigned NumPorts = 32;
  localparam int unsigned QueueDepth = 32;
`endif
  localparam int unsigned PortBits = $clog2(NumPorts);
  localparam int unsigned EngineReadTags = 15;
  localparam int unsigned VaultMaxReads = 32;
  localparam logic [39:0] ApertureBase = 40'hFF_FFFF_F000;

  // a refusal is accepted when the queue could have been full this many cycles before the aw
  localparam int unsigned RefusalSlack = 8;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // opcodes, types, statuses
  localparam logic [7:0] OpCopy = 8'h01;
  localparam logic [7:0] OpFill = 8'h02;
  localparam logic [7:0] OpAdd = 8'h10;
  localparam logic [7:0] OpSub = 8'h11;
  localparam logic [7:0] OpMin = 8'h12;
  localparam logic [7:0] OpMax = 8'h13;
  localparam logic [7:0] OpAnd = 8'h14;
  localparam logic [7:0] OpOr = 8'h15;
  localparam logic [7:0] OpXor = 8'h16;
  localparam logic [7:0] OpSll = 8'h17;
  localparam logic [7:0] OpSrl = 8'h18;
  localparam logic [7:0] OpSra = 8'h19;
  localparam logic [7:0] OpCmpsel = 8'h1A;
  localparam logic [7:0] OpFadd = 8'h20;
  localparam logic [7:0] OpFsub = 8'h21;
  localparam logic [7:0] OpFmul = 8'h22;
  localparam logic [7:0] OpFma = 8'h23;

  localparam logic [3:0] TypeI32 = 4'd0;
  localparam logic [3:0] TypeU32 = 4'd1;
  localparam logic [3:0] TypeI64 = 4'd2;
  localparam logic [3:0] TypeU64 = 4'd3;
  localparam logic [3:0] TypeF32 = 4'd4;
  localparam logic [3:0] TypeF64 = 4'd5;

  localparam logic [3:0] StatusOk = 4'h0;
  localparam logic [3:0] StatusWriteError = 4'h1;
  localparam logic [3:0] StatusCancelled = 4'h2;
  localparam logic [3:0] StatusContextDisabled = 4'h3;
  localparam logic [3:0] StatusInvalid = 4'h8;
  localparam logic [3:0] StatusUnsupported = 4'h9;
  localparam logic [3:0] StatusRegionFault = 4'hA;
  localparam logic [3:0] StatusReadError = 4'hB;

  // registers
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegBuild = 'h004;
  localparam int unsigned RegStatus = 'h008;
  localparam int unsigned RegControl = 'h00C;
  localparam int unsigned RegCtxEnable = 'h010;
  localparam int unsigned RegRingBase = 'h020;
  localparam int unsigned RegRingSize = 'h024;
  localparam int unsigned RegRingProducer = 'h028;
  localparam int unsigned RegRingConsumer = 'h02C;
  localparam int unsigned RegIrqStatus = 'h030;
  localparam int unsigned RegIrqEnable = 'h034;
  localparam int unsigned RegCounters = 'h040;
  localparam int unsigned RegCountersEnd = 'h0A0;
  localparam int unsigned RegRegions = 'h400;
  localparam int unsigned NumRegions = 64;

  `include "mpim_model_dpi.svh"

  // every process that draws at a clock edge owns a generator, because a shared $urandom state
  // follows the order in which the simulator runs the processes of one edge, which changes with
  // the build
  class tb_random;
    local longint unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = {32'(stream), 32'(seed)};
    endfunction

    // splitmix64
    function int unsigned next();
      longint unsigned mixed;
      state += 64'h9E37_79B9_7F4A_7C15;
      mixed = (state ^ (state >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      mixed ^= mixed >> 31;
      return mixed[63:32];
    endfunction
  endclass

  // streams of the host and vault models
  localparam int unsigned StreamHostWrite = 1;
  localparam int unsigned StreamHostRead = 2;
  localparam int unsigned StreamHostResponse = 3;
  localparam int unsigned StreamVault = 64;

  function automatic tb_random stream_random(int unsigned stream);
    int unsigned seed = 1;
    tb_random random;
    void'($value$plusargs("SEED=%d", seed));
    random = new(seed, stream);
    return random;
  endfunction

  // test state
  int unsigned errors;
  int unsigned error_print_limit = 30;
  longint unsigned cycle;
  bit verbose;

  function automatic void tb_error(string msg);
    errors++;
    if (errors <= error_print_limit) $display("%0d: error: %s", cycle, msg);
  endfunction

  // vault timing knobs
  int unsigned vault_latency_min = 20;
  int unsigned vault_latency_max = 80;
  int unsigned vault_stall_pct = 10;
  bit vault_hold_reads;
  bit vault_hold_responses[NumPorts];
  int unsigned vault_reads_outstanding[NumPorts];
  int unsigned vault_engine_reads_outstanding[NumPorts];
  longint unsigned vault_data_beats;

  // memory image, one entry per 32-byte beat
  logic [255:0] image[logic [34:0]];
  bit touched[logic [34:0]];
  bit read_error_sector[logic [31:0]];
  bit write_error_sector[logic [31:0]];

  function automatic logic [255:0] image_read(logic [39:0] addr);
    if (image.exists(addr[39:5])) return image[addr[39:5]];
    return '0;
  endfunction

  function automatic void image_write(logic [39:0] addr, logic [255:0] data, logic [31:0] strb,
                                      bit mark = 1'b1);
    logic [255:0] old = image_read(addr);
    for (int i = 0; i < 32; i++) if (strb[i]) old[i*8+:8] = data[i*8+:8];
    image[addr[39:5]] = old;
    if (mark) touched[addr[39:5]] = 1'b1;
  endfunction

  function automatic void preload(logic [39:0] addr, logic [255:0] data);
    image[addr[39:5]]   = data;
    touched[addr[39:5]] = 1'b1;
    mpim_model_mem_preload({addr[39:5], 5'b0}, data);
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] data;
    for (int i = 0; i < 8; i++) data[i*32+:32] = $urandom;
    return data;
  endfunction

  function automatic void preload_random(logic [39:0] addr, int unsigned bytes);
    for (int unsigned offset = 0; offset < bytes; offset += 32)
    preload(addr + 40'(offset), random_beat());
  endfunction

  // touched by a command or host write, whether or not the vault saw it
  function automatic void mark_touched(logic [39:0] addr, int unsigned bytes);
    for (int unsigned offset = 0; offset < bytes; offset += 32)
    touched[(addr+40'(offset))>>5] = 1'b1;
  endfunction

  function automatic void inject_error(logic [31:0] sector, bit on_write);
    if (on_write) write_error_sector[sector] = 1'b1;
    else read_error_sector[sector] = 1'b1;
    mpim_model_inject_error(sector, int'(on_write));
  endfunction

  // completion ring
  logic [39:0] ring_base_addr;
  int unsigned ring_size_log2 = 4;
  logic [255:0] records_seen[int unsigned];
  longint unsigned records_seen_cycle[int unsigned];
  int unsigned records_acknowledged;
  int unsigned records_acknowledged_history[RefusalSlack];

  function automatic bit queue_may_be_full();
    int unsigned acknowledged = records_acknowledged;
    foreach (records_acknowledged_history[i])
    if (records_acknowledged_history[i] < acknowledged)
      acknowledged = records_acknowledged_history[i];
    return descriptors_sent - descriptors_refused >= acknowledged + QueueDepth;
  endfunction

  function automatic bit in_ring(logic [39:0] addr);
    return addr >= ring_base_addr && addr < ring_base_addr + (40'd32 << ring_size_log2);
  endfunction

  // records are compared one by one, and error sectors hold unpredictable data
  function automatic bit unchecked(logic [39:0] addr);
    return in_ring(addr) || read_error_sector.exists(addr[39:8]) ||
        write_error_sector.exists(addr[39:8]);
  endfunction

  // host transactions
  typedef enum int {
    KindRead,
    KindWrite,
    KindDescriptor
  } host_kind_e;

  class host_txn;
    host_kind_e kind;
    logic [7:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [511:0] wdata[$];
    logic [63:0] wstrb[$];
    int unsigned aw_lag;
    int unsigned w_lag;
    bit legal;
    bit expect_error;
    bit beat_error[$];
    bit refusal_allowed;
    longint unsigned accept_cycle;
    longint unsigned done_cycle;

    bit response_in;
    logic [1:0] bresp;
    logic [511:0] rdata[$];
    logic [1:0] rresp[$];
    bit expect_in;
    logic [511:0] expected[$];
    logic [63:0] expected_known[$];
    logic [511:0] alternative[$];
    logic [63:0] alternative_known[$];
    bit has_alternative[$];
    int ring_first[$];
    bit checked;
    bit done;
    int status;
  endclass

  function automatic bit burst_legal(logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst);
    logic [39:0] last = addr + (40'(len) << 6);
    return size == 3'd6 && burst == 2'b01 && addr[5:0] == 0 && last[39:12] == addr[39:12];
  endfunction

  function automatic bit in_aperture(logic [39:0] addr);
    return addr[39:12] == ApertureBase[39:12];
  endfunction

  function automatic bit range_has_error(logic [39:0] addr, int unsigned bytes, bit on_write);
    for (logic [39:0] a = {addr[39:8], 8'b0}; a < addr + 40'(bytes); a += 40'd256) begin
      if (on_write && write_error_sector.exists(a[39:8])) return 1'b1;
      if (!on_write && read_error_sector.exists(a[39:8])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // arrival order of everything the model sees
  typedef enum int {
    EventHost,
    EventApbWrite,
    EventApbRead
  } event_kind_e;

  class tb_event;
    event_kind_e kind;
    host_txn txn;
    int unsigned apb_addr;
    logic [31:0] apb_data;
    bit apb_error;
  endclass

  // same cycle: host aw, then host ar, then apb
  tb_event arrivals[$];
  tb_event apb_arrivals[$];
  int unsigned descriptors_pending;
  int unsigned descriptors_sent;
  int unsigned descriptors_refused;
  int unsigned status_counts[16];

  // ring slots read by the host while their record was pending, halves that took the new one,
  // and halves that took a record written after the read arrived
  int unsigned ring_halves_checked;
  int unsigned ring_halves_new;
  int unsigned ring_halves_later;

  // a later record is compared once the model holds it and a younger one, because the newest
  // record can still take the read error outcome
  typedef struct {
    int unsigned seq;
    logic [39:0] addr;
    logic [255:0] data;
  } ring_read_t;
  ring_read_t ring_reads_waiting[$];

  function automatic void compare_ring_record(ring_read_t read);
    logic [255:0] expected;
    mpim_model_record(int'(read.seq), expected);
    if (read.data !== expected)
      tb_error($sformatf(
               "host read addr %0h: ring slot %h, record %0d is %h", read.addr, read.data, read.seq,
               expected
               ));
  endfunction

  function automatic void compare_ring_waiting(bit final_check = 1'b0);
    ring_read_t still_waiting[$];
    foreach (ring_reads_waiting[i]) begin
      if (ring_reads_waiting[i].seq + (final_check ? 0 : 1) < mpim_model_record_count())
        compare_ring_record(ring_reads_waiting[i]);
      else still_waiting.push_back(ring_reads_waiting[i]);
    end
    ring_reads_waiting = still_waiting;
  endfunction

  // a ring slot may hold, whole, a record of its own written at or after the first one the
  // model allowed when the read arrived; the vault serves the read after the write
  function automatic bit later_ring_record(logic [39:0] addr, logic [255:0] data, int first);
    int unsigned seq = data[31:0];
    ring_read_t read;
    if (first < 0 || seq < int'(first)) return 1'b0;
    if (ring_base_addr + 40'((seq & ((32'd1 << ring_size_log2) - 1)) * 32) != addr) return 1'b0;
    if (!records_seen.exists(seq) || records_seen[seq] !== data) return 1'b0;
    read.seq  = seq;
    read.addr = addr;
    read.data = data;
    ring_reads_waiting.push_back(read);
    return 1'b1;
  endfunction

  function automatic void compare_read(host_txn txn);
    if (txn.checked || !txn.expect_in || txn.rdata.size() != int'(txn.len) + 1) return;
    txn.checked = 1'b1;
    for (int beat = 0; beat <= int'(txn.len); beat++) begin
      if (txn.beat_error[beat]) begin
        if (txn.rresp[beat] != RespSlverr)
          tb_error($sformatf(
                   "host read id %0h addr %0h beat %0d: rresp %0d, expected SLVERR",
                   txn.id,
                   txn.addr,
                   beat,
                   txn.rresp[beat]
                   ));
        if (!burst_legal(txn.addr, txn.len, txn.size, txn.burst) && txn.rdata[beat] != '0)
          tb_error($sformatf(
                   "host read id %0h addr %0h beat %0d: refused burst returned data",
                   txn.id,
                   txn.addr,
                   beat
                   ));
      end else begin
        logic [511:0] mask;
        if (txn.rresp[beat] != RespOkay)
          tb_error($sformatf(
                   "host read id %0h addr %0h beat %0d: rresp %0d, expected OKAY",
                   txn.id,
                   txn.addr,
                   beat,
                   txn.rresp[beat]
                   ));
        for (int i = 0; i < 64; i++) mask[i*8+:8] = {8{txn.expected_known[beat][i]}};

        // a ring slot returns its old record or a newer one of its own, whole
        if (txn.ring_first[2*beat] >= 0 || txn.ring_first[2*beat+1] >= 0) begin
          logic [511:0] alt_mask;
          for (int i = 0; i < 64; i++) alt_mask[i*8+:8] = {8{txn.alternative_known[beat][i]}};
          for (int half = 0; half < 2; half++) begin
            logic [39:0] half_addr = txn.addr + 40'(beat * 64 + half * 32);
            logic [255:0] data = txn.rdata[beat][half*256+:256];
            int first = txn.ring_first[2*beat+half];
            bit old_match = (data & mask[half*256+:256]) ===
                (txn.expected[beat][half*256+:256] & mask[half*256+:256]);
            bit new_match = txn.has_alternative[beat] && (data & alt_mask[half*256+:256]) ===
                (txn.alternative[beat][half*256+:256] & alt_mask[half*256+:256]);
            bit later_match = !old_match && !new_match && later_ring_record(half_addr, data, first);
            if (txn.has_alternative[beat]) ring_halves_checked++;
            if (!old_match && new_match) ring_halves_new++;
            if (later_match) begin
              ring_halves_later++;
              if (ring_halves_later <= 4)
                $display(
                    "%0d: host read id %0h addr %0h accepted at %0d took record %0d written at %0d, first allowed %0d",
                    cycle, txn.id, half_addr, txn.accept_cycle, data[31:0],
                    records_seen_cycle[data[31:0]], first);
            end
            if (!old_match && !new_match && !later_match)
              tb_error($sformatf(
                       "host read id %0h addr %0h: ring slot %h, expected old %h, new %h or a later record from %0d",
                       txn.id,
                       half_addr,
                       data,
                       txn.expected[beat][half*256+:256],
                       txn.alternative[beat][half*256+:256],
                       first
                       ));
          end
          continue;
        end
        if ((txn.rdata[beat] & mask) !== (txn.expected[beat] & mask))
          tb_error($sformatf(
                   "host read id %0h addr %0h beat %0d: data %h, expected %h",
                   txn.id,
                   txn.addr + 40'(beat * 64),
                   beat,
                   txn.rdata[beat],
                   txn.expected[beat]
                   ));
      end
    end
  endfunction

  // expected pslverr of a write: 0 no, 1 yes, 2 either (a write to a read-only register)
  function automatic int apb_write_error(int unsigned addr, logic [31:0] data, logic [3:0] strb);
    if (strb != 4'hF || addr[1:0] != 0) return 1;
    if (addr == RegRingSize) return int'(data > 16);
    if (addr == RegControl || addr == RegCtxEnable || addr == RegRingBase ||
        addr == RegRingConsumer || addr == RegIrqStatus || addr == RegIrqEnable)
      return 0;
    if (addr >= RegRegions && addr < RegRegions + NumRegions * 16) return 0;
    if (addr == RegId || addr == RegBuild || addr == RegStatus || addr == RegRingProducer ||
        (addr >= RegCounters && addr < RegCountersEnd + 8))
      return 2;
    return 1;
  endfunction

  function automatic void apply_arrivals();
    if (ring_reads_waiting.size() > 0) compare_ring_waiting();
    while (arrivals.size() > 0) begin
      tb_event head = arrivals[0];
      if (head.kind == EventHost) begin
        host_txn txn = head.txn;
        if (txn.kind == KindDescriptor) begin
          bit accepted;
          int status;
          if (!txn.response_in) return;
          accepted = txn.bresp == RespOkay;
          if (!accepted && !txn.refusal_allowed)
            tb_error($sformatf("descriptor refused while the queue cannot be full"));
          status = mpim_model_descriptor(txn.wdata[0], int'(accepted));
          txn.status = status;
          if (accepted && status >= 0) status_counts[status[3:0]]++;
          descriptors_pending--;
        end else if (txn.kind == KindWrite && txn.legal) begin
          for (int beat = 0; beat <= int'(txn.len); beat++)
          mpim_model_host_write(txn.addr + 40'(beat * 64), txn.wdata[beat], txn.wstrb[beat]);
        end else if (txn.kind == KindRead && txn.legal) begin
          for (int beat = 0; beat <= int'(txn.len); beat++) begin
            logic [511:0] data;
            logic [63:0] known;
            int answer = mpim_model_host_read_expect(txn.addr + 40'(beat * 64), data, known);
            txn.expected.push_back(data);
            txn.expected_known.push_back(known);
            txn.has_alternative.push_back(
                mpim_model_host_read_alternative(txn.addr + 40'(beat * 64), data, known) != 0);
            txn.alternative.push_back(data);
            txn.alternative_known.push_back(known);
            for (int half = 0; half < 2; half++)
            txn.ring_first.push_back(mpim_model_ring_slot_first(txn.addr + 40'(beat * 64 + half * 32)
                                     ));
            txn.beat_error[beat] = answer == 2;
          end
          txn.expect_in = 1'b1;
          compare_read(txn);
        end
      end else if (head.kind == EventApbWrite) begin
        mpim_model_apb_write(int'(head.apb_addr), int'(head.apb_data));
      end else begin
        int expected_data;
        int code = mpim_model_apb_read_expect(int'(head.apb_addr), expected_data);
        if (code == 1 && (head.apb_error || head.apb_data != expected_data))
          tb_error($sformatf(
                   "apb read %03h: %08h err %0d, expected %08h",
                   head.apb_addr,
                   head.apb_data,
                   head.apb_error,
                   expected_data
                   ));
        if (code == 2 && !head.apb_error)
          tb_error($sformatf("apb read %03h: no PSLVERR", head.apb_addr));
      end
      void'(arrivals.pop_front());
    end
  endfunction

  // descriptor fields
  function automatic logic [511:0] make_descriptor(
      logic [7:0] opcode, logic [3:0] elem_type, logic [39:0] length, logic [63:0] src_a,
      logic [63:0] src_b, logic [63:0] dst, logic [63:0] scalar = 0, logic [2:0] cond = 0,
      bit b_scalar = 0, logic [3:0] ctx = 0, logic [15:0] sw_tag = 0);
    logic [511:0] desc = '0;
    desc[7:0] = opcode;
    desc[11:8] = elem_type;
    desc[14:12] = cond;
    desc[15] = b_scalar;
    desc[19:16] = ctx;
    desc[47:32] = sw_tag;
    desc[95:64] = length[31:0];
    desc[191:128] = src_a;
    desc[255:192] = src_b;
    desc[319:256] = dst;
    desc[383:320] = scalar;
    return desc;
  endfunction

  function automatic int unsigned type_bytes(logic [3:0] elem_type);
    return (elem_type == TypeI32 || elem_type == TypeU32 || elem_type == TypeF32) ? 4 : 8;
  endfunction

  function automatic void reset_state();
    arrivals.delete();
    apb_arrivals.delete();
    // a record whose descriptor the reset abandoned never reaches the model
    ring_reads_waiting.delete();
    records_seen.delete();
    records_seen_cycle.delete();
    records_acknowledged = 0;
    foreach (records_acknowledged_history[i]) records_acknowledged_history[i] = 0;
    descriptors_pending = 0;
    descriptors_sent = 0;
    descriptors_refused = 0;
    foreach (vault_reads_outstanding[i]) begin
      vault_reads_outstanding[i] = 0;
      vault_engine_reads_outstanding[i] = 0;
    end
  endfunction

endpackage
