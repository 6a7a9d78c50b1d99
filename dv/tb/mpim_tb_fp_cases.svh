// directed FP cases with softfloat results, one command per case
typedef struct {
  string name;
  logic [7:0] opcode;
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] s;
  logic [63:0] result;
  logic [3:0] flags;
  logic [3:0] elem_type;
  int unsigned element;
  logic [39:0] dst;
  logic [15:0] tag;
} fp_case_t;

function automatic void load_fp_cases(string path, logic [3:0] elem_type, ref fp_case_t cases[$]);
  int fd = $fopen(path, "r");
  int loaded = 0;
  string line;
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  while ($fgets(line, fd) > 0) begin
    fp_case_t entry;
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "%s %h %h %h %h %h %h", entry.name, entry.opcode, entry.a, entry.b, entry.s,
                entry.result, entry.flags) != 7) begin
      tb_error($sformatf("%s: unreadable line %s", path, line));
      continue;
    end
    entry.elem_type = elem_type;
    cases.push_back(entry);
    loaded++;
  end
  $fclose(fd);
  if (loaded == 0) tb_error($sformatf("%s holds no case", path));
endfunction

function automatic logic [63:0] get_element(logic [39:0] addr, int unsigned element,
                                            int unsigned bytes);
  int unsigned offset = element * bytes;
  logic [255:0] beat = image_read(addr + 40'(offset & ~31));
  if (bytes == 4) return 64'(beat[(offset%32)*8+:32]);
  return beat[(offset%32)*8+:64];
endfunction

// The case sits at one element, with exact filler operations below it within
// LENGTH and signaling NaNs above it outside LENGTH, so the record's sticky
// flags are those of the case alone.
function automatic fp_case_t prepare_fp_case(fp_case_t entry, int unsigned element,
                                             output logic [511:0] desc);
  bit double = entry.elem_type == TypeF64;
  int unsigned bytes = double ? 8 : 4;
  logic [63:0] one = double ? 64'h3FF0_0000_0000_0000 : 64'h3F80_0000;
  logic [63:0] signaling = double ? 64'h7FF4_0000_0000_0001 : 64'h7FA0_0001;
  logic [63:0] filler_b = entry.opcode == OpFma ? 64'h0 : one;
  logic [63:0] scalar = entry.opcode == OpFma ? entry.s : signaling;
  logic [2047:0] sector_a;
  logic [2047:0] sector_b;
  logic [39:0] src_a = alloc(256);
  logic [39:0] src_b = alloc(256);
  for (int unsigned i = 0; i < 256 / bytes; i++) begin
    logic [63:0] value_a = i < element ? one : signaling;
    logic [63:0] value_b = i < element ? filler_b : signaling;
    if (i == element) begin
      value_a = entry.a;
      value_b = entry.b;
    end
    if (double) begin
      sector_a[i*64+:64] = value_a;
      sector_b[i*64+:64] = value_b;
    end else begin
      sector_a[i*32+:32] = value_a[31:0];
      sector_b[i*32+:32] = value_b[31:0];
    end
  end
  for (int unsigned beat = 0; beat < 8; beat++) begin
    preload(src_a + 40'(32 * beat), sector_a[beat*256+:256]);
    preload(src_b + 40'(32 * beat), sector_b[beat*256+:256]);
  end
  entry.element = element;
  entry.dst = alloc(256);
  preload_random(entry.dst, 256);
  desc = make_descriptor(entry.opcode, entry.elem_type, 40'((element + 1) * bytes), 64'(src_a),
                         64'(src_b), 64'(entry.dst), scalar);
  return entry;
endfunction

task automatic test_fp_cases();
  string folder = "dv/tests/cases";
  fp_case_t cases[$];
  logic [255:0] record_of_tag[logic [15:0]];
  int unsigned checked = 0;
  logic [511:0] desc;
  void'($value$plusargs("FP_CASES=%s", folder));
  load_fp_cases({folder, "/fp_f32.txt"}, TypeF32, cases);
  load_fp_cases({folder, "/fp_f64.txt"}, TypeF64, cases);
  setup();

  // the integer-and-move build refuses every FP opcode
  if (!FpEnable) begin
    for (int i = 0; i < cases.size() && i < 4; i++) begin
      cases[i] = prepare_fp_case(cases[i], 0, desc);
      issue(desc);
      clear_fault();
    end
    return;
  end

  foreach (cases[i]) begin
    cases[i] = prepare_fp_case(cases[i], i % (256 / type_bytes(cases[i].elem_type)), desc);
    cases[i].tag = next_tag;
    issue(desc);
  end
  wait_idle();

  foreach (records_seen[n]) record_of_tag[records_seen[n][47:32]] = records_seen[n];
  foreach (cases[i]) begin
    int unsigned bytes = type_bytes(cases[i].elem_type);
    logic [63:0] actual = get_element(cases[i].dst, cases[i].element, bytes);
    string label = $sformatf(
        "fp case %0d %s op %02h %s a %h b %h s %h",
        i,
        cases[i].name,
        cases[i].opcode,
        bytes == 4 ? "f32" : "f64",
        cases[i].a,
        cases[i].b,
        cases[i].s
    );
    if (actual !== cases[i].result)
      tb_error($sformatf("%s: result %h, softfloat %h", label, actual, cases[i].result));
    if (!record_of_tag.exists(cases[i].tag)) begin
      tb_error($sformatf("%s: no record", label));
      continue;
    end
    if (record_of_tag[cases[i].tag][55:52] != StatusOk)
      tb_error($sformatf("%s: status %h", label, record_of_tag[cases[i].tag][55:52]));
    else if (record_of_tag[cases[i].tag][59:56] != cases[i].flags)
      tb_error($sformatf(
               "%s: flags %h, softfloat %h", label, record_of_tag[cases[i].tag][59:56], cases[i].flags
               ));
    checked++;
  end
  $display("%0d fp cases checked against softfloat", checked);
endtask
