-- fetch, operand buffer, lanes and writeback, one rule per clock cycle
-- values are versions: the number of the arrival that wrote a sector

const
  -- arrivals: 0 any command, 1 the four commands of scripted() with one write
  -- outstanding per port
  Script: 0;

  NumPorts: 2;
  NumSlots: 3;
  Reserve: 1;
  QueueDepth: 2 + 2 * Script;
  NumCmds: 3 + Script;
  NumSectors: 4;
  MaxLen: 2;
  NumTags: 1;
  WriteDepth: 2 - Script;

  -- link cap: 0 none, 1 more free slots than the reserve plus the linked
  -- slots, 2 at most NumSlots - Reserve slots held for commands younger than
  -- the oldest one still allocating, 3 more free slots than the reserve
  CapRule: 3;

  -- producer at accept: 0 the only overlapping older command that is not
  -- data-complete, 1 the only overlapping older command still queued, and
  -- only while it is not data-complete
  ProducerRule: 1;

type
  port_t: 0 .. NumPorts - 1;
  slot_t: 0 .. NumSlots - 1;
  sector_t: 0 .. NumSectors - 1;
  cmd_t: 1 .. NumCmds;
  ptr_t: 1 .. NumCmds + 1;
  count_t: 0 .. NumCmds;
  version_t: 0 .. NumCmds;
  index_t: 0 .. MaxLen - 1;
  visit_t: 0 .. MaxLen;
  len_t: 1 .. MaxLen;
  tag_t: 0 .. NumTags - 1;
  uses_t: 0 .. NumCmds + 1;
  free_t: 0 .. NumSlots;
  fifo_t: 0 .. WriteDepth;

  op_t: enum { Copy, Lane };
  state_t: enum { SlotFree, SlotFilling, SlotSourceValid, SlotResultReady };
  source_t: enum { SrcWait, SrcReading, SrcLinked, SrcInSlot };

  -- owner 0 is a dropped key: the owner has left and only link uses remain
  slot_rec: record
    state: state_t;
    uses: uses_t;
    version: version_t;
    owner: count_t;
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
    d: sector_t;
    len: len_t;
    producer: count_t;
    waits: array [cmd_t] of boolean;
    expect: array [index_t] of version_t;
    src: array [index_t] of source_t;
    data: array [index_t] of ref_rec;
    written: array [index_t] of boolean;
    seen_complete: boolean;
  end;

  tag_rec: record
    busy: boolean;
    cmd: count_t;
    index: index_t;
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

-- first index at or after start of an operand based at s that lives on port p
function next_visit(c: cmd_t; s: sector_t; start: visit_t; p: port_t): visit_t;
begin
  for i: index_t do
    if i >= start & i < cmds[c].len & port_of(s, i) = p then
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

-- data-complete as the previous cycle saw it
function seen_complete(c: cmd_t): boolean;
begin
  return c < head | cmds[c].seen_complete;
end;

-- the producer's result lies in the bank of each sector it writes
function home(c: cmd_t): boolean;
begin
  return port_of(cmds[c].a, 0) = port_of(cmds[c].d, 0);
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

-- the frontier: oldest command whose sources are not all in hand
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

procedure free_slot(b: port_t; s: slot_t);
begin
  slots[b][s].state := SlotFree;
  slots[b][s].uses := 0;
  slots[b][s].owner := 0;
  slots[b][s].linked := false;
  slots[b][s].reader := 0;
  undefine slots[b][s].version;
  undefine slots[b][s].index;
end;

procedure release(r: ref_rec);
begin
  assert slots[r.bank][r.slot].state != SlotFree "release of a free slot";
  assert slots[r.bank][r.slot].uses > 0 "use count underflow";
  slots[r.bank][r.slot].uses := slots[r.bank][r.slot].uses - 1;
  if slots[r.bank][r.slot].uses = 0 then
    free_slot(r.bank, r.slot);
  endif;
end;

procedure clear_all();
begin
  count := 0;
  head := 1;
  lane_ptr := 1;
  lane_index := 0;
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

