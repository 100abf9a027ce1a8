-- Memory ordering, message level

const
  LINES: 2;
  LRQ_N: 2;
  STT_N: 2;
  SLOTS: 2;
  WR_MAX: 2;
  OPS: 6;
  -- Clear a hazard wait as soon as the recorded entry frees. With false, the
  -- wait is re-evaluated against the entry's index and generation bit only.
  STICKY_WAIT: true;

type
  line_t: 0..LINES-1;
  val_t: 0..OPS;
  op_t: 0..OPS;
  lrq_t: 0..LRQ_N-1;
  lrq_cnt_t: 0..LRQ_N;
  stt_t: 0..STT_N-1;
  stt_cnt_t: 0..STT_N;
  slot_t: 0..SLOTS-1;
  slot_cnt_t: 0..SLOTS;
  wr_cnt_t: 0..WR_MAX;
  slot_state_t: enum { S_FREE, S_PEND, S_FULL };

  lrq_entry_t: record
    valid: boolean;
    gen: boolean;
    line: line_t;
    expect: val_t;
    st_wait: boolean;
    st_idx: stt_t;
    st_gen: boolean;
    ld_wait: boolean;
    ld_idx: lrq_t;
    ld_gen: boolean;
    issued: boolean;
  end;

  stt_entry_t: record
    valid: boolean;
    gen: boolean;
    line: line_t;
    data: val_t;
    ld_wait: boolean;
    ld_idx: lrq_t;
    ld_gen: boolean;
    sent: boolean;
  end;

  slot_entry_t: record
    state: slot_state_t;
    lrq: lrq_t;
    data: val_t;
  end;

  -- One read burst per ID inside the slave, and its R message
  ar_entry_t: record
    valid: boolean;
    line: line_t;
  end;
  r_msg_t: record
    valid: boolean;
    data: val_t;
  end;

  w_entry_t: record
    line: line_t;
    data: val_t;
  end;

var
  mem: array[line_t] of val_t;
  ref: array[line_t] of val_t;
  ops: op_t;

  lrq: array[lrq_t] of lrq_entry_t;
  lrq_head: lrq_t;
  lrq_tail: lrq_t;
  lrq_issue: lrq_t;
  lrq_count: lrq_cnt_t;

  stt: array[stt_t] of stt_entry_t;
  stt_head: stt_t;
  stt_tail: stt_t;
  stt_send: stt_t;
  stt_count: stt_cnt_t;

  rob: array[slot_t] of slot_entry_t;
  rob_head: slot_t;
  rob_tail: slot_t;
  rob_count: slot_cnt_t;

  ar: array[slot_t] of ar_entry_t;
  r: array[slot_t] of r_msg_t;
  wq: array[0..WR_MAX-1] of w_entry_t;
  wq_count: wr_cnt_t;
  b_count: wr_cnt_t;
  wr_count: wr_cnt_t;

-- Advance circular pointers
function lrq_next(i: lrq_t): lrq_t;
begin
  if i = LRQ_N - 1 then return 0; else return i + 1; endif;
end;

function stt_next(i: stt_t): stt_t;
begin
  if i = STT_N - 1 then return 0; else return i + 1; endif;
end;

function slot_next(i: slot_t): slot_t;
begin
  if i = SLOTS - 1 then return 0; else return i + 1; endif;
end;

-- Evaluate hazard waits
function load_blocked(i: lrq_t): boolean;
var blocked: boolean;
begin
  blocked := false;
  if lrq[i].st_wait then
    if STICKY_WAIT then
      blocked := true;
    elsif stt[lrq[i].st_idx].valid & stt[lrq[i].st_idx].gen = lrq[i].st_gen then
      blocked := true;
    endif;
  endif;
  if lrq[i].ld_wait then
    if STICKY_WAIT then
      blocked := true;
    elsif lrq[lrq[i].ld_idx].valid & lrq[lrq[i].ld_idx].gen = lrq[i].ld_gen then
      blocked := true;
    endif;
  endif;
  return blocked;
end;

function store_blocked(i: stt_t): boolean;
begin
  if !stt[i].ld_wait then return false; endif;
  if STICKY_WAIT then return true; endif;
  return lrq[stt[i].ld_idx].valid & lrq[stt[i].ld_idx].gen = stt[i].ld_gen;
end;

-- Count slots in use
function busy_slots(): slot_cnt_t;
var n: slot_cnt_t;
begin
  n := 0;
  for s: slot_t do
    if rob[s].state != S_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- Find the youngest pending load of a line
procedure youngest_load(l: line_t; var found: boolean; var idx: lrq_t);
var p: lrq_t;
begin
  found := false;
  p := lrq_head;
  for k: lrq_t do
    if lrq[p].valid & lrq[p].line = l then
      found := true;
      idx := p;
    endif;
    p := lrq_next(p);
  endfor;
