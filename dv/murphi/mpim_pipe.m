-- fetch, operand buffer, lanes and writeback, one rule per clock cycle
-- values are versions: the number of the arrival that wrote a sector

const
  NumPorts: 2;
  NumSlots: 3;
  Reserve: 1;
  QueueDepth: 2;
  NumCmds: 3;
  NumSectors: 4;
  NumTags: 1;
  WriteDepth: 2;

type
  port_t: 0 .. NumPorts - 1;
  slot_t: 0 .. NumSlots - 1;
  sector_t: 0 .. NumSectors - 1;
  cmd_t: 1 .. NumCmds;
  ptr_t: 1 .. NumCmds + 1;
  count_t: 0 .. NumCmds;
  version_t: 0 .. NumCmds;
  index_t: 0 .. 1;
  len_t: 1 .. 2;
  tag_t: 0 .. NumTags - 1;
  uses_t: 0 .. NumCmds + 1;
  fifo_t: 0 .. WriteDepth;

  op_t: enum { Copy, Lane };
  state_t: enum { SlotFree, SlotFilling, SlotSourceValid, SlotResultReady };
  source_t: enum { SrcWait, SrcReading, SrcLinked, SrcInSlot };

  slot_rec: record
    state: state_t;
    uses: uses_t;
    version: version_t;
    owner: count_t;
    index: index_t;
    reader: count_t;             -- youngest command linked to the slot
  end;

  ref_rec: record
    bank: port_t;
    slot: slot_t;
  end;

  cmd_rec: record
    op: op_t;
    a: sector_t;
    d: sector_t;
    len: len_t;
    producer: array [index_t] of count_t;
    expect: array [index_t] of version_t;
    src: array [index_t] of source_t;
    data: array [index_t] of ref_rec;      -- slot holding the sector's data
    computed: array [index_t] of boolean;
    written: array [index_t] of boolean;   -- write response received
  end;

  tag_rec: record
    busy: boolean;
    returned: boolean;
    cmd: count_t;
    index: index_t;
    value: version_t;
  end;

  write_rec: record
    cmd: count_t;
    index: index_t;
    sector: sector_t;
    value: version_t;
  end;

var
  cmds: array [cmd_t] of cmd_rec;
  count: count_t;                -- commands accepted
  head: ptr_t;                   -- oldest command whose record is not issued
  records: count_t;              -- records taken by the ring
  record_pending: boolean;
  slots: array [port_t] of array [slot_t] of slot_rec;
  tags: array [port_t] of array [tag_t] of tag_rec;
  writes: array [port_t] of array [fifo_t] of write_rec;
  write_count: array [port_t] of fifo_t;
  fetch_ptr: array [port_t] of ptr_t;
  wb_ptr: array [port_t] of ptr_t;
  lane_ptr: ptr_t;
  lane_index: index_t;
  memory: array [sector_t] of version_t;
  golden: array [sector_t] of version_t;

function port_of(s: sector_t; i: index_t): port_t;
begin
  return (s + i) % NumPorts;
end;

function sector_of(s: sector_t; i: index_t): sector_t;
begin
  return (s + i) % NumSectors;
end;

-- the index of a command's operand that lives on port p, if any
function has_index(c: cmd_t; s: sector_t; p: port_t): boolean;
begin
  return port_of(s, 0) = p | (cmds[c].len = 2 & port_of(s, 1) = p);
end;

function index_on(c: cmd_t; s: sector_t; p: port_t): index_t;
begin
  if port_of(s, 0) = p then
    return 0;
  else
    return 1;
  endif;
end;

function data_complete(c: cmd_t): boolean;
begin
  if c < head then
    return true;
  endif;
  for i: index_t do
    if i < cmds[c].len & !cmds[c].written[i] then
      return false;
    endif;
  endfor;
  return true;
end;

function free_slots(b: port_t): count_t;
var n: count_t;
begin
  n := 0;
  for s: slot_t do
    if slots[b][s].state = SlotFree then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function first_free(b: port_t): slot_t;
var found: slot_t;
begin
  found := 0;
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

-- oldest command any walker still has to allocate for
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

-- slots of a bank held for commands other than the oldest allocating one
function held_by_younger(b: port_t; oldest: ptr_t): count_t;
var n: count_t;
begin
  n := 0;
  for s: slot_t do
    if slots[b][s].state != SlotFree & (slots[b][s].owner > oldest | slots[b][s].reader > oldest) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- the frontier: oldest running command whose sources are not all in hand
function frontier(): ptr_t;
begin
  for c: cmd_t do
    if c >= head & c <= count then
      for i: index_t do
        if i < cmds[c].len & (cmds[c].src[i] = SrcWait | cmds[c].src[i] = SrcReading) then
          return c;
        endif;
      endfor;
    endif;
  endfor;
  return count + 1;
end;

