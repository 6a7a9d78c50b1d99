// operand allocation
logic [39:0] next_data = DataBase;
logic [15:0] next_tag;

function automatic logic [39:0] alloc(int unsigned bytes, int unsigned align = 256);
  logic [39:0] addr = (next_data + 40'(align - 1)) & ~40'(align - 1);
  int unsigned sectors = bytes == 0 ? 1 : (bytes + 255) / 256;
  next_data = addr + 40'(sectors * 256) + 40'(256 * ($urandom % 5));
  return addr;
endfunction

function automatic int unsigned sector_bytes(int unsigned bytes);
  return bytes == 0 ? 256 : (bytes + 255) & ~255;
endfunction

function automatic logic [63:0] random64();
  return {$urandom, $urandom};
endfunction

// operands with edge values mixed in
function automatic logic [63:0] pick_element(int unsigned width, logic [63:0] scalar);
  logic [63:0] value;
  case ($urandom % 10)
    0: value = 0;
    1: value = 1;
    2: value = '1;
    3: value = 64'd1 << (width - 1);
    4: value = (64'd1 << (width - 1)) - 1;
    5, 6: value = scalar;
    7: value = scalar + 1;
    8: value = scalar - 1;
    default: value = random64();
  endcase
  return value;
endfunction

function automatic void preload_elements(logic [39:0] addr, int unsigned bytes, int unsigned width,
                                         logic [63:0] scalar);
  for (int unsigned offset = 0; offset < sector_bytes(bytes); offset += 32) begin
    logic [255:0] data;
    for (int i = 0; i < 256 / width; i++) begin
      logic [63:0] value = pick_element(width, scalar);
      if (width == 32) data[i*32+:32] = value[31:0];
      else data[i*64+:64] = value;
    end
    preload(addr + 40'(offset), data);
  end
endfunction

// float operands with specials mixed in
function automatic logic [63:0] pick_float(bit double);
  logic [63:0] value = random64();
  case ($urandom % 12)
    0: value = 0;
    1: value = double ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
    2: value = double ? 64'h7FF0_0000_0000_0000 : 64'h7F80_0000;
    3: value = double ? 64'h7FF8_0000_0000_0001 : 64'h7FC0_0001;
    4: value = double ? 64'h0000_0000_0000_0001 : 64'h0000_0001;
    5: value = double ? 64'h7FEF_FFFF_FFFF_FFFF : 64'h7F7F_FFFF;
    6: value = double ? 64'h0010_0000_0000_0000 : 64'h0080_0000;
    default: begin
      if (double) value[62:52] = 11'h3F0 + 11'($urandom % 32);
      else value[30:23] = 8'h70 + 8'($urandom % 32);
    end
  endcase
  return value;
endfunction

function automatic void preload_floats(logic [39:0] addr, int unsigned bytes, bit double);
  for (int unsigned offset = 0; offset < sector_bytes(bytes); offset += 32) begin
    logic [255:0] data;
    for (int i = 0; i < (double ? 4 : 8); i++) begin
      logic [63:0] value = pick_float(double);
      if (double) data[i*64+:64] = value;
      else data[i*32+:32] = value[31:0];
    end
    preload(addr + 40'(offset), data);
  end
endfunction

// configuration
task automatic set_region(int unsigned index, logic [31:0] base, logic [31:0] limit, bit valid,
                          bit read, bit write, logic [15:0] ctx_mask);
  apb.write(RegRegions + 16 * index, base);
  apb.write(RegRegions + 16 * index + 4, limit);
  apb.write(RegRegions + 16 * index + 8, {ctx_mask, 13'b0, write, read, valid});
endtask

task automatic set_ring(logic [39:0] base, int unsigned size_log2);
  ring_base_addr = base;
  ring_size_log2 = size_log2;
  apb.write(RegRingBase, base[39:8]);
  apb.write(RegRingSize, size_log2);
endtask

task automatic setup(int unsigned ring_log2 = 10, logic [39:0] ring = RingBase);
  apb.write(RegCtxEnable, 32'hFFFF);
  set_region(0, 32'h0, 32'hFFFF_FFFF, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  set_ring(ring, ring_log2);
endtask

// commands
task automatic wait_queue_room();
  while (host.write_queue.size() + descriptors_sent - descriptors_refused >=
           records_acknowledged + QueueDepth - 1)
    @(posedge clk_i);
endtask

task automatic issue(logic [511:0] desc, bit paced = 1'b1);
  desc[47:32] = next_tag++;
  if (paced) wait_queue_room();
  void'(host.descriptor(desc, 12'($urandom)));
endtask

task automatic operation(logic [7:0] opcode, logic [3:0] elem_type, int unsigned length,
                         bit b_scalar = 0, logic [2:0] cond = 0, bit paced = 1'b1,
                         int unsigned align = 256);
  int unsigned width = type_bytes(elem_type) * 8;
  logic [63:0] scalar = pick_element(width, random64());
  logic [39:0] src_a = alloc(length, align);
  logic [39:0] src_b = alloc(length, align);
  logic [39:0] dst = alloc(length, align);
  if (elem_type == TypeF32 || elem_type == TypeF64) begin
    scalar = pick_float(elem_type == TypeF64);
    preload_floats(src_a, length, elem_type == TypeF64);
    preload_floats(src_b, length, elem_type == TypeF64);
  end else begin
    preload_elements(src_a, length, width, scalar);
    preload_elements(src_b, length, width, scalar);
  end
  preload_random(dst, sector_bytes(length));
  issue(make_descriptor(
        opcode,
        elem_type,
        40'(length),
        64'(src_a),
        64'(src_b),
        64'(dst),
        scalar,
        cond,
        b_scalar,
        4'($urandom)
        ), paced);
endtask

function automatic logic [3:0] random_type(int unsigned length, bit integer_only = 1'b0);
  logic [3:0] elem_type;
  do elem_type = 4'($urandom % (integer_only ? 4 : 6)); while (length % type_bytes(elem_type) != 0);
  return elem_type;
endfunction

function automatic int unsigned random_length(int unsigned max_sectors, int unsigned step = 8);
  int unsigned length = 256 * ($urandom % max_sectors) + step * ($urandom % (256 / step));
  return length == 0 ? step : length;
endfunction

task automatic random_integer_operation(int unsigned max_sectors, bit paced = 1'b1);
  logic [7:0] opcodes[] = '{
      OpCopy,
      OpFill,
      OpAdd,
      OpSub,
      OpMin,
      OpMax,
      OpAnd,
      OpOr,
      OpXor,
      OpSll,
      OpSrl,
      OpSra,
      OpCmpsel
  };
  logic [7:0] opcode = opcodes[$urandom%opcodes.size()];
  int unsigned length = random_length(max_sectors);
  bit b_scalar = opcode >= OpAdd && opcode <= OpSra && $urandom % 3 == 0;
  operation(opcode, random_type(length, opcode != OpCopy && opcode != OpFill), length, b_scalar,
            3'($urandom % 6), paced);
endtask

task automatic clear_fault();
  logic [31:0] status;
  wait_host_idle();
  do begin
    repeat (10) @(posedge clk_i);
    apb.read(RegStatus, status);
  end while (!status[0]);
  apb.write(RegControl, 32'h1);
endtask

// host traffic
// with +HOST_DISJOINT, writes go to slots of their own outside the read window,
// so that host accesses never meet one another
bit host_disjoint_mode = $test$plusargs("HOST_DISJOINT");
logic [39:0] host_disjoint_next = HostBase + 40'h10_0000;

function automatic void random_host_access(logic [39:0] base, int unsigned span,
                                           int unsigned max_beats = 16);
  logic [39:0] addr = base + 40'(($urandom % (span / 64)) * 64);
  int unsigned beats = 1 + $urandom % max_beats;
  int unsigned room = (4096 - int'(addr[11:0])) / 64;
  logic [7:0] id = $urandom % 2 ? 8'($urandom % 4) : 8'($urandom);
  bit write = $urandom % 2;
  if (host_disjoint_mode && write) begin
    addr = host_disjoint_next;
    host_disjoint_next += 40'd1024;
    room = 16;
  end
  if (beats > room) beats = room;
  if (write) begin
    logic [511:0] data[$];
    logic [ 63:0] strb[$];
    for (int unsigned beat = 0; beat < beats; beat++) begin
      data.push_back({
                     random64(),
                     random64(),
                     random64(),
                     random64(),
                     random64(),
                     random64(),
                     random64(),
                     random64()
                     });
      strb.push_back($urandom % 4 == 0 ? random64() : '1);
    end
    void'(host.write(addr, data, strb, id));
  end else begin
    void'(host.read(addr, beats, id));
  end
endfunction

function automatic void host_write_beats(logic [39:0] addr, int unsigned beats, logic [7:0] id,
                                         logic [2:0] size = 3'd6, logic [1:0] burst = 2'b01,
                                         bit full = 1'b1);
  logic [511:0] data[$];
  logic [ 63:0] strb[$];
  for (int unsigned beat = 0; beat < beats; beat++) begin
    data.push_back({16{$urandom}});
    strb.push_back(full ? '1 : 64'(random64() & ~64'h1));
  end
  void'(host.write(addr, data, strb, id, size, burst));
endfunction

// tests
task automatic test_host_rw();
  setup();
  preload_random(HostBase, 65536);
  repeat (600) begin
    random_host_access(HostBase, 65536);
    if ($urandom % 4 == 0) repeat ($urandom % 8) @(posedge clk_i);
  end
endtask

// reads and writes that never overlap one another, so no ordering rule applies:
// reads stay in a preloaded window and every write gets a 1 KiB slot of its own
task automatic test_host_disjoint();
  logic [39:0] next_write = HostBase + 40'h10_0000;
  setup();
  preload_random(HostBase, 32768);
  repeat (600) begin
    if ($urandom % 2) begin
      int unsigned beats = 1 + $urandom % 16;
      host_write_beats(next_write, beats, 8'($urandom % 4), 3'd6, 2'b01, $urandom % 4 != 0);
      next_write += 40'd1024;
    end else begin
      logic [39:0] addr = HostBase + 40'(($urandom % 512) * 64);
      int unsigned beats = 1 + $urandom % 16;
      int unsigned room = (4096 - int'(addr[11:0])) / 64;
      if (beats > room) beats = room;
      void'(host.read(addr, beats, 8'($urandom % 4)));
    end
    if ($urandom % 4 == 0) repeat ($urandom % 8) @(posedge clk_i);
  end
endtask

task automatic test_host_illegal();
  setup();
  preload_random(HostBase, 16384);
  for (int round = 0; round < 4; round++) begin
    logic [39:0] addr = HostBase + 40'(4096 * round);
    host_write_beats(addr, 4, 8'h11, 3'd5);
    void'(host.read(addr, 4, 8'h11, 3'd5));
    host_write_beats(addr, 2, 8'h12, 3'd6, 2'b00);
    void'(host.read(addr, 2, 8'h12, 3'd6, 2'b00));
    host_write_beats(addr, 4, 8'h13, 3'd6, 2'b10);
    void'(host.read(addr, 4, 8'h13, 3'd6, 2'b10));
    host_write_beats(addr + 40'h20, 1, 8'h14);
    void'(host.read(addr + 40'h20, 3, 8'h14));
    host_write_beats(addr + 40'd4096 - 40'd128, 4, 8'h15);
    void'(host.read(addr + 40'd4096 - 40'd64, 2, 8'h15));
    random_host_access(addr, 4096);
    random_host_access(addr, 4096);

    // aperture misuse
    void'(host.read(ApertureBase + 40'(64 * round), 1, 8'h21));
    void'(host.read(ApertureBase, 4, 8'h21));
    host_write_beats(ApertureBase + 40'h40, 1, 8'h22, 3'd6, 2'b01, 1'b0);
    host_write_beats(ApertureBase, 2, 8'h23);
    host_write_beats(ApertureBase + 40'h20, 1, 8'h24);
    host_write_beats(ApertureBase, 2, 8'h25, 3'd5);
    repeat (50) @(posedge clk_i);
  end
endtask

task automatic test_copy();
  int unsigned lengths[] = '{256, 512, 4096, 16384, 8192, 32, 4, 8, 1000, 2304, 0, 16376};
  setup();
  foreach (lengths[i]) operation(OpCopy, random_type(lengths[i]), lengths[i]);
  repeat (10) operation(OpCopy, TypeU64, random_length(64));
endtask

task automatic test_fill();
  setup();
  for (int elem_type = 0; elem_type < 6; elem_type++) begin
    operation(OpFill, 4'(elem_type), 256);
    operation(OpFill, 4'(elem_type), 16384);
    operation(OpFill, 4'(elem_type), 8);
    operation(OpFill, 4'(elem_type), random_length(16));
  end
endtask

task automatic test_int_ops();
  logic [7:0] opcodes[] = '{OpAdd, OpSub, OpMin, OpMax, OpAnd, OpOr, OpXor, OpSll, OpSrl, OpSra};
  setup();
  foreach (opcodes[i])
    for (int elem_type = 0; elem_type < 4; elem_type++)
      for (int b_scalar = 0; b_scalar < 2; b_scalar++)
        operation(opcodes[i], 4'(elem_type), random_length(3), b_scalar[0]);
endtask

task automatic test_cmpsel();
  setup();
  for (int cond = 0; cond < 6; cond++)
    for (int elem_type = 0; elem_type < 4; elem_type++)
      operation(OpCmpsel, 4'(elem_type), random_length(3), 1'b0, 3'(cond));
endtask

task automatic test_partial();
  int unsigned lengths[] = '{4, 8, 12, 60, 252, 260, 504, 1028, 4088, 16380, 16376};
  setup();
  foreach (lengths[i]) begin
    operation(OpCopy, random_type(lengths[i]), lengths[i]);
    operation(OpFill, random_type(lengths[i]), lengths[i]);
    operation(OpAdd, random_type(lengths[i], 1'b1), lengths[i]);
    operation(OpXor, random_type(lengths[i], 1'b1), lengths[i], 1'b1);
  end
endtask

task automatic test_zero_length();
  logic [39:0] outside = 40'h00_9000_0000;
  setup();
  set_region(0, DataBase[39:8], DataBase[39:8] + 32'hFFFF, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  operation(OpCopy, TypeU32, 0);
  operation(OpFill, TypeI64, 0);
  operation(OpAdd, TypeI32, 0);
  operation(OpSra, TypeI64, 0, 1'b1);
  operation(OpCmpsel, TypeU32, 0, 1'b0, 3'd2);
  issue(make_descriptor(OpCopy, TypeU32, 0, 64'(outside), 0, 64'(outside + 40'h1000)));
  issue(make_descriptor(OpAdd, TypeU64, 0, 64'(outside), 64'(outside), 64'(outside)));
  operation(OpCopy, TypeU32, 256);
endtask

// each rule once, a cancelled command behind it, then halt clear
task automatic invalid_case(logic [511:0] desc);
  issue(desc);
  operation(OpCopy, TypeU32, 256);
  clear_fault();
endtask

task automatic test_invalid();
  logic [7:0] bad_opcodes[] = '{8'h00, 8'h03, 8'h0F, 8'h1B, 8'h1F, 8'h24, 8'h80, 8'hFF};
  logic [39:0] a = alloc(512);
  logic [39:0] b = alloc(512);
  logic [39:0] d = alloc(512);
  logic [511:0] cases[$];
  setup();
  preload_random(a, 512);
  preload_random(b, 512);
  preload_random(d, 512);
  foreach (bad_opcodes[i])
    cases.push_back(make_descriptor(bad_opcodes[i], TypeU32, 256, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpAdd, TypeF32, 256, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpSra, TypeF64, 256, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpCopy, 4'd6, 256, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpFill, 4'd15, 256, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpFadd, TypeI32, 256, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpFma, TypeU64, 256, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpCmpsel, TypeI32, 256, 64'(a), 64'(b), 64'(d), 0, 3'd6));
  cases.push_back(make_descriptor(OpCmpsel, TypeU64, 256, 64'(a), 64'(b), 64'(d), 0, 3'd7));
  cases.push_back(make_descriptor(OpCopy, TypeU32, 256, 64'(a), 64'(b), 64'(d), 0, 0, 1'b1));
  cases.push_back(make_descriptor(OpFill, TypeU32, 256, 64'(a), 64'(b), 64'(d), 0, 0, 1'b1));
  cases.push_back(make_descriptor(OpCmpsel, TypeI64, 256, 64'(a), 64'(b), 64'(d), 0, 0, 1'b1));
  cases.push_back(make_descriptor(OpFma, TypeF32, 256, 64'(a), 64'(b), 64'(d), 0, 0, 1'b1));
  cases.push_back(make_descriptor(OpCopy, TypeU32, 16388, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpFill, TypeU64, 40'hFFFF_FF00, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpAdd, TypeI64, 12, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpCopy, TypeU32, 6, 64'(a), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpCopy, TypeU32, 256, 64'(a) + 64'h40, 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpAdd, TypeU32, 256, 64'(a), 64'(b) + 64'h1, 64'(d)));
  cases.push_back(make_descriptor(OpFill, TypeU32, 256, 64'(a), 64'(b), 64'(d) + 64'h80));
  cases.push_back(make_descriptor(OpCopy, TypeU32, 256, 64'(a) | (64'd1 << 40), 64'(b), 64'(d)));
  cases.push_back(make_descriptor(OpXor, TypeU32, 256, 64'(a), 64'(b), 64'(d) | (64'd1 << 63)));
  foreach (cases[i]) invalid_case(cases[i]);

  // unused operands are not checked
  issue(make_descriptor(OpCopy, TypeU32, 256, 64'(a), 64'hFFFF_FFFF_FFFF_FFFF, 64'(d)));
  issue(make_descriptor(OpFill, TypeU64, 256, 64'h123, 64'h7, 64'(d), random64()));
  issue(make_descriptor(OpAdd, TypeI32, 256, 64'(a), 64'h5, 64'(d), random64(), 0, 1'b1));
endtask

task automatic test_region_fault();
  logic [31:0] base = DataBase[39:8];
  logic [39:0] sector0 = DataBase;
  next_data = DataBase + 40'h8_0000;
  setup();
  apb.write(RegRegions + 8, 32'h0);
  set_region(1, base, base + 63, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  set_region(2, base + 64, base + 127, 1'b1, 1'b1, 1'b0, 16'hFFFF);
  set_region(3, base + 128, base + 191, 1'b1, 1'b0, 1'b1, 16'hFFFF);
  set_region(4, base + 192, base + 255, 1'b1, 1'b1, 1'b1, 16'h0001);
  set_region(5, base + 256, base + 319, 1'b0, 1'b1, 1'b1, 16'hFFFF);
  set_region(6, base + 320, base + 339, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  set_region(7, base + 330, base + 359, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  set_region(8, base + 360, base + 400, 1'b1, 1'b1, 1'b1, 16'hFFFF);
  set_region(63, base + 1000, base + 1000, 1'b1, 1'b1, 1'b1, 16'h8000);
  preload_random(sector0, 1100 * 256);
  wait_host_idle();

  begin
    logic [63:0] s[int];
    logic [511:0] cases[$];
    for (int i = 0; i < 1100; i++) s[i] = 64'(sector0) + 64'(i * 256);

    cases.push_back(make_descriptor(OpCopy, TypeU32, 256, s[1050], s[0], s[10]));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 2048, s[60], s[0], s[10]));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 512, s[70], s[0], s[80]));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 512, s[130], s[0], s[140]));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 512, s[200], s[0], s[20], 0, 0, 0, 4'd1));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 512, s[260], s[0], s[20]));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 30 * 256, s[325], s[0], s[140]));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 30 * 256, s[335], s[0], s[140]));
    cases.push_back(make_descriptor(OpAdd, TypeU32, 1024, s[0], s[130], s[20]));
    cases.push_back(make_descriptor(OpAdd, TypeU32, 1024, s[0], s[4], s[62]));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 1024, s[0], s[0], s[70]));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 256, s[1000], s[0], s[20], 0, 0, 0, 4'd14));
    cases.push_back(make_descriptor(OpFill, TypeU32, 256, s[0], s[0], s[1000], 0, 0, 0, 4'd14));
    cases.push_back(make_descriptor(OpCmpsel, TypeI32, 4096, s[340], s[0], s[120]));
    foreach (cases[i]) invalid_case(cases[i]);
    cases.delete();

    // granted cases
    cases.push_back(make_descriptor(OpCopy, TypeU32, 512, s[200], s[0], s[210], 0, 0, 0, 4'd0));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 512, s[70], s[0], s[130]));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 20 * 256, s[335], s[0], s[140]));
    cases.push_back(make_descriptor(OpAdd, TypeU32, 512, s[0], s[1050], s[20], 0, 0, 1'b1));
    cases.push_back(make_descriptor(OpFill, TypeU32, 512, s[1050], s[0], s[30], 0, 0, 0));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 256, s[1000], s[0], s[1000], 0, 0, 0, 4'd15));
    cases.push_back(make_descriptor(OpCopy, TypeU32, 0, s[1050], s[1050], s[1060]));
    foreach (cases[i]) issue(cases[i]);
  end
endtask

task automatic test_ctx_disabled();
  setup();
  wait_host_idle();
  apb.write(RegCtxEnable, 32'h00F0);
  repeat (30) random_integer_operation(4);
  issue(make_descriptor(8'h00, TypeU32, 256, 0, 0, 0, 0, 0, 0, 4'd2));
  wait_host_idle();
  apb.write(RegCtxEnable, 32'h0F0F);
  repeat (30) random_integer_operation(4);
  wait_host_idle();
  apb.write(RegCtxEnable, 32'hFFFF);
  repeat (4) random_integer_operation(4);
endtask

task automatic test_cancel();
  logic [39:0] a;
  setup();
  wait_host_idle();
  apb.write(RegControl, 32'h1);
  repeat (4) random_integer_operation(8);
  issue(make_descriptor(8'h77, TypeU32, 256, 0, 0, 0));
  repeat (6) random_integer_operation(8);
  clear_fault();
  repeat (4) random_integer_operation(8);
endtask

// fault taken by a read error, with younger commands behind it
task automatic test_cancel_read_error();
  logic [39:0] a;
  setup();
  wait_host_idle();
  apb.write(RegControl, 32'h1);
  repeat (4) random_integer_operation(8);
  a = alloc(4096);
  preload_random(a, 4096);
  inject_error(a[39:8] + 3, 1'b0);
  issue(make_descriptor(OpCopy, TypeU32, 4096, 64'(a), 0, 64'(alloc(4096))));
  repeat (8) random_integer_operation(8);
  clear_fault();
  repeat (4) random_integer_operation(8);
endtask

// many faults in a row: slots of every faulting command must come back
task automatic test_read_error_repeat();
  setup();
  wait_host_idle();
  for (int round = 0; round < 16; round++) begin
    logic [39:0] a = alloc(16384);
    preload_random(a, 16384);
    inject_error(a[39:8] + 63, 1'b0);
    issue(make_descriptor(OpCopy, TypeU32, 16384, 64'(a), 0, 64'(alloc(16384))));
    clear_fault();
  end
  repeat (4) random_integer_operation(64);
endtask

task automatic test_vault_errors();
  logic [39:0] a = alloc(4096);
  logic [39:0] b = alloc(4096);
  logic [39:0] d = alloc(4096);
  logic [31:0] value;
  setup();
  preload_random(a, 4096);
  preload_random(b, 4096);
  preload_random(d, 4096);
  inject_error(b[39:8] + 2, 1'b0);
  inject_error(a[39:8] + 9, 1'b0);
  inject_error(d[39:8] + 5, 1'b1);
  inject_error(d[39:8] + 7, 1'b1);
  inject_error(RingBase[39:8] + 1, 1'b1);
  inject_error(HostBase[39:8] + 1, 1'b0);
  inject_error(HostBase[39:8] + 2, 1'b1);
  preload_random(HostBase, 1024);
  wait_host_idle();
  apb.write(RegIrqEnable, 32'hF);

  // write errors do not halt
  issue(make_descriptor(OpCopy, TypeU32, 4096, 64'(a), 0, 64'(d)));
  repeat (12) random_integer_operation(4);

  // read error, A before B
  issue(make_descriptor(OpAdd, TypeU32, 4096, 64'(a), 64'(b), 64'(alloc(4096))));
  repeat (3) random_integer_operation(4);
  clear_fault();
  issue(make_descriptor(OpSub, TypeU32, 1024, 64'(a), 64'(b), 64'(alloc(1024))));
  clear_fault();

  // host pieces on error sectors
  void'(host.read(HostBase + 40'h100, 4, 8'h3));
  void'(host.read(HostBase, 8, 8'h3));
  host_write_beats(HostBase + 40'h200, 4, 8'h4);
  host_write_beats(HostBase + 40'h180, 4, 8'h4);
  repeat (4) random_integer_operation(4);
  wait_idle();
  apb.read(RegIrqStatus, value);
  if (irq_o !== 1'b1) tb_error("irq_o low with IRQ_STATUS bits enabled");
  apb.write(RegIrqStatus, 32'hF);
  apb.read(RegIrqStatus, value);
  for (int unsigned offset = RegCounters; offset <= RegCountersEnd; offset += 8) begin
    apb.read(offset, value);
    apb.read(offset + 4, value);
  end
endtask

task automatic test_queue_full();
  vault_latency_min = 300;
  vault_latency_max = 500;
  setup();
  wait_host_idle();
  repeat (80) random_integer_operation(16, 1'b0);
  repeat (40) random_integer_operation(2, 1'b0);
  wait_host_idle();
  $display("%0d descriptors refused", descriptors_refused);
endtask

task automatic test_ring_full();
  logic [31:0] producer;
  // a paced issue waits for queue room, which a full ring holds back past QueueDepth + 3
  consumer_enable = 1'b0;
  setup(2);
  wait_host_idle();
  repeat (QueueDepth + 3 < 20 ? QueueDepth + 3 : 20) begin
    operation(OpCopy, TypeU32, random_length(4));
    wait_host_idle();
  end
  repeat (4000) @(posedge clk_i);
  apb.read(RegRingProducer, producer);
  if (producer > 4) tb_error($sformatf("RING_PRODUCER %0d past a ring of 4", producer));

  // the full ring holds its old records while newer ones wait
  for (int i = 0; i < 8; i++) begin
    read_ring_slots(RingBase, 2);
    repeat (30) @(posedge clk_i);
  end
  wait_host_idle();

  // queued commands execute while the ring is full
  wait_host_idle();
  check_image();
  consumer_period = 50;
  consumer_enable = 1'b1;
  repeat (20) begin
    operation(OpFill, TypeU32, random_length(4));
    read_ring_slots(RingBase, 2);
  end
  wait_host_idle();
  require_ring_reads(16);

  // records waited for ring room, so RING_WAIT counted
  begin
    longint unsigned ring_wait;
    read_counter('h070, ring_wait);
    if (ring_wait == 0) tb_error("RING_WAIT is zero after records waited for a full ring");
  end
endtask

task automatic test_aligned_8k();
  setup();
  repeat (24) operation(OpAdd, TypeI32, 16384, 1'b0, 3'd0, 1'b1, 8192);
  repeat (8) operation(OpCopy, TypeU64, 8192, 1'b0, 3'd0, 1'b1, 8192);
endtask

task automatic test_stream();
  setup();
  repeat (96) random_integer_operation(64);
endtask

task automatic test_copy_ring();
  logic [39:0] ring = alloc(256 * 8) + 40'(256 * 3);
  bit copies_done = 1'b0;
  consumer_period = 40;
  setup(3, ring);
  fork
    begin
      repeat (40) operation(OpCopy, TypeU32, 16384);
      copies_done = 1'b1;
    end
    while (!copies_done) begin
      repeat (20 + $urandom % 20) @(posedge clk_i);
      read_ring_slots(ring, 3);
    end
  join
  wait_host_idle();
  require_ring_reads(20);
endtask

task automatic test_random_mix();
  int unsigned commands = 40 + $urandom % 40;
  vault_latency_min = 1 + $urandom % 60;
  vault_latency_max = vault_latency_min + $urandom % 200;
  vault_stall_pct = $urandom % 30;
  host.stall_pct = $urandom % 30;
  setup(4 + $urandom % 8);
  preload_random(HostBase, 32768);
  for (int i = 0; i < commands; i++) begin
    random_integer_operation(1 + $urandom % 64);
    repeat ($urandom % 4) random_host_access(HostBase, 32768);
    if ($urandom % 25 == 0) begin
      issue(make_descriptor(OpAdd, TypeF32, 256, 0, 0, 0));
      repeat ($urandom % 4) random_integer_operation(4);
      clear_fault();
    end
    if ($urandom % 10 == 0) begin
      logic [31:0] value;
      apb.read(RegId, value);
      apb.read(RegBuild, value);
      apb.read(RegCtxEnable, value);
    end
  end
endtask

task automatic test_fp_ops();
  logic [7:0] opcodes[] = '{OpFadd, OpFsub, OpFmul, OpFma};
  setup();
  foreach (opcodes[i])
    for (int elem_type = TypeF32; elem_type <= TypeF64; elem_type++)
      for (int b_scalar = 0; b_scalar < 2; b_scalar++) begin
        if (opcodes[i] == OpFma && b_scalar) continue;
        operation(opcodes[i], 4'(elem_type), random_length(4), b_scalar[0]);
        if (!FpEnable) clear_fault();
      end
endtask

task automatic test_apb_regs();
  int unsigned reads[] = '{
      RegId,
      RegBuild,
      RegStatus,
      RegControl,
      RegCtxEnable,
      RegRingBase,
      RegRingSize,
      RegRingProducer,
      RegRingConsumer,
      RegIrqStatus,
      RegIrqEnable,
      'h014,
      'h018,
      'h01C,
      'h038,
      'h03C,
      'h0B0,
      'h100,
      'h3FC,
      'h40C,
      'h7F0,
      'h7FC,
      'h800,
      'hFFC
  };
  logic [31:0] value;
  bit error;
  foreach (reads[i]) apb.read(reads[i], value);
  for (int unsigned offset = RegCounters; offset <= RegCountersEnd + 4; offset += 4)
    apb.read(offset, value);
  apb.write(RegCtxEnable, 32'h1234, 4'h3);
  apb.write(RegRingSize, 17);
  apb.write('h014, 32'h1);
  apb.write('h0B0, 32'h1);
  apb.write('h800, 32'h1);
  apb.read_error('h002, value, error);
  if (!error) tb_error("unaligned apb read without PSLVERR");
  apb.write(RegRingSize, 16);
  apb.write(RegCtxEnable, 32'hFFFF_A5A5);
  apb.write(RegRingBase, 32'hFFFF_FFFF);
  apb.write(RegIrqEnable, 32'hFFFF_FFFF);
  for (int index = 0; index < NumRegions; index += 9)
    set_region(index, $urandom, $urandom, 1'($urandom), 1'($urandom), 1'($urandom), 16'($urandom));
  apb.write(RegRegions + 16 * 5 + 12, 32'hFFFF_FFFF);
  foreach (reads[i]) apb.read(reads[i], value);
  for (int index = 0; index < NumRegions; index += 9)
    for (int word = 0; word < 4; word++) apb.read(RegRegions + 16 * index + 4 * word, value);
  apb.read(RegRegions + 16 * 5 + 12, value);
  if (irq_o !== 1'b0) tb_error("irq_o high with IRQ_STATUS clear");

  // a completion raises the interrupt
  setup();
  apb.write(RegIrqEnable, 32'h1);
  operation(OpCopy, TypeU32, 256);
  wait_idle();
  apb.read(RegIrqStatus, value);
  if (irq_o !== (value[0] === 1'b1)) tb_error("irq_o does not follow IRQ_STATUS.COMPLETION");
  apb.write(RegIrqStatus, 32'h1);
  apb.read(RegIrqStatus, value);
  apb.write(RegControl, 32'h2);
  for (int unsigned offset = RegCounters; offset <= RegCountersEnd + 4; offset += 4)
    apb.read(offset, value);
endtask

`include "mpim_tb_tests_corner.svh"
`include "mpim_tb_tests_review.svh"
`include "mpim_tb_tests_targets.svh"
`include "mpim_tb_tests_order.svh"
`include "mpim_tb_tests_random.svh"
`include "mpim_tb_tests_regs.svh"
`include "mpim_tb_tests_hold.svh"
`include "mpim_tb_tests_host.svh"
`include "mpim_tb_tests_mutants.svh"

// one process per test, which keeps each coroutine small enough to compile quickly
bit test_started;
bit test_done;
bit test_found;

`define MPIM_TB_TEST(name) \
  initial begin \
    wait (test_started); \
    if (test_name == `"name`") begin \
      test_found = 1'b1; \
      test_``name(); \
      test_done = 1'b1; \
    end \
  end

`MPIM_TB_TEST(host_rw)
`MPIM_TB_TEST(host_disjoint)
`MPIM_TB_TEST(host_illegal)
`MPIM_TB_TEST(copy)
`MPIM_TB_TEST(fill)
`MPIM_TB_TEST(int_ops)
`MPIM_TB_TEST(cmpsel)
`MPIM_TB_TEST(partial)
`MPIM_TB_TEST(zero_length)
`MPIM_TB_TEST(invalid)
`MPIM_TB_TEST(region_fault)
`MPIM_TB_TEST(ctx_disabled)
`MPIM_TB_TEST(cancel)
`MPIM_TB_TEST(cancel_read_error)
`MPIM_TB_TEST(vault_errors)
`MPIM_TB_TEST(read_error_repeat)
`MPIM_TB_TEST(queue_full)
`MPIM_TB_TEST(ring_full)
`MPIM_TB_TEST(aligned_8k)
`MPIM_TB_TEST(stream)
`MPIM_TB_TEST(copy_ring)
`MPIM_TB_TEST(reset_traffic)
`MPIM_TB_TEST(host_long_read)
`MPIM_TB_TEST(random_mix)
`MPIM_TB_TEST(fp_ops)
`MPIM_TB_TEST(apb_regs)
`MPIM_TB_TEST(fp_cases)
`MPIM_TB_TEST(overlap_offset)
`MPIM_TB_TEST(error_after_forward)
`MPIM_TB_TEST(write_before_fetch)
`MPIM_TB_TEST(starved_oldest)
`MPIM_TB_TEST(lower_read_tags)
`MPIM_TB_TEST(dependent_chains)
`MPIM_TB_TEST(link_held_producer)
`MPIM_TB_TEST(partial_producer)
`MPIM_TB_TEST(stale_column)
`MPIM_TB_TEST(forward_after_complete)
`MPIM_TB_TEST(ring_fault_hold)
`MPIM_TB_TEST(accept_fault_writer)
`MPIM_TB_TEST(fault_latency_seeds)
`MPIM_TB_TEST(fill_under_copy)
`MPIM_TB_TEST(host_write_between)
`MPIM_TB_TEST(cancelled_read_error)
`MPIM_TB_TEST(same_sector_writes)
`MPIM_TB_TEST(target_lanes)
`MPIM_TB_TEST(target_copy)
`MPIM_TB_TEST(target_host_latency)
`MPIM_TB_TEST(target_host_share)
`MPIM_TB_TEST(passthrough)
`MPIM_TB_TEST(wgap)
`MPIM_TB_TEST(random_overlap)
`MPIM_TB_TEST(random_fp_mix)
`MPIM_TB_TEST(fp_unsupported)
`MPIM_TB_TEST(irq_status)
`MPIM_TB_TEST(host_write_share)
`MPIM_TB_TEST(first_read_latency)
`MPIM_TB_TEST(forward_hold)
`MPIM_TB_TEST(forward_error)
`MPIM_TB_TEST(host_wait_disjoint)
`MPIM_TB_TEST(host_latency_phases)
`MPIM_TB_TEST(target_host_share_ports)
`MPIM_TB_TEST(host_hold_pieces)
`MPIM_TB_TEST(host_multi_id)
`MPIM_TB_TEST(counters_after_reset)

`include "mpim_tb_tests_hostread.svh"
`MPIM_TB_TEST(host_return_laps)
`MPIM_TB_TEST(host_error_read_order)
`MPIM_TB_TEST(host_waiting_reads)

`include "mpim_tb_tests_hostret.svh"
`MPIM_TB_TEST(host_burst_cut_through)
`MPIM_TB_TEST(host_return_reverse)
`MPIM_TB_TEST(host_return_wrap)
`MPIM_TB_TEST(host_idle_latency)

`include "mpim_tb_tests_interleave.svh"
`MPIM_TB_TEST(host_return_interleave)

`include "mpim_tb_tests_share.svh"
`MPIM_TB_TEST(host_return_share)

task automatic run_test();
  string reason;
  if (size_assumed(test_name, reason)) begin
    tb_error(reason);
    return;
  end
  test_started = 1'b1;
  @(posedge clk_i);
  if (!test_found) tb_error($sformatf("unknown test %s", test_name));
  else wait (test_done);
endtask

`include "mpim_tb_tests_link.svh"
`include "mpim_tb_tests_lanelink.svh"
`include "mpim_tb_tests_xlink.svh"

`include "mpim_tb_tests_accept.svh"
`include "mpim_tb_tests_records.svh"
`MPIM_TB_TEST(accept_halt_clear)
`MPIM_TB_TEST(accept_enable)
`MPIM_TB_TEST(accept_region)
`MPIM_TB_TEST(accept_busy)
`MPIM_TB_TEST(record_write_errors)
`MPIM_TB_TEST(record_fp_flags)
`MPIM_TB_TEST(ring_full_hold)
`MPIM_TB_TEST(ctx_disabled_overlap)
`MPIM_TB_TEST(cancel_then_write)

`include "mpim_tb_tests_descorder.svh"
