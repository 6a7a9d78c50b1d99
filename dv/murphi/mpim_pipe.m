-- fetch, operand buffer, lanes and writeback, one rule per clock cycle
-- values are versions: the number of the arrival that wrote a sector

const
  -- arrivals: 0 any command, 1 to 7 the commands of scripted()
  Script: 0;

  NumPorts: 2;
  NumSlots: 3 - (Script = 6 ? 1 : 0) + (Script = 7 ? 1 : 0);
  Reserve: 1;
  QueueDepth: 3 + (Script = 1 ? 1 : 0) + (Script = 6 ? 2 : 0);
  -- reads of this command return an error response (script 7 only)
  ErrorCmd: (Script = 7 ? 2 : 0);
  NumCmds: 3 + (Script = 1 ? 1 : 0) + (Script = 6 ? 2 : 0);
  NumSectors: 4;
  MaxLen: 2;
  LaneMaxLen: 1;
  NumTags: 1;
  WriteDepth: 1;

  -- link cap: 0 none, 1 more free slots than the reserve plus the linked
  -- slots, 2 at most NumSlots - Reserve slots held for commands younger than
  -- the oldest one still allocating, 3 more free slots than the reserve
  CapRule: 3;

  -- producer at accept: 0 the only overlapping older command that is not
  -- data-complete, 1 the only overlapping older command still queued, and
  -- only while it is not data-complete
  ProducerRule: 1;

  -- links of lane operations: 0 none, only source A of a COPY links,
  -- 1 sources A and B of a lane operation link too
  LaneLinks: 1;

  -- fresh result slot of a linked source A: 0 never takes the reserve,
  -- 1 takes it when its command is the oldest one still allocating, 2 always
  FreshRule: 1;

  -- fresh result slot requested: 0 right after the link of A, 1 after the
  -- visit of B at the same index
  FreshOrder: 0;

  -- bank of the fresh result slot: 0 source A's bank, which is the walker's
  -- own, 1 the destination's bank
  FreshBank: 0;

  -- a link is refused when in the same cycle: 0 a writeback read ends a use
  -- of its slot, 1 a writeback read or the lanes end a use of its slot
  RefuseRule: 1;

  -- a linked source is read by the lanes: 0 once its slot holds data,
  -- 1 once its slot is result-ready
  ReadyRule: 1;

  -- bank of a linked slot: 0 the reader's own bank only, 1 any bank
  LinkBank: 1;

  -- the same-cycle refusal and the link cap look at: 0 the walker's own
  -- bank, 1 the bank that holds the slot
  RefuseBank: 1;
  CapBank: 1;

  -- the lanes give a linked B use back: 0 by slot alone, leaving the
  -- reader's record of it, 1 under its own identity
  UseRule: 1;

  -- the flush of a stopped command gives back: 0 the uses of the slots it
  -- owns and drops its link records, 1 every use that it still records
  FlushRule: 1;

type
  port_t: 0 .. NumPorts - 1;
  -- slots of a bank are interchangeable, so slot numbering is left to
  -- symmetry reduction
  slot_t: scalarset (NumSlots);
  sector_t: 0 .. NumSectors - 1;
  cmd_t: 1 .. NumCmds;
  ptr_t: 1 .. NumCmds + 1;
  count_t: 0 .. NumCmds;
  version_t: 0 .. NumCmds;
  index_t: 0 .. MaxLen - 1;
  len_t: 1 .. MaxLen;
  -- visits of a command: 3 * index + position; kind 0 source A, 1 fresh
  -- result slot, 2 source B
  visit_t: 0 .. 3 * MaxLen;
  kind_t: 0 .. 2;
  tag_t: 0 .. NumTags - 1;
  uses_t: 0 .. 2 * NumCmds + 1;
  free_t: 0 .. NumSlots;
  fifo_t: 0 .. WriteDepth;
  -- releases of one cycle: a writeback read per port, then lane A and lane B
  release_t: 0 .. NumPorts + 1;

  mask_t: array [cmd_t] of boolean;

  op_t: enum { Copy, Lane };
  operand_t: enum { OperandA, OperandResult, OperandB };
  state_t: enum { SlotFree, SlotFilling, SlotResultPending, SlotSourceValid, SlotResultReady };
  source_t: enum { SrcWait, SrcReading, SrcLinked, SrcInSlot };

  -- owner 0 is a dropped key: the owner has left and only link uses remain
  slot_rec: record
    state: state_t;
    uses: uses_t;
    version: version_t;
    owner: count_t;
    operand: operand_t;
    index: index_t;
    linked: boolean;
    reader: count_t;
  end;

  ref_rec: record
    bank: port_t;
    slot: slot_t;
  end;

  cmd_rec: record
    op: op_t;
    a: sector_t;
    b: sector_t;
    d: sector_t;
    len: len_t;
    producer_a: count_t;
    producer_b: count_t;
    waits: array [cmd_t] of boolean;
    expect_a: array [index_t] of version_t;
    expect_b: array [index_t] of version_t;
    src_a: array [index_t] of source_t;
    src_b: array [index_t] of source_t;
    fresh: array [index_t] of boolean;
    a_ref: array [index_t] of ref_rec;
    b_ref: array [index_t] of ref_rec;
    result_ref: array [index_t] of ref_rec;
    written: array [index_t] of boolean;
    seen_complete: boolean;
    flushed: boolean;
    -- the expected image before this command, kept for a fault
    before: array [sector_t] of version_t;
  end;

  tag_rec: record
    busy: boolean;
    cmd: count_t;
    index: index_t;
    operand: operand_t;
  end;

  write_rec: record
    cmd: count_t;
    index: index_t;
    sector: sector_t;
    value: version_t;
  end;