procedure release(r: ref_rec);
begin
  assert slots[r.bank][r.slot].uses > 0 "use count underflow";
  slots[r.bank][r.slot].uses := slots[r.bank][r.slot].uses - 1;
  if slots[r.bank][r.slot].uses = 0 then
    slots[r.bank][r.slot].state := SlotFree;
    undefine slots[r.bank][r.slot].version;
    slots[r.bank][r.slot].owner := 0;
    slots[r.bank][r.slot].reader := 0;
    undefine slots[r.bank][r.slot].index;
  endif;
end;

procedure clear_all();
begin
  count := 0;
  head := 1;
  records := 0;
  record_pending := false;
  lane_ptr := 1;
  lane_index := 0;
  for p: port_t do
    fetch_ptr[p] := 1;
    wb_ptr[p] := 1;
    write_count[p] := 0;
    for s: slot_t do
      slots[p][s].state := SlotFree;
      slots[p][s].uses := 0;
      slots[p][s].owner := 0;
      slots[p][s].reader := 0;
      undefine slots[p][s].version;
      undefine slots[p][s].index;
    endfor;
    for t: tag_t do
      tags[p][t].busy := false;
      tags[p][t].returned := false;
      undefine tags[p][t].cmd;
      undefine tags[p][t].index;
      undefine tags[p][t].value;
    endfor;
    for f: fifo_t do
      undefine writes[p][f];
    endfor;
  endfor;
  for s: sector_t do
    memory[s] := 0;
    golden[s] := 0;
  endfor;
  for c: cmd_t do
    undefine cmds[c];
  endfor;
end;

startstate
begin
  clear_all();
end;

-- a command is accepted when the queue has room
ruleset op: op_t; a: sector_t; d: sector_t; len: len_t do
  rule "command arrives"
    count < NumCmds & count + 1 - head < QueueDepth
  ==>
  var c: cmd_t;
  begin
    count := count + 1;
    c := count;
    cmds[c].op := op;
    cmds[c].a := a;
    cmds[c].d := d;
    cmds[c].len := len;
    for i: index_t do
      if i < len then
        cmds[c].producer[i] := 0;
        for b: cmd_t do
          if b < c & b >= head then
            for j: index_t do
              if j < cmds[b].len & sector_of(cmds[b].d, j) = sector_of(a, i) then
                cmds[c].producer[i] := b;
              endif;
            endfor;
          endif;
        endfor;
        cmds[c].expect[i] := golden[sector_of(a, i)];
        cmds[c].src[i] := SrcWait;
        cmds[c].computed[i] := false;
        cmds[c].written[i] := false;
      else
        undefine cmds[c].producer[i];
        undefine cmds[c].expect[i];
        undefine cmds[c].src[i];
        undefine cmds[c].computed[i];
        undefine cmds[c].written[i];
      endif;
      undefine cmds[c].data[i];
    endfor;
    for i: index_t do
      if i < len then
        if op = Copy then
          golden[sector_of(d, i)] := cmds[c].expect[i];
        else
          golden[sector_of(d, i)] := c;
        endif;
      endif;
    endfor;
  end;
endruleset;

-- vault: a read returns, any tag in any order
ruleset p: port_t; t: tag_t do
  rule "vault returns a read"
    tags[p][t].busy & !tags[p][t].returned
  ==>
  var c: cmd_t;
  begin
    c := tags[p][t].cmd;
    tags[p][t].returned := true;
    tags[p][t].value := memory[sector_of(cmds[c].a, tags[p][t].index)];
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

rule "ring takes a record"
  record_pending
==>
begin
  record_pending := false;
  records := records + 1;
end;

rule "clock"
  true
==>
var
  progress: boolean;
  oldest: ptr_t;
  release_at: ptr_t;
  c: cmd_t;
  i: index_t;
  b: port_t;
  s: slot_t;
  t: tag_t;
  r: ref_rec;
  q: count_t;
  j: index_t;
