// a command of any opcode over the pool, fp only where the build has it
bit fp_issued;

// with fresh_dst, each destination is a new buffer, so no command reads another's result
task automatic random_pool_command(logic [39:0] pool[], int unsigned pool_bytes, bit with_fp,
                                   bit fresh_dst = 1'b0);
  logic [7:0] opcodes[] = '{OpCopy, OpFill, OpAdd, OpSub, OpMin, OpMax, OpXor, OpSra, OpCmpsel,
                            OpFadd, OpFsub, OpFmul, OpFma};
  logic [7:0] opcode = opcodes[$urandom%(with_fp ? opcodes.size() : opcodes.size() - 4)];
  bit fp = opcode >= OpFadd;
  logic [3:0] elem_type = fp ? 4'(TypeF32 + $urandom % 2) : random_type(8, opcode > OpFill);
  int unsigned size = type_bytes(elem_type);
  int unsigned length = size * ($urandom % (pool_bytes / size + 1));
  bit b_scalar = ((opcode >= OpAdd && opcode <= OpSra) || (opcode >= OpFadd && opcode <= OpFmul)) &&
      $urandom % 4 == 0;
  logic [63:0] scalar = fp ? pick_float(elem_type == TypeF64) : random64();
  logic [39:0] dst = fresh_dst ? alloc(length) : pool[$urandom%pool.size()];
  if (fp) fp_issued = 1'b1;
  if (fresh_dst) preload_random(dst, sector_bytes(length));
  issue(make_descriptor(opcode, elem_type, 40'(length), 64'(pool[$urandom%pool.size()]),
                        64'(pool[$urandom%pool.size()]), 64'(dst), scalar, 3'($urandom % 6),
                        b_scalar, 4'($urandom)));
endtask

// host reads and writes that overlap command ranges
task automatic test_random_overlap();
  logic [39:0] pool[] = new[12];
  int unsigned pool_bytes = 4096;
  int unsigned commands = 60 + $urandom % 40;
  vault_latency_min = 1 + $urandom % 60;
  vault_latency_max = vault_latency_min + $urandom % 200;
  vault_stall_pct = $urandom % 30;
  host.stall_pct = $urandom % 30;
  host.gap_max = $urandom % 6;
  setup(4 + $urandom % 6);
  foreach (pool[i]) begin
    pool[i] = alloc(pool_bytes);
    if (FpEnable) preload_floats(pool[i], pool_bytes, i % 2 == 1);
    else preload_random(pool[i], pool_bytes);
  end
  for (int i = 0; i < int'(commands); i++) begin
    random_pool_command(pool, pool_bytes, FpEnable);
    repeat ($urandom % 4) random_host_access(pool[$urandom%pool.size()], pool_bytes, 8);
    if ($urandom % 3 == 0) repeat ($urandom % 200) @(posedge clk_i);
  end
endtask

// every opcode, fp among integer and move commands, sources shared and destinations fresh
task automatic test_random_fp_mix();
  logic [39:0] pool[] = new[16];
  int unsigned pool_bytes = 8192;
  vault_latency_min = 1 + $urandom % 100;
  vault_latency_max = vault_latency_min + $urandom % 150;
  host_disjoint_mode = 1'b1;
  setup();
  foreach (pool[i]) begin
    pool[i] = alloc(pool_bytes);
    preload_floats(pool[i], pool_bytes, i % 2 == 1);
  end
  for (int i = 0; i < 100; i++) begin
    random_pool_command(pool, pool_bytes, 1'b1, 1'b1);
    if (!FpEnable && fp_issued && $urandom % 6 == 0) begin
      clear_fault();
      fp_issued = 1'b0;
    end
    if ($urandom % 4 == 0) random_host_access(HostBase, 16384, 4);
  end
  if (!FpEnable && fp_issued) clear_fault();
endtask

// each fp opcode and type with younger commands behind it
task automatic test_fp_unsupported();
  logic [7:0] opcodes[] = '{OpFadd, OpFsub, OpFmul, OpFma};
  setup();
  foreach (opcodes[i])
    for (int elem_type = TypeF32; elem_type <= TypeF64; elem_type++) begin
      operation(opcodes[i], 4'(elem_type), 256 * (1 + $urandom % 8));
      operation(OpCopy, TypeU32, 1024);
      operation(OpAdd, TypeI32, 512);
      operation(OpFill, TypeU64, 256);
      if (!FpEnable) clear_fault();
      operation(OpXor, TypeU64, 512);
    end
endtask