var
  cmds: array [cmd_t] of cmd_rec;
  count: count_t;
  head: ptr_t;
  slots: array [port_t] of array [slot_t] of slot_rec;
  tags: array [port_t] of array [tag_t] of tag_rec;
  writes: array [port_t] of array [fifo_t] of write_rec;
  write_count: array [port_t] of fifo_t;
  fetch_ptr: array [port_t] of ptr_t;
  fetch_visit: array [port_t] of visit_t;
  fetch_refused: array [port_t] of boolean;
  wb_ptr: array [port_t] of ptr_t;
  wb_visit: array [port_t] of visit_t;
  lane_ptr: ptr_t;
  lane_index: index_t;
  -- sector between the lanes' operand read and their result write
  flight_cmd: count_t;
  flight_index: index_t;
  memory: array [sector_t] of version_t;
  golden: array [sector_t] of version_t;
  -- the faulting command; it and every later one write nothing
  halt: count_t;

function port_of(s: sector_t; i: index_t): port_t;
begin
  return (s + i) % NumPorts;
end;

function sector_of(s: sector_t; i: index_t): sector_t;
begin
  return (s + i) % NumSectors;
end;

function visit_kind(v: visit_t): kind_t;
begin
  if FreshOrder = 1 & v % 3 != 0 then
    return 3 - v % 3;
  else
    return v % 3;
  endif;
end;

-- walker port of a fetch visit; the fresh slot is requested by A's walker
function visit_port(c: cmd_t; v: visit_t): port_t;
begin
  if visit_kind(v) = 2 then
    return port_of(cmds[c].b, v / 3);
  else
    return port_of(cmds[c].a, v / 3);
  endif;
end;

function visit_work(c: cmd_t; v: visit_t): boolean;
var i: index_t;
begin
  if v / 3 >= cmds[c].len then
    return false;
  endif;
  i := v / 3;
  switch visit_kind(v)
  case 0: return true;
  case 1: return cmds[c].op = Lane & cmds[c].src_a[i] = SrcLinked & !cmds[c].fresh[i];
  else return cmds[c].op = Lane;
  endswitch;
end;

-- first fetch visit at or after start on port p
function next_visit(c: cmd_t; start: visit_t; p: port_t): visit_t;
begin
  for v: visit_t do
    if v >= start & v < 3 * MaxLen then
      if visit_work(c, v) & visit_port(c, v) = p then
        return v;
      endif;
    endif;
  endfor;
  return 3 * MaxLen;
end;

-- first destination index at or after start on port p
function next_write(c: cmd_t; start: visit_t; p: port_t): visit_t;
begin
  for i: index_t do
    if i >= start & i < cmds[c].len & port_of(cmds[c].d, i) = p then
      return i;
    endif;
  endfor;
  return MaxLen;
end;

function covers(c: cmd_t; x: sector_t): boolean;
begin
  return exists j: index_t do j < cmds[c].len & sector_of(cmds[c].d, j) = x end;
end;

function cover_index(c: cmd_t; x: sector_t): index_t;
begin
  for j: index_t do
    if j < cmds[c].len & sector_of(cmds[c].d, j) = x then
      return j;
    endif;
  endfor;
  return 0;
end;

function stopped(c: cmd_t): boolean;
begin
  return halt != 0 & c >= halt;
end;

function data_complete(c: cmd_t): boolean;
begin
  if c < head then
    return true;
  endif;
  if stopped(c) then
    return cmds[c].flushed;
  endif;
  for i: index_t do
    if i < cmds[c].len & !cmds[c].written[i] then
      return false;
    endif;
  endfor;
  return true;
end;

-- data-complete as the previous cycle saw it
function seen_complete(c: cmd_t): boolean;
begin
  return c < head | cmds[c].seen_complete;
end;

-- bank of a producer's result for index j, unless its COPY source is linked
function result_bank(c: cmd_t; j: index_t): port_t;
begin
  if cmds[c].op = Lane & cmds[c].src_a[j] = SrcLinked & FreshBank = 1 then
    return port_of(cmds[c].d, j);
  else
    return port_of(cmds[c].a, j);
  endif;
end;

-- the key under which a producer's result for index j is held
function result_operand(c: cmd_t; j: index_t): operand_t;
begin
  if cmds[c].op = Lane & cmds[c].src_a[j] = SrcLinked then
    return OperandResult;
  else
    return OperandA;
  endif;
end;

function holds(r: ref_rec; b: port_t; sl: slot_t): boolean;
begin
  return !isundefined(r.slot) & r.bank = b & r.slot = sl;
end;

-- the slot that holds a producer's result for index j; a COPY whose source
-- linked passes on the slot it linked to, until its own writeback reads it
function link_target(q: cmd_t; j: index_t; b: port_t; sl: slot_t): boolean;
begin
  if slots[b][sl].state = SlotFree then
    return false;
  elsif cmds[q].op = Copy & cmds[q].src_a[j] = SrcLinked then
    return holds(cmds[q].a_ref[j], b, sl);
  else
    return slots[b][sl].owner = q & slots[b][sl].operand = result_operand(q, j)
           & slots[b][sl].index = j;
  endif;
end;

function target_bank(q: cmd_t; j: index_t): port_t;
begin
  if cmds[q].op = Copy & cmds[q].src_a[j] = SrcLinked & !isundefined(cmds[q].a_ref[j].bank) then
    return cmds[q].a_ref[j].bank;
  else
    return result_bank(q, j);
  endif;