-- Rotating every sector by one moves every port by one, so the first source
-- may start at sector 0. In the script, a younger writer that is already
-- data-complete does not count against a sole producer, so the fourth command
-- links to the first one's result although the third has since overwritten
-- that sector.
function scripted(n: cmd_t; op: op_t; a: sector_t; d: sector_t; len: len_t): boolean;
begin
  if Script = 0 then
    return n > 1 | a = 0;
  endif;
  switch n
  case 1: return op = Copy & a = 0 & d = 2 & len = 2;
  case 2: return op = Copy & a = 2 & d = 1 & len = 1;
  case 3: return op = Lane & a = 0 & d = 2 & len = 1;
  else return op = Copy & a = 2 & d = 0 & len = 1;
  endswitch;
end;

-- accept: a source met by exactly one live older destination records it as
-- its producer, any other live overlap makes the whole command wait
ruleset op: op_t; a: sector_t; d: sector_t; len: len_t do
  rule "command arrives"
    count < NumCmds & count + 1 - head < QueueDepth & scripted(count + 1, op, a, d, len)
  ==>
  var
    c: cmd_t;
    meets: count_t;
    queued: count_t;
  begin
    count := count + 1;
    c := count;
    cmds[c].op := op;
    cmds[c].a := a;
    cmds[c].d := d;
    cmds[c].len := len;
    cmds[c].seen_complete := false;
    meets := 0;
    queued := 0;
    for b: cmd_t do
      cmds[c].waits[b] := false;
      if b < c & b >= head then
        if exists i: index_t do i < len & covers(b, sector_of(a, i)) end then
          queued := queued + 1;
          if !data_complete(b) then
            meets := meets + 1;
            cmds[c].waits[b] := true;
          endif;
        endif;
      endif;
    endfor;
    cmds[c].producer := 0;
    if meets = 1 & (ProducerRule = 0 | queued = 1) then
      for b: cmd_t do
        if cmds[c].waits[b] then
          cmds[c].producer := b;
          cmds[c].waits[b] := false;
        endif;
      endfor;
    endif;
    for i: index_t do
      if i < len then
        cmds[c].expect[i] := golden[sector_of(a, i)];
        cmds[c].src[i] := SrcWait;
        cmds[c].written[i] := false;
      else
        undefine cmds[c].expect[i];
        undefine cmds[c].src[i];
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
    r := cmds[c].data[i];
    assert slots[r.bank][r.slot].state = SlotFilling "fill of a slot that is not filling";
    slots[r.bank][r.slot].version := memory[sector_of(cmds[c].a, i)];
    if cmds[c].op = Copy then
      slots[r.bank][r.slot].state := SlotResultReady;
    else
      slots[r.bank][r.slot].state := SlotSourceValid;
    endif;
    cmds[c].src[i] := SrcInSlot;
    tags[p][t].busy := false;
    undefine tags[p][t].cmd;
    undefine tags[p][t].index;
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
  q: cmd_t;
  i: index_t;
  j: index_t;
  v: visit_t;
  s: slot_t;
  t: tag_t;
  r: ref_rec;
  found: boolean;
  busy: boolean;
  released: array [port_t] of boolean;
  released_ref: array [port_t] of ref_rec;
