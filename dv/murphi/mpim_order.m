-- ordering of host accesses, commands and vault responses
-- every access is one sector; values name the arrival that wrote them

const
  NumSectors: 2;
  NumArrivals: 4;

type
  sector_t: 0 .. NumSectors - 1;
  arrival_t: 1 .. NumArrivals;
  count_t: 0 .. NumArrivals;
  value_t: 0 .. NumArrivals;

  kind_t: enum { HostRead, HostWrite, Copy, HaltClear };

  -- host access progress
  host_t: enum { HostHeld, HostIssued, HostDone };

  -- command source progress
  source_t: enum { SrcWait, SrcReading, SrcLinked, SrcHave, SrcFailed };

  -- command destination progress
  dest_t: enum { DstIdle, DstIssued, DstAcked };

  arrival_rec: record
    kind: kind_t;
    sector: sector_t;           -- host sector, or command destination
    source: sector_t;           -- command source
    will_fail: boolean;         -- the vault answers this command's read with an error
    expect: value_t;            -- host read: value by arrival order
    host: host_t;
    run: boolean;
    producer: count_t;          -- youngest older running writer of source at accept, 0 if none
    src: source_t;
    value: value_t;             -- source value held by the command
    dst: dest_t;
    read_out: boolean;          -- a vault read of this arrival is outstanding
    write_out: boolean;         -- a vault write of this arrival is outstanding
    write_value: value_t;
  end;

var
  arrivals: array [arrival_t] of arrival_rec;
  count: count_t;
  golden: array [sector_t] of value_t;
  memory: array [sector_t] of value_t;
  cancel_mode: boolean;         -- implementation state
  golden_cancel: boolean;       -- arrival-order state
  halted: boolean;
  fault_pending: count_t;       -- faulting command whose fault is not yet taken

function is_command(a: arrival_t): boolean;
begin
  return a <= count & arrivals[a].kind = Copy;
end;

function data_complete(a: arrival_t): boolean;
begin
  if arrivals[a].run then
    return arrivals[a].dst = DstAcked;
  else
    return !arrivals[a].read_out;
  endif;
end;

-- the frontier: every older running command has its source without error
function released(c: arrival_t): boolean;
begin
  for b: arrival_t do
    if b <= c & is_command(b) & arrivals[b].run & arrivals[b].src != SrcHave then
      return false;
    endif;
  endfor;
  return true;
end;

function host_may_issue(h: arrival_t): boolean;
var s: sector_t;
begin
  s := arrivals[h].sector;
  for b: arrival_t do
    if b < h then
      if is_command(b) & arrivals[b].run then
        if arrivals[b].sector = s & !data_complete(b) then
          return false;
        endif;
        if arrivals[h].kind = HostWrite & arrivals[b].source = s
           & (arrivals[b].src = SrcWait | arrivals[b].src = SrcReading) then
          return false;
        endif;
      endif;
      if arrivals[b].kind = HostWrite | (arrivals[h].kind = HostWrite & arrivals[b].kind = HostRead) then
        if arrivals[b].sector = s & arrivals[b].host != HostDone then
          return false;
        endif;
      endif;
    endif;
  endfor;
  return true;
end;

-- earlier host accesses that a command's access to sector s must wait for
function host_clear(c: arrival_t; s: sector_t; writing: boolean): boolean;
begin
  for b: arrival_t do
    if b < c & b <= count then
      if arrivals[b].kind = HostWrite | (writing & arrivals[b].kind = HostRead) then
        if arrivals[b].sector = s & arrivals[b].host != HostDone then
          return false;
        endif;
      endif;
    endif;
  endfor;
  return true;
end;

-- a host write to the source arrived between the producer and the reader
function write_between(c: arrival_t): boolean;
var p: count_t;
begin
  p := arrivals[c].producer;
  for b: arrival_t do
    if b > p & b < c then
      if arrivals[b].kind = HostWrite then
        if arrivals[b].sector = arrivals[c].source then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function may_link(c: arrival_t): boolean;
var p: count_t;
begin
  p := arrivals[c].producer;
  return p != 0 & arrivals[p].run & !data_complete(p) & !write_between(c);