end;

function source_wait(c: cmd_t): boolean;
begin
  return exists b: cmd_t do cmds[c].waits[b] & !data_complete(b) end;
end;

function free_slots(b: port_t): free_t;
var n: free_t;
begin
  n := 0;
  for s: slot_t do
    if slots[b][s].state = SlotFree then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function linked_slots(b: port_t): free_t;
var n: free_t;
begin
  n := 0;
  for s: slot_t do
    if slots[b][s].state != SlotFree & slots[b][s].linked then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function held_young(b: port_t; s: slot_t; oldest: ptr_t): boolean;
begin
  return slots[b][s].state != SlotFree
         & (slots[b][s].owner > oldest | (slots[b][s].linked & slots[b][s].reader > oldest));
end;

function young_slots(b: port_t; oldest: ptr_t): free_t;
var n: free_t;
begin
  n := 0;
  for s: slot_t do
    if held_young(b, s, oldest) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function cap_ok(b: port_t; s: slot_t; c: cmd_t; oldest: ptr_t): boolean;
begin
  if CapRule = 1 then
    return free_slots(b) > Reserve + linked_slots(b);
  elsif CapRule = 2 then
    return c <= oldest | held_young(b, s, oldest) | young_slots(b, oldest) < NumSlots - Reserve;
  elsif CapRule = 3 then
    return free_slots(b) > Reserve;
  else
    return true;
  endif;
end;

function fresh_ok(b: port_t; c: cmd_t; oldest: ptr_t): boolean;
begin
  if FreshRule = 0 then
    return free_slots(b) > Reserve;
  elsif FreshRule = 1 then
    return free_slots(b) > Reserve | (c = oldest & free_slots(b) > 0);
  else
    return free_slots(b) > 0;
  endif;
end;

function first_free(b: port_t): slot_t;
var found: slot_t;
begin
  undefine found;
  for s: slot_t do
    if slots[b][s].state = SlotFree then
      found := s;
    endif;
  endfor;
  return found;
end;

function free_tag(p: port_t): tag_t;
var found: tag_t;
begin
  found := 0;
  for t: tag_t do
    if !tags[p][t].busy then
      found := t;
    endif;
  endfor;
  return found;
end;

function has_free_tag(p: port_t): boolean;
begin
  return exists t: tag_t do !tags[p][t].busy end;
end;

-- oldest command that a walker is still on
function oldest_allocating(): ptr_t;
var oldest: ptr_t;
begin
  oldest := NumCmds + 1;
  for p: port_t do
    if fetch_ptr[p] < oldest then
      oldest := fetch_ptr[p];
    endif;
  endfor;
  return oldest;
end;

function in_hand(s: source_t): boolean;
begin
  return s = SrcLinked | s = SrcInSlot;
end;

-- the frontier: oldest command whose sources are not all in hand
function frontier(): ptr_t;
begin
  for c: cmd_t do
    if c >= head & c <= count & stopped(c) then
      return c;
    endif;
  endfor;
  for c: cmd_t do
    if c >= head & c <= count then
      for i: index_t do
        if i < cmds[c].len then
          if !in_hand(cmds[c].src_a[i]) | (cmds[c].op = Lane & !in_hand(cmds[c].src_b[i])) then
            return c;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return count + 1;
end;

-- the slot that the writeback reads for destination index i
function write_ref(c: cmd_t; i: index_t): ref_rec;
begin
  if cmds[c].op = Lane & cmds[c].src_a[i] = SrcLinked then
    return cmds[c].result_ref[i];
  else
    return cmds[c].a_ref[i];
  endif;
end;

procedure free_slot(b: port_t; s: slot_t);
begin
  slots[b][s].state := SlotFree;
  slots[b][s].uses := 0;
  slots[b][s].owner := 0;
  slots[b][s].linked := false;
  slots[b][s].reader := 0;
  undefine slots[b][s].version;
  undefine slots[b][s].operand;
  undefine slots[b][s].index;
end;

procedure allocate(b: port_t; s: slot_t; c: cmd_t; o: operand_t; i: index_t; st: state_t);
begin
  slots[b][s].state := st;
  slots[b][s].uses := 1;
  slots[b][s].owner := c;
  slots[b][s].operand := o;
  slots[b][s].index := i;
end;

procedure clear_all();
begin
  count := 0;
  head := 1;
  lane_ptr := 1;
  lane_index := 0;
  flight_cmd := 0;
  undefine flight_index;
  for p: port_t do
    fetch_ptr[p] := 1;
    fetch_visit[p] := 0;
    fetch_refused[p] := false;
    wb_ptr[p] := 1;
    wb_visit[p] := 0;
    write_count[p] := 0;
    for s: slot_t do
      free_slot(p, s);
    endfor;
    for t: tag_t do
      tags[p][t].busy := false;
      undefine tags[p][t].cmd;
      undefine tags[p][t].index;
      undefine tags[p][t].operand;
    endfor;
    for f: fifo_t do
      undefine writes[p][f];
    endfor;
  endfor;
  for s: sector_t do
    memory[s] := 0;
    golden[s] := 0;
  endfor;
  halt := 0;
  for c: cmd_t do
    undefine cmds[c];
  endfor;
end;

startstate
begin
  clear_all();
end;

