-- Memory path pipeline, cycle level

const
  LINES: 2;
  LRQ_N: 2;
  STT_N: 2;
  SLOTS: 2;
  WR_MAX: 2;
  OPS: 5;
  REQ_NONE: 0;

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
  req_t: 0..2*LINES;
  rsel_t: 0..SLOTS;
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

  -- Registered RAM read towards the load unit
  rel_valid: boolean;
  rel_lrq: lrq_t;
  rel_data: val_t;

  -- Load unit writeback register waiting for a register-file write grant
  wb_valid: boolean;
  wb_expect: val_t;
  wb_data: val_t;

  -- Slave side
  ar_out: array[slot_t] of boolean;
  wr_out: wr_cnt_t;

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

-- Test whether a recorded entry is still the one recorded
function lrq_alive(i: lrq_t; g: boolean): boolean;
begin
  return lrq[i].valid & lrq[i].gen = g;
end;

function stt_alive(i: stt_t; g: boolean): boolean;
begin
  return stt[i].valid & stt[i].gen = g;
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
    ar_out[s] := false;
  endfor;
  rob_head := 0;
  rob_tail := 0;
  rob_count := 0;
  rel_valid := false;
  undefine rel_lrq;
  undefine rel_data;
  wb_valid := false;
  undefine wb_expect;
  undefine wb_data;
  wr_out := 0;
end;