end;

-- reads from memory wait for the producer when it cannot be linked
function may_read(c: arrival_t): boolean;
var p: count_t;
begin
  p := arrivals[c].producer;
  if p != 0 & arrivals[p].run & !data_complete(p) then
    return false;
  endif;
  return host_clear(c, arrivals[c].source, false);
end;

procedure cancel_from(f: arrival_t);
begin
  for b: arrival_t do
    if b >= f & is_command(b) then
      arrivals[b].run := false;
    endif;
  endfor;
  cancel_mode := true;
  fault_pending := f;
end;

startstate
begin
  count := 0;
  for s: sector_t do
    golden[s] := 0;
    memory[s] := 0;
  endfor;
  cancel_mode := false;
  golden_cancel := false;
  halted := false;
  fault_pending := 0;
  for a: arrival_t do
    undefine arrivals[a];
  endfor;
end;

-- arrivals, in host port order
ruleset s: sector_t do
  rule "host read arrives"
    count < NumArrivals
  ==>
  begin
    count := count + 1;
    arrivals[count].kind := HostRead;
    arrivals[count].sector := s;
    arrivals[count].expect := golden[s];
    arrivals[count].host := HostHeld;
    arrivals[count].run := false;
    arrivals[count].read_out := false;
    arrivals[count].write_out := false;
  end;

  rule "host write arrives"
    count < NumArrivals
  ==>
  begin
    count := count + 1;
    arrivals[count].kind := HostWrite;
    arrivals[count].sector := s;
    arrivals[count].host := HostHeld;
    arrivals[count].run := false;
    arrivals[count].read_out := false;
    arrivals[count].write_out := false;
    golden[s] := count;
  end;
endruleset;

-- whether a source written by a queued command is read or forwarded is
-- free, so read errors are placed only on sectors that no command writes
function written_by_command(s: sector_t): boolean;
begin
  for b: arrival_t do
    if is_command(b) then
      if arrivals[b].sector = s then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

ruleset src: sector_t; dst: sector_t; fail: boolean do
  rule "copy arrives"
    count < NumArrivals & (!fail | !written_by_command(src))
  ==>
  var p: count_t;
  begin
    count := count + 1;
    arrivals[count].kind := Copy;
    arrivals[count].sector := dst;
    arrivals[count].source := src;
    arrivals[count].will_fail := fail;
    arrivals[count].run := !cancel_mode;
    arrivals[count].src := SrcWait;
    arrivals[count].dst := DstIdle;
    arrivals[count].read_out := false;
    arrivals[count].write_out := false;
    p := 0;
    for b: arrival_t do
      if b < count & is_command(b) & arrivals[b].run & arrivals[b].sector = src then
        p := b;
      endif;
    endfor;
    arrivals[count].producer := p;
    if !golden_cancel then
      if fail then
        golden_cancel := true;
      else
        golden[dst] := golden[src];
      endif;
    endif;
  end;
endruleset;

-- software clears HALTED only after reading it set
rule "halt clear arrives"
  count < NumArrivals & halted
==>
begin
  count := count + 1;
  arrivals[count].kind := HaltClear;
  arrivals[count].run := false;
  arrivals[count].host := HostDone;
  arrivals[count].read_out := false;
  arrivals[count].write_out := false;
  halted := false;
  cancel_mode := false;
  golden_cancel := false;
end;

-- host port
ruleset h: arrival_t do
  rule "host access issues"
    h <= count & (arrivals[h].kind = HostRead | arrivals[h].kind = HostWrite)
    & arrivals[h].host = HostHeld & host_may_issue(h)
  ==>
  begin
    arrivals[h].host := HostIssued;
    if arrivals[h].kind = HostRead then
      arrivals[h].read_out := true;
    else
      arrivals[h].write_out := true;
      arrivals[h].write_value := h;
    endif;
  end;
endruleset;