-- Rotating every sector by one moves every port by one, so the first source
-- may start at sector 0. Any run starts with a COPY of two sectors, whose
-- second read can hold the frontier, and goes on with single sectors. To stay
-- within the run time of make model, the first COPY writes sectors 2 and 3,
-- no later command writes a sector that it reads itself, and the two
-- sources of a lane operation differ.
--
-- Script 1: a younger writer that is already data-complete does not count
-- against a sole producer, so the fourth command links to the first one's
-- result although the third has since overwritten that sector.
-- Script 2: a lane operation's linked B and a younger COPY's link meet on the
-- first command's slot, whose writeback read has already ended the owner's use.
-- Script 3: a lane operation links A and B to two producers whose slots fill
-- bank 0 down to its reserve, so the fresh slot is the reserve slot. The
-- first command's second sector holds the frontier, so both producer slots
-- stay held.
-- Script 4: a lane operation links A to the in-place result of the lane
-- operation ahead of it, while that result is still in the lanes.
-- Script 5: script 2 with the producer's slot in bank 1, so the lane B link
-- and the COPY link are taken by the walker of port 0 in another bank.
-- Script 6: two producers hold both slots of bank 0, a COPY of a port-0
-- sector waits for one of them as the oldest command still allocating, and
-- two COPYs on port 1 read the producers' destinations, which their walker
-- could link into bank 0.
-- Script 7: a lane operation links A and B to the two results of the first
-- COPY, in banks 0 and 1, behind a COPY whose read gets an error, so the
-- lane operation is flushed with its links held or after the lanes have
-- given them back.
function scripted(n: cmd_t; op: op_t; a: sector_t; b: sector_t; d: sector_t; len: len_t): boolean;
begin
  if op = Copy & b != 0 then
    return false;
  endif;
  if op = Lane & len > LaneMaxLen then
    return false;
  endif;
  if Script = 0 then
    if n = 1 then
      return op = Copy & a = 0 & d = 2 & len = 2;
    else
      return len = 1 & d != a & (op = Copy | (d != b & b != a));
    endif;
  endif;
  if Script = 1 then
    switch n
    case 1: return op = Copy & a = 0 & d = 2 & len = 2;
    case 2: return op = Copy & a = 2 & d = 1 & len = 1;
    case 3: return op = Lane & a = 0 & b = 0 & d = 2 & len = 1;
    else return op = Copy & a = 2 & d = 0 & len = 1;
    endswitch;
  elsif Script = 2 then
    switch n
    case 1: return op = Copy & a = 0 & d = 2 & len = 1;
    case 2: return op = Lane & a = 1 & b = 2 & d = 3 & len = 1;
    else return op = Copy & a = 2 & d = 0 & len = 1;
    endswitch;
  elsif Script = 3 then
    switch n
    case 1: return op = Copy & a = 0 & d = 2 & len = 2;
    case 2: return op = Copy & a = 0 & d = 0 & len = 1;
    else return op = Lane & a = 2 & b = 0 & d = 1 & len = 1;
    endswitch;
  elsif Script = 4 then
    switch n
    case 1: return op = Lane & a = 0 & b = 1 & d = 2 & len = 1;
    case 2: return op = Lane & a = 2 & b = 3 & d = 1 & len = 1;
    else return op = Copy & a = 1 & d = 0 & len = 1;
    endswitch;
  elsif Script = 5 then
    switch n
    case 1: return op = Copy & a = 1 & d = 2 & len = 1;
    case 2: return op = Lane & a = 3 & b = 2 & d = 0 & len = 1;
    else return op = Copy & a = 2 & d = 1 & len = 1;
    endswitch;
  elsif Script = 7 then
    switch n
    case 1: return op = Copy & a = 0 & d = 2 & len = 2;
    case 2: return op = Copy & a = 1 & d = 0 & len = 1;
    else return op = Lane & a = 2 & b = 3 & d = 1 & len = 1;
    endswitch;
  else
    switch n
    case 1: return op = Copy & a = 0 & d = 3 & len = 1;
    case 2: return op = Copy & a = 2 & d = 1 & len = 1;
    case 3: return op = Copy & a = 0 & d = 2 & len = 1;
    case 4: return op = Copy & a = 3 & d = 0 & len = 1;
    else return op = Copy & a = 1 & d = 3 & len = 1;
    endswitch;
  endif;
end;

-- older commands whose destination meets an operand, and the live ones
procedure meet(c: cmd_t; s: sector_t; len: len_t; var live: mask_t; var producer: count_t);
var
  meets: count_t;
  queued: count_t;
begin
  meets := 0;
  queued := 0;
  producer := 0;
  for b: cmd_t do
    live[b] := false;
    if b < c & b >= head then
      if exists i: index_t do i < len & covers(b, sector_of(s, i)) end then
        queued := queued + 1;
        if !data_complete(b) then
          meets := meets + 1;
          live[b] := true;
          producer := b;
        endif;
      endif;
    endif;
  endfor;
  if meets != 1 | (ProducerRule = 1 & queued != 1) then
    producer := 0;
  endif;
end;