end;

-- Find the youngest valid store-table entry of a line
procedure youngest_store(l: line_t; var found: boolean; var idx: stt_t);
var p: stt_t;
begin
  found := false;
  p := stt_head;
  for k: stt_t do
    if stt[p].valid & stt[p].line = l then
      found := true;
      idx := p;
    endif;
    p := stt_next(p);
  endfor;
end;

-- Free a load request and clear the waits that name it
procedure free_load(i: lrq_t);
var gen: boolean;
begin
  if STICKY_WAIT then
    for k: lrq_t do
      if lrq[k].valid & lrq[k].ld_wait then
        if lrq[k].ld_idx = i then
          lrq[k].ld_wait := false;
          undefine lrq[k].ld_idx;
          undefine lrq[k].ld_gen;
        endif;
      endif;
    endfor;
    for k: stt_t do
      if stt[k].valid & stt[k].ld_wait then
        if stt[k].ld_idx = i then
          stt[k].ld_wait := false;
          undefine stt[k].ld_idx;
          undefine stt[k].ld_gen;
        endif;
      endif;
    endfor;
  endif;
  gen := lrq[i].gen;
  undefine lrq[i];
  lrq[i].valid := false;
  lrq[i].gen := gen;
end;

-- Free a store-table entry and clear the waits that name it
procedure free_store(i: stt_t);
var gen: boolean;
begin
  if STICKY_WAIT then
    for k: lrq_t do
      if lrq[k].valid & lrq[k].st_wait then
        if lrq[k].st_idx = i then
          lrq[k].st_wait := false;
          undefine lrq[k].st_idx;
          undefine lrq[k].st_gen;
        endif;
      endif;
    endfor;
  endif;
  gen := stt[i].gen;
  undefine stt[i];
  stt[i].valid := false;
  stt[i].gen := gen;
end;

startstate "reset"
begin
  for l: line_t do
    mem[l] := 0;
    ref[l] := 0;
  endfor;
  ops := 0;
  for i: lrq_t do
    undefine lrq[i];
    lrq[i].valid := false;
    lrq[i].gen := false;
  endfor;
  lrq_head := 0;
  lrq_tail := 0;
  lrq_issue := 0;
  lrq_count := 0;
  for i: stt_t do
    undefine stt[i];
    stt[i].valid := false;
    stt[i].gen := false;
  endfor;
  stt_head := 0;
  stt_tail := 0;
  stt_send := 0;
  stt_count := 0;
  for s: slot_t do
    undefine rob[s];
    rob[s].state := S_FREE;
    undefine ar[s];
    ar[s].valid := false;
    undefine r[s];
    r[s].valid := false;
  endfor;
  rob_head := 0;
  rob_tail := 0;
  rob_count := 0;
  undefine wq;
  wq_count := 0;
  b_count := 0;
  wr_count := 0;
end;

-- Accept a vector load request
ruleset l: line_t do
  rule "vector load request"
    ops < OPS & lrq_count < LRQ_N
  ==>
  var found_st: boolean;
  var sidx: stt_t;
  var found_ld: boolean;
  var lidx: lrq_t;
  begin
    youngest_store(l, found_st, sidx);
    youngest_load(l, found_ld, lidx);
    lrq[lrq_tail].valid := true;
    lrq[lrq_tail].gen := !lrq[lrq_tail].gen;
    lrq[lrq_tail].line := l;
    lrq[lrq_tail].expect := ref[l];
    lrq[lrq_tail].issued := false;
    lrq[lrq_tail].st_wait := found_st;
    if found_st then
      lrq[lrq_tail].st_idx := sidx;
      lrq[lrq_tail].st_gen := stt[sidx].gen;
    endif;
    lrq[lrq_tail].ld_wait := found_ld;
    if found_ld then
      lrq[lrq_tail].ld_idx := lidx;
      lrq[lrq_tail].ld_gen := lrq[lidx].gen;
    endif;
    lrq_tail := lrq_next(lrq_tail);
    lrq_count := lrq_count + 1;
    ops := ops + 1;
  endrule;
endruleset;

-- Accept a vector store request
ruleset l: line_t do
  rule "vector store request"
    ops < OPS & stt_count < STT_N
  ==>
  var found_ld: boolean;
  var lidx: lrq_t;
  begin
    youngest_load(l, found_ld, lidx);
    ops := ops + 1;
    stt[stt_tail].valid := true;
    stt[stt_tail].gen := !stt[stt_tail].gen;
    stt[stt_tail].line := l;
    stt[stt_tail].data := ops;
    stt[stt_tail].sent := false;
    stt[stt_tail].ld_wait := found_ld;
    if found_ld then
      stt[stt_tail].ld_idx := lidx;
      stt[stt_tail].ld_gen := lrq[lidx].gen;
    endif;
    ref[l] := ops;
    stt_tail := stt_next(stt_tail);
    stt_count := stt_count + 1;
  endrule;