-- Run one clock cycle with free inputs
ruleset req: req_t; rsel: rsel_t; b_valid: boolean; grant: boolean do
  rule "cycle"
    (req = REQ_NONE | ops < OPS)
    & (rsel = SLOTS | ar_out[rsel])
    & (!b_valid | wr_out > 0)
  ==>
  var rd_ready: boolean;
  var rd_fire: boolean;
  var ren: boolean;
  var ar_fire: boolean;
  var w_fire: boolean;
  var b_fire: boolean;
  var ld_accept: boolean;
  var st_accept: boolean;
  var l: line_t;
  var found: boolean;
  var lidx: lrq_t;
  var sidx: stt_t;
  var p: lrq_t;
  var q: stt_t;
  var gen: boolean;
  var new_rel_data: val_t;
  var new_rel_lrq: lrq_t;
  var slot: slot_t;
  begin
    -- Decide every handshake from the registered state
    rd_ready := !wb_valid | grant;
    rd_fire := rel_valid & rd_ready;
    ren := rob_count > 0 & rob[rob_head].state = S_FULL & (!rel_valid | rd_fire);
    ar_fire := lrq[lrq_issue].valid & !lrq[lrq_issue].issued
               & !lrq[lrq_issue].st_wait & !lrq[lrq_issue].ld_wait
               & rob_count < SLOTS;
    w_fire := stt[stt_send].valid & !stt[stt_send].sent
              & !stt[stt_send].ld_wait & wr_out < WR_MAX;
    b_fire := b_valid;
    -- A full queue takes a load in the cycle its head entry frees, and the
    -- new request reuses that entry
    ld_accept := req != REQ_NONE & req <= LINES & (lrq_count < LRQ_N | rd_fire);
    st_accept := req > LINES & stt_count < STT_N;

    -- Write back the load unit register
    if wb_valid & grant then
      assert wb_data = wb_expect "load data is not the newest older store";
      wb_valid := false;
      undefine wb_expect;
      undefine wb_data;
    endif;

    -- Hand the released transfer to the load unit and free its request
    if rd_fire then
      assert rel_lrq = lrq_head "release out of request order";
      wb_valid := true;
      wb_data := rel_data;
      wb_expect := lrq[lrq_head].expect;
    endif;

    -- Clear waits whose recorded entry has gone
    for i: lrq_t do
      if lrq[i].valid & lrq[i].st_wait then
        if !stt_alive(lrq[i].st_idx, lrq[i].st_gen) then
          lrq[i].st_wait := false;
          undefine lrq[i].st_idx;
          undefine lrq[i].st_gen;
        endif;
      endif;
      if lrq[i].valid & lrq[i].ld_wait then
        if !lrq_alive(lrq[i].ld_idx, lrq[i].ld_gen) then
          lrq[i].ld_wait := false;
          undefine lrq[i].ld_idx;
          undefine lrq[i].ld_gen;
        endif;
      endif;
    endfor;
    for i: stt_t do
      if stt[i].valid & stt[i].ld_wait then
        if !lrq_alive(stt[i].ld_idx, stt[i].ld_gen) then
          stt[i].ld_wait := false;
          undefine stt[i].ld_idx;
          undefine stt[i].ld_gen;
        endif;
      endif;
    endfor;

    -- Accept a request and record its hazards from this cycle's views
    if ld_accept then
      l := req - 1;
      found := false;
      q := stt_head;
      for k: stt_t do
        if stt[q].valid & stt[q].line = l then
          found := true;
          sidx := q;
        endif;
        q := stt_next(q);
      endfor;
      lrq[lrq_tail].st_wait := found;
      if found then
        lrq[lrq_tail].st_idx := sidx;
        lrq[lrq_tail].st_gen := stt[sidx].gen;
      else
        undefine lrq[lrq_tail].st_idx;
        undefine lrq[lrq_tail].st_gen;
      endif;
      found := false;
      p := lrq_head;
      for k: lrq_t do
        if lrq[p].valid & lrq[p].line = l then
          found := true;
          lidx := p;
        endif;
        p := lrq_next(p);
      endfor;
      lrq[lrq_tail].ld_wait := found;
      if found then
        lrq[lrq_tail].ld_idx := lidx;
        lrq[lrq_tail].ld_gen := lrq[lidx].gen;
      else
        undefine lrq[lrq_tail].ld_idx;
        undefine lrq[lrq_tail].ld_gen;
      endif;
      lrq[lrq_tail].line := l;
      lrq[lrq_tail].expect := ref[l];
      lrq[lrq_tail].issued := false;
      ops := ops + 1;
    endif;

    if st_accept then
      l := req - LINES - 1;
      found := false;
      p := lrq_head;
      for k: lrq_t do
        if lrq[p].valid & lrq[p].line = l then
          found := true;
          lidx := p;
        endif;
        p := lrq_next(p);
      endfor;
      stt[stt_tail].ld_wait := found;
      if found then
        stt[stt_tail].ld_idx := lidx;
        stt[stt_tail].ld_gen := lrq[lidx].gen;
      else
        undefine stt[stt_tail].ld_idx;
        undefine stt[stt_tail].ld_gen;
      endif;
      ops := ops + 1;
      stt[stt_tail].line := l;
      stt[stt_tail].data := ops;
      stt[stt_tail].sent := false;
      ref[l] := ops;
    endif;

    -- Read the oldest complete slot from the RAM
    if ren then
      new_rel_data := rob[rob_head].data;
      new_rel_lrq := rob[rob_head].lrq;
    endif;

    -- Slave answers one outstanding read, reading memory now
    if rsel != SLOTS then
      slot := rsel;
      assert rob[slot].state = S_PEND "R without an outstanding AR";
      rob[slot].data := mem[rob[slot].line];
      rob[slot].state := S_FULL;
      ar_out[slot] := false;
    endif;

    -- Issue AR into the next slot
    if ar_fire then
      rob[rob_tail].state := S_PEND;
      rob[rob_tail].lrq := lrq_issue;
      rob[rob_tail].line := lrq[lrq_issue].line;
      ar_out[rob_tail] := true;
      rob_tail := slot_next(rob_tail);
      lrq[lrq_issue].issued := true;
      lrq_issue := lrq_next(lrq_issue);
    endif;

    -- Issue AW and W, performed at the slave right away
    if w_fire then
      mem[stt[stt_send].line] := stt[stt_send].data;
      stt[stt_send].sent := true;
      stt_send := stt_next(stt_send);
    endif;

    -- Update the release register and free the slot it came from
    if ren then
      rel_valid := true;
      rel_data := new_rel_data;
      rel_lrq := new_rel_lrq;
      undefine rob[rob_head];
      rob[rob_head].state := S_FREE;
      rob_head := slot_next(rob_head);
    elsif rd_fire then
      rel_valid := false;
      undefine rel_data;
      undefine rel_lrq;
    endif;

    -- Free the released load request
    if rd_fire then
      gen := lrq[lrq_head].gen;
      if !(ld_accept & lrq_tail = lrq_head) then
        undefine lrq[lrq_head];
      endif;
      lrq[lrq_head].valid := false;
      lrq[lrq_head].gen := gen;
      lrq_head := lrq_next(lrq_head);
    endif;

    -- Free the oldest store on B
    if b_fire then
      assert stt[stt_head].valid & stt[stt_head].sent "B for a store that was not sent";
      gen := stt[stt_head].gen;
      undefine stt[stt_head];
      stt[stt_head].valid := false;
      stt[stt_head].gen := gen;
      stt_head := stt_next(stt_head);
    endif;

    -- Allocate the accepted entries
    if ld_accept then
      lrq[lrq_tail].valid := true;
      lrq[lrq_tail].gen := !lrq[lrq_tail].gen;
      lrq_tail := lrq_next(lrq_tail);
    endif;
    if st_accept then
      stt[stt_tail].valid := true;
      stt[stt_tail].gen := !stt[stt_tail].gen;
      stt_tail := stt_next(stt_tail);
    endif;

    -- Update the counters
    lrq_count := lrq_count + (ld_accept ? 1 : 0) - (rd_fire ? 1 : 0);
    stt_count := stt_count + (st_accept ? 1 : 0) - (b_fire ? 1 : 0);
    rob_count := rob_count + (ar_fire ? 1 : 0) - (ren ? 1 : 0);
    wr_out := wr_out + (w_fire ? 1 : 0) - (b_fire ? 1 : 0);

    -- Start over once everything has drained
    if ops = OPS & lrq_count = 0 & stt_count = 0 & !wb_valid then
      for i: line_t do
        assert mem[i] = ref[i] "final memory differs from program order";
        mem[i] := 0;
        ref[i] := 0;
      endfor;
      ops := 0;
    endif;
  endrule;
endruleset;

-- Check that a slot waits exactly while its read is outstanding
invariant "slot pending with its read"
  forall s: slot_t do
    ar_out[s] = (rob[s].state = S_PEND)
  endforall;

-- Reach a drained state from every state
liveness "drains"
  ops = 0 & lrq_count = 0 & stt_count = 0;