begin
  progress := false;

  -- walkers pass commands without work at once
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
        if next_visit(cc, cmds[cc].a, fetch_visit[p], p) = MaxLen then
          fetch_ptr[p] := cc + 1;
          fetch_visit[p] := 0;
          progress := true;
        endif;
      endif;
      if wb_ptr[p] = cc & cc <= count then
        if next_visit(cc, cmds[cc].d, wb_visit[p], p) = MaxLen then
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
      if cmds[cc].op = Copy then
        lane_ptr := cc + 1;
        progress := true;
      endif;
    endif;
  endfor;

  oldest := oldest_allocating();
  release_at := frontier();

  -- writeback walkers, in command order behind the frontier; the use ends
  -- at the end of the cycle, so a link checked in this cycle sees the release
  for p: port_t do
    released[p] := false;
    undefine released_ref[p];
    if wb_ptr[p] <= count then
      c := wb_ptr[p];
      v := next_visit(c, cmds[c].d, wb_visit[p], p);
      if c < release_at & write_count[p] < WriteDepth then
        i := v;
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
            released[p] := true;
            released_ref[p] := r;
            undefine cmds[c].data[i];
            wb_visit[p] := v + 1;
            if next_visit(c, cmds[c].d, wb_visit[p], p) = MaxLen then
              wb_ptr[p] := wb_ptr[p] + 1;
              wb_visit[p] := 0;
            endif;
            progress := true;
          endif;
        endif;
      endif;
    endif;
  endfor;

  -- fetch walkers
  for p: port_t do
    if fetch_ptr[p] <= count then
      c := fetch_ptr[p];
      v := next_visit(c, cmds[c].a, fetch_visit[p], p);
      if !source_wait(c) then
        i := v;
        found := false;
        if cmds[c].producer != 0 then
          q := cmds[c].producer;
          if !seen_complete(q) & covers(q, sector_of(cmds[c].a, i)) then
            -- held by the producer: link, or wait until it is data-complete
            found := true;
            if cmds[c].op = Copy & home(q) & !fetch_refused[p] then
              j := cover_index(q, sector_of(cmds[c].a, i));
              fetch_refused[p] := true;
              for sl: slot_t do
                if slots[p][sl].state != SlotFree & slots[p][sl].owner = q
                   & slots[p][sl].index = j then
                  busy := exists x: port_t do released[x] & released_ref[x].bank = p
                                              & released_ref[x].slot = sl end;
                  cover "link refused, slot released in the same cycle" busy;
                  if !busy & cap_ok(p, sl, c, oldest) then
                    slots[p][sl].uses := slots[p][sl].uses + 1;
                    slots[p][sl].linked := true;
                    if CapRule = 2 then
                      slots[p][sl].reader := c;
                    endif;
                    cmds[c].data[i].bank := p;
                    cmds[c].data[i].slot := sl;
                    cmds[c].src[i] := SrcLinked;
                    fetch_refused[p] := false;
                    fetch_visit[p] := i + 1;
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
            slots[p][s].state := SlotFilling;
            slots[p][s].uses := 1;
            slots[p][s].owner := c;
            slots[p][s].index := i;
            cmds[c].data[i].bank := p;
            cmds[c].data[i].slot := s;
            cmds[c].src[i] := SrcReading;
            tags[p][t].busy := true;
            tags[p][t].cmd := c;
            tags[p][t].index := i;
            fetch_visit[p] := i + 1;
            fetch_refused[p] := false;
            progress := true;
          endif;
        endif;
        if next_visit(c, cmds[c].a, fetch_visit[p], p) = MaxLen then
          fetch_ptr[p] := fetch_ptr[p] + 1;
          fetch_visit[p] := 0;
        endif;
      endif;
    endif;
  endfor;

  -- lanes, one sector per cycle, result in place
  if lane_ptr <= count then
    c := lane_ptr;
    if cmds[c].src[lane_index] = SrcInSlot then
      r := cmds[c].data[lane_index];
      if slots[r.bank][r.slot].state = SlotSourceValid then
        assert slots[r.bank][r.slot].owner = c "lanes compute on a slot they do not own";
        assert slots[r.bank][r.slot].version = cmds[c].expect[lane_index] "lanes read a wrong source version";
        slots[r.bank][r.slot].version := c;
        slots[r.bank][r.slot].state := SlotResultReady;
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

  -- writeback uses end
  for p: port_t do
    if released[p] then
      release(released_ref[p]);
    endif;
  endfor;

  -- a linked slot whose owner is data-complete drops its key
  for b: port_t do
    for sl: slot_t do
      if slots[b][sl].owner != 0 then
        if data_complete(slots[b][sl].owner) then
          assert slots[b][sl].linked "owner left a slot that carries no link";
          cover "linked slot outlives its owner" true;
          slots[b][sl].owner := 0;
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
    clear_all();
  endif;
end;

-- every use of a slot is the owner's until its writeback read or a link reader's
function holders(b: port_t; sl: slot_t): uses_t;
var n: uses_t;
begin
  n := 0;
  for c: cmd_t do
    if c >= head & c <= count then
      for i: index_t do
        if i < cmds[c].len & !isundefined(cmds[c].data[i].slot) then
          if cmds[c].data[i].bank = b & cmds[c].data[i].slot = sl then
            n := n + 1;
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