endruleset;

-- Run a scalar access behind the query port
ruleset l: line_t; is_store: boolean do
  rule "scalar access"
    ops < OPS
  ==>
  var hit: boolean;
  begin
    hit := false;
    for k: stt_t do
      if stt[k].valid & stt[k].line = l then hit := true; endif;
    endfor;
    if is_store then
      for k: lrq_t do
        if lrq[k].valid & lrq[k].line = l then hit := true; endif;
      endfor;
    endif;
    if !hit then
      ops := ops + 1;
      if is_store then
        mem[l] := ops;
        ref[l] := ops;
      else
        assert mem[l] = ref[l] "scalar load read stale data";
      endif;
    endif;
  endrule;
endruleset;

-- Issue AR in request order when a slot is free
rule "issue AR"
  lrq[lrq_issue].valid & !lrq[lrq_issue].issued & !load_blocked(lrq_issue)
  & rob_count < SLOTS
==>
begin
  rob[rob_tail].state := S_PEND;
  rob[rob_tail].lrq := lrq_issue;
  assert !ar[rob_tail].valid "AR on a busy ID";
  ar[rob_tail].valid := true;
  ar[rob_tail].line := lrq[lrq_issue].line;
  lrq[lrq_issue].issued := true;
  rob_tail := slot_next(rob_tail);
  rob_count := rob_count + 1;
  lrq_issue := lrq_next(lrq_issue);
end;

-- Answer any ID from the slave
ruleset s: slot_t do
  rule "slave R"
    ar[s].valid & !r[s].valid
  ==>
  begin
    r[s].valid := true;
    r[s].data := mem[ar[s].line];
    undefine ar[s];
    ar[s].valid := false;
  endrule;
endruleset;

-- Receive an R beat into its slot
ruleset s: slot_t do
  rule "receive R"
    r[s].valid
  ==>
  begin
    assert rob[s].state = S_PEND "R without an outstanding AR";
    rob[s].state := S_FULL;
    rob[s].data := r[s].data;
    undefine r[s];
    r[s].valid := false;
  endrule;
endruleset;

-- Release the oldest slot to the load unit
rule "release"
  rob_count > 0 & rob[rob_head].state = S_FULL
==>
begin
  assert rob[rob_head].lrq = lrq_head "release out of request order";
  assert rob[rob_head].data = lrq[lrq_head].expect "load data is not the newest older store";
  free_load(lrq_head);
  lrq_head := lrq_next(lrq_head);
  lrq_count := lrq_count - 1;
  undefine rob[rob_head];
  rob[rob_head].state := S_FREE;
  rob_head := slot_next(rob_head);
  rob_count := rob_count - 1;
end;

-- Issue AW and W in store order
rule "issue write"
  stt[stt_send].valid & !stt[stt_send].sent & !store_blocked(stt_send)
  & wr_count < WR_MAX
==>
begin
  wq[wq_count].line := stt[stt_send].line;
  wq[wq_count].data := stt[stt_send].data;
  wq_count := wq_count + 1;
  wr_count := wr_count + 1;
  stt[stt_send].sent := true;
  stt_send := stt_next(stt_send);
end;

-- Perform the oldest write and return B
rule "slave B"
  wq_count > 0
==>
begin
  mem[wq[0].line] := wq[0].data;
  for k: 0..WR_MAX-1 do
    if k + 1 < wq_count then
      wq[k] := wq[k + 1];
    endif;
  endfor;
  undefine wq[wq_count - 1];
  wq_count := wq_count - 1;
  b_count := b_count + 1;
end;

-- Free the oldest store-table entry on B
rule "receive B"
  b_count > 0
==>
begin
  assert wr_count > 0 "B without an outstanding write";
  assert stt[stt_head].valid & stt[stt_head].sent "B for a store that was not sent";
  b_count := b_count - 1;
  wr_count := wr_count - 1;
  free_store(stt_head);
  stt_head := stt_next(stt_head);
  stt_count := stt_count - 1;
end;

-- Start over once everything has drained
rule "drained"
  ops = OPS & lrq_count = 0 & stt_count = 0 & wr_count = 0
==>
begin
  for l: line_t do
    assert mem[l] = ref[l] "final memory differs from program order";
  endfor;
  ops := 0;
  for l: line_t do
    mem[l] := 0;
    ref[l] := 0;
  endfor;
end;

-- Check the counters against the tables
invariant "counters match the tables"
  busy_slots() = rob_count
  & (forall s: slot_t do ar[s].valid -> rob[s].state = S_PEND endforall)
  & (forall s: slot_t do r[s].valid -> rob[s].state = S_PEND endforall);