-- accept: a source met by exactly one live older destination records it as
-- its producer, any other live overlap makes the whole command wait
ruleset op: op_t; a: sector_t; b: sector_t; d: sector_t; len: len_t do
  rule "command arrives"
    count < NumCmds & count + 1 - head < QueueDepth & scripted(count + 1, op, a, b, d, len)
  ==>
  var
    c: cmd_t;
    live_a: mask_t;
    live_b: mask_t;
    producer: count_t;
  begin
    count := count + 1;
    c := count;
    cmds[c].op := op;
    cmds[c].a := a;
    cmds[c].d := d;
    cmds[c].len := len;
    cmds[c].seen_complete := false;
    cmds[c].flushed := false;
    for x: sector_t do
      if Script = 7 then
        cmds[c].before[x] := golden[x];
      else
        undefine cmds[c].before[x];
      endif;
    endfor;
    meet(c, a, len, live_a, producer);
    cmds[c].producer_a := producer;
    if op = Lane then
      cmds[c].b := b;
      meet(c, b, len, live_b, producer);
      cmds[c].producer_b := producer;
    else
      undefine cmds[c].b;
      cmds[c].producer_b := 0;
      for q: cmd_t do
        live_b[q] := false;
      endfor;
    endif;
    for q: cmd_t do
      cmds[c].waits[q] := (live_a[q] & q != cmds[c].producer_a)
                          | (live_b[q] & q != cmds[c].producer_b);
    endfor;
    for i: index_t do
      if i < len then
        cmds[c].expect_a[i] := golden[sector_of(a, i)];
        cmds[c].src_a[i] := SrcWait;
        cmds[c].written[i] := false;
      else
        undefine cmds[c].expect_a[i];
        undefine cmds[c].src_a[i];
        undefine cmds[c].written[i];
      endif;
      if i < len & op = Lane then
        cmds[c].expect_b[i] := golden[sector_of(b, i)];
        cmds[c].src_b[i] := SrcWait;
        cmds[c].fresh[i] := false;
      else
        undefine cmds[c].expect_b[i];
        undefine cmds[c].src_b[i];
        undefine cmds[c].fresh[i];
      endif;
      undefine cmds[c].a_ref[i];
      undefine cmds[c].b_ref[i];
      undefine cmds[c].result_ref[i];
    endfor;
    for i: index_t do
      if i < len & halt = 0 then
        if op = Copy then
          golden[sector_of(d, i)] := cmds[c].expect_a[i];
        else
          golden[sector_of(d, i)] := c;
        endif;
      endif;
    endfor;
  end;
endruleset;

-- vault: a read returns, any tag in any order, and fills its slot
ruleset p: port_t; t: tag_t do
  rule "vault returns a read"
    tags[p][t].busy
  ==>
  var
    c: cmd_t;
    i: index_t;
    r: ref_rec;
  begin
    c := tags[p][t].cmd;
    i := tags[p][t].index;
    if tags[p][t].operand = OperandB then
      r := cmds[c].b_ref[i];
      slots[r.bank][r.slot].version := memory[sector_of(cmds[c].b, i)];
      cmds[c].src_b[i] := SrcInSlot;
    else
      r := cmds[c].a_ref[i];
      slots[r.bank][r.slot].version := memory[sector_of(cmds[c].a, i)];
      cmds[c].src_a[i] := SrcInSlot;
    endif;
    assert slots[r.bank][r.slot].state = SlotFilling "fill of a slot that is not filling";
    if c = ErrorCmd & halt = 0 then
      -- a fault: this command and every later one are stopped and write nothing
      halt := c;
      for x: sector_t do
        golden[x] := cmds[c].before[x];
      endfor;
    endif;
    if cmds[c].op = Copy then
      slots[r.bank][r.slot].state := SlotResultReady;
    else
      slots[r.bank][r.slot].state := SlotSourceValid;
    endif;
    tags[p][t].busy := false;
    undefine tags[p][t].cmd;
    undefine tags[p][t].index;
    undefine tags[p][t].operand;
  end;
endruleset;

-- vault: the oldest write of a port is applied and acknowledged
ruleset p: port_t do
  rule "vault acknowledges a write"
    write_count[p] > 0
  ==>
  var w: write_rec;
  begin
    w := writes[p][0];
    memory[w.sector] := w.value;
    cmds[w.cmd].written[w.index] := true;
    for f: fifo_t do
      if f < WriteDepth then
        writes[p][f] := writes[p][f + 1];
      endif;
    endfor;
    undefine writes[p][WriteDepth];
    write_count[p] := write_count[p] - 1;
    if write_count[p] < WriteDepth then
      undefine writes[p][write_count[p]];
    endif;
  end;
endruleset;

rule "clock"
  true
==>
var
  progress: boolean;
  oldest: ptr_t;
  release_at: ptr_t;
  c: cmd_t;
  q: count_t;
  i: index_t;
  j: index_t;
  v: visit_t;
  s: slot_t;
  t: tag_t;
  fb: port_t;
  hb: port_t;
  cb: port_t;
  x: sector_t;
  r: ref_rec;
  ra: ref_rec;
  rb: ref_rec;
  read_cmd: count_t;
  read_index: index_t;
  a_ready: boolean;
  b_ready: boolean;
  found: boolean;
  busy: boolean;
  released: array [release_t] of boolean;
  released_ref: array [release_t] of ref_rec;
  added: array [port_t] of array [slot_t] of uses_t;
  touched: array [port_t] of array [slot_t] of boolean;
  flushed: array [port_t] of array [slot_t] of uses_t;
