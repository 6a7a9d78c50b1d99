package mpim_pkg;

  // sizes
  localparam int unsigned AddrW = 40;
  localparam int unsigned SectorBytes = 256;
  localparam int unsigned SectorOffW = 8;
  localparam int unsigned SectorAddrW = AddrW - SectorOffW;
  localparam int unsigned MaxLenBytes = 16384;
  localparam int unsigned LenW = 15;
  localparam int unsigned MaxSectors = MaxLenBytes / SectorBytes;
  localparam int unsigned SectorIdxW = 6;
  localparam int unsigned SectorCntW = 7;

  localparam int unsigned VaultDataW = 256;
  localparam int unsigned VaultStrbW = VaultDataW / 8;
  localparam int unsigned VaultIdW = 6;
  localparam int unsigned BeatsPerSector = SectorBytes / (VaultDataW / 8);
  localparam int unsigned BeatIdxW = 3;
  localparam int unsigned VaultReadTags = 32;

  localparam int unsigned HostDataW = 512;
  localparam int unsigned HostStrbW = HostDataW / 8;
  localparam int unsigned HostIdW = 8;

  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescW = DescBytes * 8;
  localparam int unsigned RecordBytes = 32;
  localparam int unsigned RecordW = RecordBytes * 8;

  localparam int unsigned CtxW = 4;
  localparam int unsigned NumCtx = 1 << CtxW;
  localparam int unsigned NumRegions = 64;
  localparam int unsigned RegionIdxW = 6;
  localparam int unsigned SwTagW = 16;
  localparam int unsigned SeqW = 32;

  // defaults of the top-level parameters
  localparam int unsigned DefNumPorts = 32;
  localparam int unsigned DefQueueDepth = 32;
  localparam int unsigned DefSlotsPerBank = 32;
  localparam int unsigned DefEngineReadTags = 15;
  localparam int unsigned DefSlotReserve = 6;
  localparam int unsigned DefHostReturnGranules = 256;
  localparam logic [AddrW-1:0] DefApertureBase = 40'hFF_FFFF_F000;

  localparam logic [31:0] BlockId = 32'h4D50_494D;
  localparam logic [7:0] BlockVersion = 8'h01;

  // axi encodings
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [2:0] HostAxiSize = 3'd6;
  localparam logic [2:0] VaultAxiSize = 3'd5;

  // vault-side ids
  localparam logic VaultIdEngine = 1'b0;
  localparam logic VaultIdHost = 1'b1;
  localparam logic [VaultIdW-1:0] VaultAwIdEngine = 6'h00;
  localparam logic [VaultIdW-1:0] VaultAwIdRecord = 6'h01;

  // widths of internal indices, sized for the largest build
  localparam int unsigned PortIdxW = 5;
  localparam int unsigned CmdIdxW = 5;
  localparam int unsigned CmdPtrW = CmdIdxW + 1;
  localparam int unsigned SlotIdxW = 5;
  localparam int unsigned RoundW = 4;
  localparam int unsigned EngineTagW = 5;
  localparam int unsigned HostPieceW = 8;
  localparam int unsigned RecordTagW = 5;
  localparam int unsigned NumLaneSlices = BeatsPerSector;
  localparam int unsigned LookupLatency = 2;
  localparam int unsigned BufReadLatency = 4;
  // from a lane read request to its data at the slice, through the request register
  localparam int unsigned LaneReadLatency = BufReadLatency + 1;
  localparam int unsigned TagLimitW = 6;

  typedef logic [PortIdxW-1:0] port_idx_t;
  typedef logic [CmdIdxW-1:0] cmd_idx_t;
  typedef logic [CmdPtrW-1:0] cmd_ptr_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;
  typedef logic [RoundW-1:0] round_t;
  typedef logic [EngineTagW-1:0] engine_tag_t;
  typedef logic [HostPieceW-1:0] host_piece_t;
  typedef logic [RecordTagW-1:0] record_tag_t;
  typedef logic [TagLimitW-1:0] tag_limit_t;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [SectorAddrW-1:0] sector_addr_t;
  typedef logic [VaultDataW-1:0] beat_data_t;
  typedef logic [VaultStrbW-1:0] beat_strb_t;
  typedef logic [BeatIdxW-1:0] beat_idx_t;
  typedef logic [SectorIdxW-1:0] sector_idx_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [RecordW-1:0] record_data_t;

  // opcodes
  typedef enum logic [7:0] {
    OpCopy = 8'h01,
    OpFill = 8'h02,
    OpAdd = 8'h10,
    OpSub = 8'h11,
    OpMin = 8'h12,
    OpMax = 8'h13,
    OpAnd = 8'h14,
    OpOr = 8'h15,
    OpXor = 8'h16,
    OpSll = 8'h17,
    OpSrl = 8'h18,
    OpSra = 8'h19,
    OpCmpSel = 8'h1A,
    OpFAdd = 8'h20,
    OpFSub = 8'h21,
    OpFMul = 8'h22,
    OpFma = 8'h23
  } opcode_e;

  // element types
  typedef enum logic [3:0] {
    TypeI32 = 4'h0,
    TypeU32 = 4'h1,
    TypeI64 = 4'h2,
    TypeU64 = 4'h3,
    TypeF32 = 4'h4,
    TypeF64 = 4'h5
  } etype_e;

  // compare conditions of CMPSEL
  typedef enum logic [2:0] {
    CondEq = 3'd0,
    CondNe = 3'd1,
    CondLt = 3'd2,
    CondLe = 3'd3,
    CondGt = 3'd4,
    CondGe = 3'd5
  } cond_e;

  // record statuses, bit 3 marks a fault
  typedef enum logic [3:0] {
    StatusOk = 4'h0,
    StatusWriteError = 4'h1,
    StatusCancelled = 4'h2,
    StatusContextDisabled = 4'h3,
    StatusInvalid = 4'h8,
    StatusUnsupported = 4'h9,
    StatusRegionFault = 4'hA,
    StatusReadError = 4'hB
  } status_e;

  typedef enum logic [1:0] {
    OperandA = 2'd0,
    OperandB = 2'd1,
    OperandD = 2'd2,
    OperandNone = 2'd3
  } operand_e;

  // sticky flags, invalid in the top bit
  typedef struct packed {
    logic invalid;
    logic overflow;
    logic underflow;
    logic inexact;
  } fp_flags_t;

  // descriptor as written to the aperture, bit 0 is bit 0 of byte 0
  typedef struct packed {
    logic [127:0] reserved_511_384;
    logic [63:0] scalar;
    logic [63:0] dst_addr;
    logic [63:0] src_b_addr;
    logic [63:0] src_a_addr;
    logic [31:0] reserved_127_96;
    logic [31:0] length;
    logic [15:0] reserved_63_48;
    logic [SwTagW-1:0] sw_tag;
    logic [11:0] reserved_31_20;
    ctx_t ctx;
    logic b_scalar;
    cond_e cond;
    etype_e etype;
    opcode_e opcode;
  } descriptor_t;

  // completion record as written to the ring
  typedef struct packed {
    logic [127:0] reserved_255_128;
    logic [23:0] reserved_127_104;
    addr_t fault_addr;
    logic [1:0] reserved_63_62;
    operand_e fault_operand;
    fp_flags_t flags;
    status_e status;
    ctx_t ctx;
    logic [SwTagW-1:0] sw_tag;
    logic [SeqW-1:0] seq;
  } record_t;

  // region table entry as held in the registers
  typedef struct packed {
    logic valid;
    logic read;
    logic write;
    logic [NumCtx-1:0] ctx_mask;
    sector_addr_t base;
    sector_addr_t limit;
  } region_t;

  // decoded command as the sequencer publishes it to the other units
  typedef struct packed {
    logic run;
    opcode_e opcode;
    etype_e etype;
    cond_e cond;
    logic b_scalar;
    ctx_t ctx;
    len_t len;
    logic [SectorCntW-1:0] num_sectors;
    logic [SectorOffW:0] last_bytes;
    sector_addr_t src_a;
    sector_addr_t src_b;
    sector_addr_t dst;
    logic [63:0] scalar;
  } cmd_info_t;

  // opbuf slot states
  typedef enum logic [1:0] {
    SlotFree = 2'd0,
    SlotFilling = 2'd1,
    SlotSourceValid = 2'd2,
    SlotResultReady = 2'd3
  } slot_state_e;

  // host axi channels
  typedef struct packed {
    logic [HostIdW-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } host_ax_t;

  typedef struct packed {
    logic [HostDataW-1:0] data;
    logic [HostStrbW-1:0] strb;
    logic last;
  } host_w_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [1:0] resp;
  } host_b_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [HostDataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } host_r_t;

  // vault axi channels
  typedef struct packed {
    logic [VaultIdW-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } vault_ax_t;

  typedef struct packed {
    beat_data_t data;
    beat_strb_t strb;
    logic last;
  } vault_w_t;

  typedef struct packed {
    logic [VaultIdW-1:0] id;
    logic [1:0] resp;
  } vault_b_t;

  typedef struct packed {
    logic [VaultIdW-1:0] id;
    beat_data_t data;
    logic [1:0] resp;
    logic last;
  } vault_r_t;

  // host port to vault port, one sector piece
  typedef struct packed {
    host_piece_t piece;
    addr_t addr;
    beat_idx_t len;
  } piece_req_t;

  typedef struct packed {
    host_piece_t piece;
    beat_idx_t beat;
    beat_data_t data;
    logic err;
    logic last;
  } piece_rdata_t;

  typedef struct packed {
    host_piece_t piece;
    logic err;
  } piece_wrsp_t;

  // fetch to vault port
  typedef struct packed {
    engine_tag_t tag;
    sector_addr_t sector;
  } engine_rreq_t;

  typedef struct packed {
    engine_tag_t tag;
    beat_data_t data;
    logic err;
    logic last;
  } engine_rdata_t;

  // sequencer to vault port, one completion record
  typedef struct packed {
    record_tag_t tag;
    addr_t addr;
    record_data_t data;
  } record_req_t;

  typedef struct packed {
    record_tag_t tag;
    logic err;
  } record_rsp_t;

  // fetch to opbuf
  typedef struct packed {
    cmd_idx_t cmd;
    operand_e operand;
    round_t round;
    logic use_reserve;
    logic ready_on_fill;
  } slot_alloc_t;

  typedef struct packed {
    slot_idx_t slot;
    beat_idx_t beat;
    beat_data_t data;
    logic last;
  } slot_fill_t;

  // link of a reader's map entry to its producer's result slot. A lane operation's source a
  // also takes a fresh slot for its result (result set).
  typedef struct packed {
    cmd_idx_t cmd;
    operand_e operand;
    round_t round;
    cmd_idx_t producer;
    operand_e producer_operand;
    round_t producer_round;
    logic result;
  } slot_link_t;

  // sole producer of a source, fixed at accept
  typedef struct packed {
    logic valid;
    cmd_idx_t entry;
    logic [SectorIdxW+1:0] offset;
    logic [SectorCntW-1:0] sectors;
    logic [SectorCntW-1:0] whole;
    logic home;
    logic fill;
  } src_producer_t;

  // lanes and writeback to opbuf
  typedef struct packed {
    port_idx_t bank;
    cmd_idx_t cmd;
    operand_e operand;
    round_t round;
  } slot_lookup_t;

  // read_slot differs from slot for a source linked to a producer, read_ready tells the lanes
  // that read_slot holds the operand, and read_shift that it keeps the operand b beat mapping
  typedef struct packed {
    logic hit;
    slot_idx_t slot;
    slot_state_e state;
    slot_idx_t read_slot;
    logic read_ready;
    logic read_shift;
  } slot_lookup_rsp_t;

  typedef struct packed {
    port_idx_t bank;
    slot_idx_t slot;
    beat_idx_t beat;
    logic release_use;
  } buf_rreq_t;

  typedef struct packed {
    port_idx_t bank;
    slot_idx_t slot;
    beat_idx_t beat;
    beat_data_t data;
  } buf_wreq_t;

  // the lanes read read_slot and write their result to slot
  typedef struct packed {
    port_idx_t bank;
    slot_idx_t slot;
    slot_idx_t read_slot;
    logic read_shift;
  } slot_ref_t;

  // Beat mapping of a lane read's slot, and the map key of the source b use that a read with
  // release_use gives back. A linked source b reads a slot that keeps the operand a mapping.
  typedef struct packed {
    logic shift;
    cmd_idx_t cmd;
    round_t round;
  } lane_read_key_t;

  // read error summary of one queue entry
  typedef struct packed {
    logic err;
    operand_e operand;
    sector_idx_t sector;
  } read_err_t;

  typedef struct packed {
    logic err;
    sector_idx_t sector;
  } write_err_t;

  function automatic logic op_is_fp(opcode_e op);
    return op inside {OpFAdd, OpFSub, OpFMul, OpFma};
  endfunction

  function automatic logic op_is_int(opcode_e op);
    return op inside {OpAdd, OpSub, OpMin, OpMax, OpAnd, OpOr, OpXor, OpSll, OpSrl, OpSra, OpCmpSel};
  endfunction

  function automatic logic op_is_lane(opcode_e op);
    return op_is_int(op) || op_is_fp(op);
  endfunction

  function automatic logic op_reads_a(opcode_e op);
    return op != OpFill;
  endfunction

  function automatic logic op_reads_b_vector(opcode_e op, logic b_scalar);
    return op_is_lane(op) && !b_scalar;
  endfunction

  function automatic logic type_is_wide(etype_e t);
    return t inside {TypeI64, TypeU64, TypeF64};
  endfunction

  function automatic logic type_is_signed(etype_e t);
    return t inside {TypeI32, TypeI64};
  endfunction

endpackage