begin
  progress := false;
  oldest := oldest_allocating();
  release_at := frontier();

  -- fills
  for p: port_t do
    for tg: tag_t do
      if tags[p][tg].returned then
        c := tags[p][tg].cmd;
        i := tags[p][tg].index;
        r := cmds[c].data[i];
        assert slots[r.bank][r.slot].state = SlotFilling "fill of a slot that is not filling";
        slots[r.bank][r.slot].version := tags[p][tg].value;
        if cmds[c].op = Copy then
          slots[r.bank][r.slot].state := SlotResultReady;
        else
          slots[r.bank][r.slot].state := SlotSourceValid;
        endif;
        cmds[c].src[i] := SrcInSlot;
        tags[p][tg].busy := false;
        tags[p][tg].returned := false;
        undefine tags[p][tg].cmd;
        undefine tags[p][tg].index;
        undefine tags[p][tg].value;
        progress := true;
      endif;
    endfor;
  endfor;

  -- fetch walkers; a walker behind the head has nothing left to do there
  for p: port_t do
    if fetch_ptr[p] < head then
      fetch_ptr[p] := head;
    endif;
    if fetch_ptr[p] <= count then
      c := fetch_ptr[p];
      if !has_index(c, cmds[c].a, p) then
        fetch_ptr[p] := fetch_ptr[p] + 1;
        progress := true;
      else
        i := index_on(c, cmds[c].a, p);
        q := cmds[c].producer[i];
        if q != 0 & !data_complete(q) then
          -- link only a copy to a producer whose result is still held
          if cmds[c].op = Copy then
            j := index_on(q, cmds[q].d, port_of(cmds[c].a, i));
            if !isundefined(cmds[q].data[j].slot) then
              r := cmds[q].data[j];
              if slots[r.bank][r.slot].owner = q
                 & (c = oldest | held_by_younger(r.bank, oldest) < NumSlots - Reserve) then
                slots[r.bank][r.slot].uses := slots[r.bank][r.slot].uses + 1;
                slots[r.bank][r.slot].reader := c;
                cmds[c].data[i] := r;
                cmds[c].src[i] := SrcLinked;
                fetch_ptr[p] := fetch_ptr[p] + 1;
                progress := true;
              endif;
            endif;
          endif;
        else
          if (free_slots(p) > Reserve | (c = oldest & free_slots(p) > 0))
             & (c = oldest | held_by_younger(p, oldest) < NumSlots - Reserve)
             & has_free_tag(p) then
            s := first_free(p);
            t := free_tag(p);
            slots[p][s].state := SlotFilling;
            slots[p][s].uses := 1;
            slots[p][s].owner := c;
            slots[p][s].reader := 0;
            slots[p][s].index := i;
            cmds[c].data[i].bank := p;
            cmds[c].data[i].slot := s;
            cmds[c].src[i] := SrcReading;
            tags[p][t].busy := true;
            tags[p][t].cmd := c;
            tags[p][t].index := i;
            fetch_ptr[p] := fetch_ptr[p] + 1;
            progress := true;
          endif;
        endif;
      endif;
    endif;
  endfor;

  -- lanes, one sector per cycle, result in place
  if lane_ptr < head then
    lane_ptr := head;
    lane_index := 0;
  endif;
  if lane_ptr <= count then
    c := lane_ptr;
    if cmds[c].op = Copy then
      lane_ptr := lane_ptr + 1;
      lane_index := 0;
      progress := true;
    elsif cmds[c].src[lane_index] = SrcInSlot then
      r := cmds[c].data[lane_index];
      if slots[r.bank][r.slot].state = SlotSourceValid then
        assert slots[r.bank][r.slot].owner = c "lanes compute on a slot they do not own";
        assert slots[r.bank][r.slot].version = cmds[c].expect[lane_index] "lanes read a wrong source version";
        slots[r.bank][r.slot].version := c;
        slots[r.bank][r.slot].state := SlotResultReady;
        cmds[c].computed[lane_index] := true;
        if lane_index + 1 < cmds[c].len then
          lane_index := lane_index + 1;
        else
          lane_ptr := lane_ptr + 1;
          lane_index := 0;
        endif;
        progress := true;
      endif;
    endif;
  endif;

  -- writeback walkers, in command order behind the frontier
  for p: port_t do
    if wb_ptr[p] < head then
      wb_ptr[p] := head;
    endif;
    if wb_ptr[p] <= count then
      c := wb_ptr[p];
      if !has_index(c, cmds[c].d, p) then
        wb_ptr[p] := wb_ptr[p] + 1;
        progress := true;
      elsif c < release_at & write_count[p] < WriteDepth then
        i := index_on(c, cmds[c].d, p);
        if cmds[c].src[i] = SrcInSlot | cmds[c].src[i] = SrcLinked then
          r := cmds[c].data[i];
          if slots[r.bank][r.slot].state = SlotResultReady then
            if cmds[c].op = Copy then
              assert slots[r.bank][r.slot].version = cmds[c].expect[i] "copy writes a wrong version";
            else
              assert slots[r.bank][r.slot].version = c "lane result of another command";
            endif;
            writes[p][write_count[p]].cmd := c;
            writes[p][write_count[p]].index := i;
            writes[p][write_count[p]].sector := sector_of(cmds[c].d, i);
            writes[p][write_count[p]].value := slots[r.bank][r.slot].version;
            write_count[p] := write_count[p] + 1;
            release(r);
            undefine cmds[c].data[i];
            wb_ptr[p] := wb_ptr[p] + 1;
            progress := true;
          endif;
        endif;
      endif;
    endif;
  endfor;

  -- records in order
  if head <= count & !record_pending then
    if data_complete(head) then
      record_pending := true;
      undefine cmds[head];
      head := head + 1;
      progress := true;
    endif;
  endif;

  -- nothing moved although work is left and the vault owes nothing
  if !progress & head <= count & !record_pending
     & forall p: port_t do write_count[p] = 0 & forall tg: tag_t do !tags[p][tg].busy end end then
    error "engine stuck";
  endif;

  -- a finished run checks the image and starts over
  if count = NumCmds & head = NumCmds + 1 & !record_pending then
    for sc: sector_t do
      assert memory[sc] = golden[sc] "final image differs from arrival order";
    endfor;
    clear_all();
  endif;
end;