begin
  progress := false;
  for k: release_t do
    released[k] := false;
    undefine released_ref[k];
  endfor;
  for b: port_t do
    for sl: slot_t do
      added[b][sl] := 0;
      touched[b][sl] := false;
      flushed[b][sl] := 0;
    endfor;
  endfor;

  -- walkers pass commands without work, and stopped ones, at once
  for p: port_t do
    if fetch_ptr[p] < head then
      fetch_ptr[p] := head;
      fetch_visit[p] := 0;
      fetch_refused[p] := false;
    endif;
    if wb_ptr[p] < head then
      wb_ptr[p] := head;
      wb_visit[p] := 0;
    endif;
    for cc: cmd_t do
      if fetch_ptr[p] = cc & cc <= count then
        if next_visit(cc, fetch_visit[p], p) = 3 * MaxLen | stopped(cc) then
          fetch_ptr[p] := cc + 1;
          fetch_visit[p] := 0;
          fetch_refused[p] := false;
          progress := true;
        endif;
      endif;
      if wb_ptr[p] = cc & cc <= count then
        if next_write(cc, wb_visit[p], p) = MaxLen then
          wb_ptr[p] := cc + 1;
          wb_visit[p] := 0;
          progress := true;
        endif;
      endif;
    endfor;
  endfor;
  if lane_ptr < head then
    lane_ptr := head;
    lane_index := 0;
  endif;
  for cc: cmd_t do
    if lane_ptr = cc & cc <= count then
      if cmds[cc].op = Copy | stopped(cc) then
        lane_ptr := cc + 1;
        progress := true;
      endif;
    endif;
  endfor;

  oldest := oldest_allocating();
  release_at := frontier();

  -- a stopped command whose reads are back and that the lanes have passed
  -- gives back every use that it still records, each under its own identity
  for cc: cmd_t do
    if cc >= head & cc <= count then
      if stopped(cc) & !cmds[cc].flushed & lane_ptr > cc & flight_cmd != cc
         & forall pp: port_t do forall tg: tag_t do !(tags[pp][tg].busy & tags[pp][tg].cmd = cc) end end then
        for ii: index_t do
          if ii < cmds[cc].len then
            if !isundefined(cmds[cc].a_ref[ii].slot) then
              r := cmds[cc].a_ref[ii];
              if FlushRule = 1 | cmds[cc].src_a[ii] != SrcLinked then
                flushed[r.bank][r.slot] := flushed[r.bank][r.slot] + 1;
              endif;
              undefine cmds[cc].a_ref[ii];
            endif;
            if cmds[cc].op = Lane then
              if !isundefined(cmds[cc].b_ref[ii].slot) then
                r := cmds[cc].b_ref[ii];
                if FlushRule = 1 | cmds[cc].src_b[ii] != SrcLinked then
                  flushed[r.bank][r.slot] := flushed[r.bank][r.slot] + 1;
                endif;
                undefine cmds[cc].b_ref[ii];
              endif;
              if !isundefined(cmds[cc].result_ref[ii].slot) then
                r := cmds[cc].result_ref[ii];
                flushed[r.bank][r.slot] := flushed[r.bank][r.slot] + 1;
                undefine cmds[cc].result_ref[ii];
              endif;
            endif;
          endif;
        endfor;
        cmds[cc].flushed := true;
        progress := true;
      endif;
    endif;
  endfor;

  -- writeback walkers, in command order behind the frontier; uses end at
  -- the end of the cycle, so a link checked in this cycle sees the release
  for p: port_t do
    if wb_ptr[p] <= count then
      c := wb_ptr[p];
      v := next_write(c, wb_visit[p], p);
      if c < release_at & write_count[p] < WriteDepth then
        i := v;
        if in_hand(cmds[c].src_a[i]) then
          r := write_ref(c, i);
          if !isundefined(r.slot) then
            if slots[r.bank][r.slot].state = SlotResultReady then
              if cmds[c].op = Copy then
                assert slots[r.bank][r.slot].version = cmds[c].expect_a[i] "copy writes a wrong version";
              else
                assert slots[r.bank][r.slot].version = c "lane result of another command";
              endif;
              writes[p][write_count[p]].cmd := c;
              writes[p][write_count[p]].index := i;
              writes[p][write_count[p]].sector := sector_of(cmds[c].d, i);
              writes[p][write_count[p]].value := slots[r.bank][r.slot].version;
              write_count[p] := write_count[p] + 1;
              released[p] := true;
              released_ref[p] := r;
              if cmds[c].op = Lane & cmds[c].src_a[i] = SrcLinked then
                undefine cmds[c].result_ref[i];
              else
                undefine cmds[c].a_ref[i];
              endif;
              wb_visit[p] := v + 1;
              if next_write(c, wb_visit[p], p) = MaxLen then
                wb_ptr[p] := wb_ptr[p] + 1;
                wb_visit[p] := 0;
              endif;
              progress := true;
            endif;
          endif;
        endif;
      endif;
    endif;
  endfor;

  -- lanes read one sector per cycle and write its result in the next; a
  -- linked source is read from the producer's slot, and that use ends at
  -- the end of the read cycle
  read_cmd := 0;
  if lane_ptr <= count then
    c := lane_ptr;
    i := lane_index;
    a_ready := false;
    b_ready := false;
    if in_hand(cmds[c].src_a[i]) then
      ra := cmds[c].a_ref[i];
    endif;
    if in_hand(cmds[c].src_b[i]) then
      rb := cmds[c].b_ref[i];
    endif;
    if cmds[c].src_a[i] = SrcInSlot then
      a_ready := slots[ra.bank][ra.slot].state = SlotSourceValid;
    elsif cmds[c].src_a[i] = SrcLinked & cmds[c].fresh[i] then
      a_ready := slots[ra.bank][ra.slot].state = SlotResultReady
                 | (ReadyRule = 0 & slots[ra.bank][ra.slot].state = SlotSourceValid);
    endif;
    if cmds[c].src_b[i] = SrcInSlot then
      b_ready := slots[rb.bank][rb.slot].state = SlotSourceValid;
    elsif cmds[c].src_b[i] = SrcLinked then
      b_ready := slots[rb.bank][rb.slot].state = SlotResultReady
                 | (ReadyRule = 0 & slots[rb.bank][rb.slot].state = SlotSourceValid);
    endif;
    if a_ready & b_ready then
      assert slots[ra.bank][ra.slot].version = cmds[c].expect_a[i] "lanes read a wrong A version";
      assert slots[rb.bank][rb.slot].version = cmds[c].expect_b[i] "lanes read a wrong B version";
      cover "lanes read a linked B" cmds[c].src_b[i] = SrcLinked;
      cover "lanes read linked A and B" cmds[c].src_a[i] = SrcLinked & cmds[c].src_b[i] = SrcLinked;
      if cmds[c].src_a[i] = SrcLinked then
        released[NumPorts] := true;
        released_ref[NumPorts] := ra;
        undefine cmds[c].a_ref[i];
      endif;
      released[NumPorts + 1] := true;
      released_ref[NumPorts + 1] := rb;
      if UseRule = 1 | cmds[c].src_b[i] != SrcLinked then
        undefine cmds[c].b_ref[i];
      endif;
      read_cmd := c;
      read_index := i;
      if lane_index + 1 < cmds[c].len then
        lane_index := lane_index + 1;
      else
        lane_ptr := lane_ptr + 1;
        lane_index := 0;
      endif;
      progress := true;
    endif;
  endif;

  -- fetch walkers
  for p: port_t do
    if fetch_ptr[p] <= count then
      c := fetch_ptr[p];
      v := next_visit(c, fetch_visit[p], p);
      assert v < 3 * MaxLen "walker on a command without work";
      i := v / 3;
      if !source_wait(c) & visit_kind(v) = 1 then
        -- fresh result slot of a linked A, an allocation like any other
        if FreshBank = 0 then
          fb := p;
        else
          fb := port_of(cmds[c].d, i);
        endif;
        if fresh_ok(fb, c, oldest) then
          -- the link left more free slots than the reserve in this bank
          assert CapRule != 3 | FreshBank != 0 | FreshOrder != 0 | free_slots(fb) > Reserve "fresh slot needs the reserve";
          s := first_free(fb);
          allocate(fb, s, c, OperandResult, i, SlotResultPending);
          cmds[c].result_ref[i].bank := fb;
          cmds[c].result_ref[i].slot := s;
          cmds[c].fresh[i] := true;
          fetch_visit[p] := v + 1;
          progress := true;
        endif;
      elsif !source_wait(c) then
        if visit_kind(v) = 0 then
          x := sector_of(cmds[c].a, i);
          q := cmds[c].producer_a;
        else
          x := sector_of(cmds[c].b, i);
          q := cmds[c].producer_b;
        endif;
        found := false;
        if q != 0 then
          if !seen_complete(q) & covers(q, x) then
            -- held by the producer: link, or wait until it is data-complete
            found := true;
            j := cover_index(q, x);
            hb := target_bank(q, j);
            if (cmds[c].op = Copy | LaneLinks = 1) & (LinkBank = 1 | hb = p) & !fetch_refused[p] then
              fetch_refused[p] := true;
              for sl: slot_t do
                if link_target(q, j, hb, sl) then
                  -- the check and the use are taken in the bank that holds the slot
                  if RefuseBank = 1 then
                    cb := hb;
                  else
                    cb := p;
                  endif;
                  busy := flushed[cb][sl] > 0
                          | exists k: release_t do released[k] & released_ref[k].bank = cb
                                                   & released_ref[k].slot = sl
                                                   & (RefuseRule = 1 | k < NumPorts) end;
                  cover "link refused, slot released in the same cycle" busy;
                  if CapBank = 0 then
                    cb := p;
                  else
                    cb := hb;
                  endif;
                  if !busy & cap_ok(cb, sl, c, oldest) then
                    cover "link to a slot in another bank" hb != p;
                    cover "link to a slot that a linked COPY passes on" slots[hb][sl].owner != q;
                    slots[hb][sl].uses := slots[hb][sl].uses + 1;
                    slots[hb][sl].linked := true;
                    added[hb][sl] := added[hb][sl] + 1;
                    if CapRule = 2 then
                      slots[hb][sl].reader := c;
                    endif;
                    if visit_kind(v) = 0 then
                      cmds[c].a_ref[i].bank := hb;
                      cmds[c].a_ref[i].slot := sl;
                      cmds[c].src_a[i] := SrcLinked;
                    else
                      cmds[c].b_ref[i].bank := hb;
                      cmds[c].b_ref[i].slot := sl;
                      cmds[c].src_b[i] := SrcLinked;
                    endif;
                    fetch_refused[p] := false;
                    fetch_visit[p] := v + 1;
                    progress := true;
                  endif;
                endif;
              endfor;
              if fetch_refused[p] then
                cover "refused reader waits for its producer" true;
                progress := true;
              endif;
            endif;
          endif;
        endif;
        if !found then
          if (free_slots(p) > Reserve | (c = oldest & free_slots(p) > 0)) & has_free_tag(p) then
            s := first_free(p);
            t := free_tag(p);
            if visit_kind(v) = 0 then
              allocate(p, s, c, OperandA, i, SlotFilling);
              cmds[c].a_ref[i].bank := p;
              cmds[c].a_ref[i].slot := s;
              cmds[c].src_a[i] := SrcReading;
              tags[p][t].operand := OperandA;
            else
              allocate(p, s, c, OperandB, i, SlotFilling);
              cmds[c].b_ref[i].bank := p;
              cmds[c].b_ref[i].slot := s;
              cmds[c].src_b[i] := SrcReading;
              tags[p][t].operand := OperandB;
            endif;
            tags[p][t].busy := true;
            tags[p][t].cmd := c;
            tags[p][t].index := i;
            fetch_visit[p] := v + 1;
            fetch_refused[p] := false;
            progress := true;
          endif;
        endif;
      endif;
      if next_visit(c, fetch_visit[p], p) = 3 * MaxLen then
        fetch_ptr[p] := fetch_ptr[p] + 1;
        fetch_visit[p] := 0;
      endif;
    endif;
  endfor;

  -- lane results, in place or into the fresh slot
  if flight_cmd != 0 then
    c := flight_cmd;
    i := flight_index;
    r := write_ref(c, i);
    if cmds[c].src_a[i] = SrcInSlot then
      assert slots[r.bank][r.slot].state = SlotSourceValid "lane result over a slot that is not a source";
    else
      assert slots[r.bank][r.slot].state = SlotResultPending "lane result into a slot that is not pending";
    endif;
    assert slots[r.bank][r.slot].owner = c "lane result into a slot of another command";
    slots[r.bank][r.slot].version := c;
    slots[r.bank][r.slot].state := SlotResultReady;
    progress := true;
  endif;
  flight_cmd := read_cmd;
  if read_cmd = 0 then
    undefine flight_index;
  else
    flight_index := read_index;
  endif;

  -- uses end; the free test sees the count without the links of this cycle,
  -- as the slot table's would
  for k: release_t do
    if released[k] then
      r := released_ref[k];
      assert slots[r.bank][r.slot].state != SlotFree "release of a free slot";
      assert slots[r.bank][r.slot].uses > 0 "use count underflow";
      slots[r.bank][r.slot].uses := slots[r.bank][r.slot].uses - 1;
      touched[r.bank][r.slot] := true;
    endif;
  endfor;
  for b: port_t do
    for sl: slot_t do
      if flushed[b][sl] > 0 then
        assert slots[b][sl].state != SlotFree "flush of a free slot";
        assert slots[b][sl].uses >= flushed[b][sl] "use count underflow";
        slots[b][sl].uses := slots[b][sl].uses - flushed[b][sl];
        touched[b][sl] := true;
      endif;
    endfor;
  endfor;
  for b: port_t do
    for sl: slot_t do
      if touched[b][sl] & slots[b][sl].uses = added[b][sl] then
        free_slot(b, sl);
      endif;
    endfor;
  endfor;

  -- a linked slot whose owner is data-complete drops its key
  for b: port_t do
    for sl: slot_t do
      if slots[b][sl].owner != 0 then
        if data_complete(slots[b][sl].owner) then
          assert slots[b][sl].linked "owner left a slot that carries no link";
          cover "linked slot outlives its owner" true;
          slots[b][sl].owner := 0;
          undefine slots[b][sl].operand;
          undefine slots[b][sl].index;
          progress := true;
        endif;
      endif;
    endfor;
  endfor;

  -- data-complete as the next cycle sees it
  for cc: cmd_t do
    if cc >= head & cc <= count then
      if !cmds[cc].seen_complete & data_complete(cc) then
        cmds[cc].seen_complete := true;
        progress := true;
      endif;
    endif;
  endfor;

  -- links and waits on a command that is data-complete have no further effect
  for cc: cmd_t do
    if cc >= head & cc <= count then
      if cmds[cc].producer_a != 0 then
        if seen_complete(cmds[cc].producer_a) then
          cmds[cc].producer_a := 0;
        endif;
      endif;
      if cmds[cc].producer_b != 0 then
        if seen_complete(cmds[cc].producer_b) then
          cmds[cc].producer_b := 0;
        endif;
      endif;
      for qq: cmd_t do
        if cmds[cc].waits[qq] then
          if data_complete(qq) then
            cmds[cc].waits[qq] := false;
          endif;
        endif;
      endfor;
    endif;
  endfor;

  -- records in order
  if head <= count then
    if data_complete(head) then
      undefine cmds[head];
      head := head + 1;
      progress := true;
    endif;
  endif;

  -- nothing moved although work is left and the vault owes nothing
  if !progress & head <= count
     & forall p: port_t do write_count[p] = 0 & forall tg: tag_t do !tags[p][tg].busy end end then
    error "engine stuck";
  endif;

  -- a finished run checks the image and starts over
  if count = NumCmds & head = NumCmds + 1 then
    for sc: sector_t do
      assert memory[sc] = golden[sc] "final image differs from arrival order";
    endfor;
    for b: port_t do
      for sl: slot_t do
        assert slots[b][sl].state = SlotFree "slot held after the run";
      endfor;
    endfor;
    clear_all();
  endif;
end;

-- every use of a slot is its owner's or a link reader's, until the read
-- that ends it
function holders(b: port_t; sl: slot_t): uses_t;
var n: uses_t;
begin
  n := 0;
  for c: cmd_t do
    if c >= head & c <= count then
      for i: index_t do
        if i < cmds[c].len then
          if holds(cmds[c].a_ref[i], b, sl) then
            n := n + 1;
          endif;
          if cmds[c].op = Lane then
            if holds(cmds[c].b_ref[i], b, sl) then
              n := n + 1;
            endif;
            if holds(cmds[c].result_ref[i], b, sl) then
              n := n + 1;
            endif;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return n;
end;

invariant "use count matches the holders"
  forall b: port_t do forall sl: slot_t do
    slots[b][sl].uses = holders(b, sl)
    & (slots[b][sl].state = SlotFree) = (slots[b][sl].uses = 0)
  end end;