-- engine fetch and links
ruleset c: arrival_t do
  rule "command links its source"
    is_command(c) & arrivals[c].run & arrivals[c].src = SrcWait & may_link(c)
  ==>
  begin
    arrivals[c].src := SrcLinked;
  end;

  rule "linked source becomes ready"
    is_command(c) & arrivals[c].run & arrivals[c].src = SrcLinked
    & arrivals[arrivals[c].producer].src = SrcHave
  ==>
  begin
    arrivals[c].value := arrivals[arrivals[c].producer].value;
    arrivals[c].src := SrcHave;
  end;

  rule "command reads its source"
    is_command(c) & arrivals[c].run & arrivals[c].src = SrcWait & !may_link(c) & may_read(c)
  ==>
  begin
    arrivals[c].src := SrcReading;
    arrivals[c].read_out := true;
  end;

  rule "command writes its destination"
    is_command(c) & arrivals[c].run & arrivals[c].src = SrcHave & arrivals[c].dst = DstIdle
    & released(c) & host_clear(c, arrivals[c].sector, true)
    & forall b: arrival_t do
        !(b < c & is_command(b) & arrivals[b].run & arrivals[b].sector = arrivals[c].sector
          & arrivals[b].dst = DstIdle)
      end
  ==>
  begin
    arrivals[c].dst := DstIssued;
    arrivals[c].write_out := true;
    arrivals[c].write_value := arrivals[c].value;
  end;

endruleset;

rule "fault taken"
  fault_pending != 0 & !halted
  & forall b: arrival_t do !(b < fault_pending & is_command(b) & !data_complete(b)) end
==>
begin
  halted := true;
  fault_pending := 0;
end;

-- vault: requests are served in any order, except that engine writes to
-- one sector keep command order, because the writeback of a port issues in
-- command order under one AWID
ruleset a: arrival_t do
  rule "vault serves a read"
    a <= count & arrivals[a].read_out
  ==>
  begin
    arrivals[a].read_out := false;
    if arrivals[a].kind = HostRead then
      assert arrivals[a].host = HostIssued "unexpected host read data";
      assert memory[arrivals[a].sector] = arrivals[a].expect "host read sees a value out of order";
      arrivals[a].host := HostDone;
    else
      assert arrivals[a].src = SrcReading "unexpected command read data";
      -- an error on a read of a command that no longer runs is dropped
      if arrivals[a].will_fail & arrivals[a].run then
        arrivals[a].src := SrcFailed;
        cancel_from(a);
      elsif arrivals[a].run then
        arrivals[a].value := memory[arrivals[a].source];
        arrivals[a].src := SrcHave;
      else
        arrivals[a].src := SrcWait;
      endif;
    endif;
  end;

  rule "vault serves a write"
    a <= count & arrivals[a].write_out
    & forall b: arrival_t do
        !(b < a & is_command(b) & arrivals[b].write_out & arrivals[b].sector = arrivals[a].sector
          & arrivals[a].kind = Copy)
      end
  ==>
  begin
    arrivals[a].write_out := false;
    memory[arrivals[a].sector] := arrivals[a].write_value;
    if arrivals[a].kind = HostWrite then
      assert arrivals[a].host = HostIssued "unexpected host write response";
      arrivals[a].host := HostDone;
    else
      assert arrivals[a].dst = DstIssued "unexpected command write response";
      assert arrivals[a].run "a cancelled command wrote";
      arrivals[a].dst := DstAcked;
    endif;
  end;
endruleset;

-- the run is over when every arrival is done
rule "quiescent"
  count = NumArrivals
  & forall a: arrival_t do
      (arrivals[a].kind = HaltClear)
      | ((arrivals[a].kind = HostRead | arrivals[a].kind = HostWrite) & arrivals[a].host = HostDone)
      | (arrivals[a].kind = Copy & data_complete(a))
    end
  & fault_pending = 0
==>
begin
  for s: sector_t do
    assert memory[s] = golden[s] "final image differs from arrival order";
  endfor;
  count := 0;
  for s: sector_t do
    golden[s] := 0;
    memory[s] := 0;
  endfor;
  cancel_mode := false;
  golden_cancel := false;
  halted := false;
  fault_pending := 0;
  for b: arrival_t do
    undefine arrivals[b];
  endfor;
end;
