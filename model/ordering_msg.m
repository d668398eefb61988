-- Host and scheduler ordering rules, message level

const
  LINES: 2;
  SLOTS: 2;
  TAGS: 2;
  WRITES: 2;
  READ_LINES: 2;
  SCRUBS: 1;
  FAULTS: 1;
  JUNK: 7;
  HOT: LINES-1;

type
  line_t: 0..LINES-1;
  burst_len_t: 1..LINES;
  slot_t: 0..SLOTS-1;
  tag_t: 0..TAGS-1;
  rtag_t: 0..TAGS+SLOTS-1;
  half_t: 0..1;
  value_t: 0..7;
  write_t: 1..WRITES;
  write_count_t: 0..WRITES;
  read_count_t: 0..READ_LINES;
  fwd_count_t: 0..TAGS;
  pipe_count_t: 0..TAGS+SLOTS;
  data_t: array [half_t] of value_t;
  strobe_t: array [half_t] of boolean;

  slot_state_t: enum { SLOT_FREE, SLOT_LIVE, SLOT_WAIT_FWD };
  merge_t: enum { MERGE_NONE, MERGE_QUEUED, MERGE_ISSUED, MERGE_OK, MERGE_CLEAN, MERGE_FAILED };
  read_state_t: enum { READ_FREE, READ_FWD, READ_QUEUED, READ_ISSUED };
  resp_t: enum { B_NONE, B_WAIT, B_OKAY, B_SLVERR };
  status_t: enum { ST_CLEAN, ST_CORRECTED, ST_UNCORR };

  slot_rec_t: record
    state: slot_state_t;
    line: line_t;
    strobe: strobe_t;
    data: data_t;
    merge: merge_t;
    scrub: boolean;
    fwd: fwd_count_t;
    war: array [tag_t] of boolean;
    cancel: boolean;
  end;

  read_rec_t: record
    state: read_state_t;
    line: line_t;
    source: slot_t;
    expect: data_t;
    may_poison: boolean;
  end;

  return_t: record
    index: rtag_t;
    status: status_t;
    data: data_t;
  end;

var
  -- AXI side
  burst_valid: boolean;
  burst_next: line_t;
  burst_left: 0..LINES;
  burst_may_poison: array [line_t] of boolean;
  w_valid: boolean;
  w_line: line_t;
  w_strobe: strobe_t;
  scrub_valid: boolean;
  scrub_line: line_t;

  -- host
  slots: array [slot_t] of slot_rec_t;
  reads: array [tag_t] of read_rec_t;
  write_slot: array [write_t] of slot_t;
  bresp: array [write_t] of resp_t;

  -- scheduler and PHY
  sched_rd: array [rtag_t] of boolean;
  sched_wr: array [slot_t] of boolean;
  locked: array [slot_t] of boolean;
  pipe: array [0..TAGS+SLOTS-1] of return_t;
  pipe_count: pipe_count_t;

  -- DRAM
  dram: array [line_t] of data_t;
  bad: array [line_t] of boolean;

  -- reference
  golden: array [line_t] of data_t;
  last_writer: array [line_t] of array [half_t] of write_count_t;
  writes_done: write_count_t;
  reads_done: read_count_t;
  scrubs_done: 0..SCRUBS;
  faults_done: 0..FAULTS;

-- Helpers

function full(strobe: strobe_t): boolean;
begin
  return strobe[0] & strobe[1];
end;

-- Live slot that a new read or write of the line meets, or -1
function match(line: line_t): -1..SLOTS-1;
begin
  for s: slot_t do
    if slots[s].state = SLOT_LIVE & slots[s].line = line & !slots[s].cancel then
      return s;
    end;
  end;
  return -1;
end;

function free_slot(): -1..SLOTS-1;
begin
  for s: slot_t do
    if slots[s].state = SLOT_FREE then
      return s;
    end;
  end;
  return -1;
end;

function free_tag(): -1..TAGS-1;
begin
  for t: tag_t do
    if reads[t].state = READ_FREE then
      return t;
    end;
  end;
  return -1;
end;

-- Forwards hold a beat only while their slot is unissued
function forward_pending(line: line_t): boolean;
begin
  return exists s: slot_t do
    slots[s].state = SLOT_LIVE & slots[s].line = line & slots[s].fwd > 0
  end;
end;

function war_clear(s: slot_t): boolean;
begin
  return forall t: tag_t do !slots[s].war[t] end;
end;

function eligible(s: slot_t): boolean;
begin
  return slots[s].state = SLOT_LIVE & !slots[s].cancel
       & (slots[s].merge = MERGE_NONE | slots[s].merge = MERGE_OK)
       & war_clear(s);
end;

-- A beat coalesces into a chosen WR's slot too, because the issue step
-- takes every beat accepted before it
function w_held(): boolean;
begin
  return forward_pending(w_line) | match(w_line) < 0 & free_slot() < 0;
end;

function quiescent(): boolean;
begin
  return !burst_valid & !w_valid & !scrub_valid & pipe_count = 0
       & (forall s: slot_t do slots[s].state = SLOT_FREE & !sched_wr[s] & !locked[s] end)
       & (forall t: tag_t do reads[t].state = READ_FREE end)
       & (forall r: rtag_t do !sched_rd[r] end);
end;

procedure free_slot_entry(s: slot_t);
begin
  for w: write_t do
    assert !(bresp[w] = B_WAIT & write_slot[w] = s) "slot freed under a waiting response";
  end;
  undefine slots[s];
  slots[s].state := SLOT_FREE;
  slots[s].fwd := 0;
  slots[s].cancel := false;
  slots[s].scrub := false;
  slots[s].merge := MERGE_NONE;
  for t: tag_t do slots[s].war[t] := false; end;
end;

procedure settle_responses(s: slot_t; resp: resp_t);
begin
  for w: write_t do
    if bresp[w] = B_WAIT & write_slot[w] = s then
      bresp[w] := resp;
    end;
  end;
end;

procedure complete_read(t: tag_t; poison: boolean; data: data_t);
begin
  if poison then
    assert reads[t].may_poison "read poisoned without a fault";
  else
    assert data = reads[t].expect "read returned data other than the last write";
  end;
  undefine reads[t];
  reads[t].state := READ_FREE;
end;

-- A slot marked for cancel takes no new forwards and is dropped once its
-- last forward has copied
procedure try_cancel(s: slot_t);
begin
  if slots[s].merge = MERGE_FAILED | slots[s].merge = MERGE_CLEAN then
    slots[s].cancel := true;
  end;
end;

-- AXI and scrub stimulus

ruleset first: line_t; len: burst_len_t do
  rule "AR accept"
    !burst_valid & reads_done + len <= READ_LINES & first + len <= LINES
  ==>
  begin
    burst_valid := true;
    burst_next := first;
    burst_left := len;
    for l: line_t do
      if l >= first & l < first + len then
        burst_may_poison[l] := bad[l];
      end;
    end;
    reads_done := reads_done + len;
  end;
end;

ruleset a: boolean; b: boolean do
  rule "W present"
    !w_valid & writes_done < WRITES & (a | b)
  ==>
  begin
    w_valid := true;
    w_line := HOT;
    w_strobe[0] := a;
    w_strobe[1] := b;
  end;
end;

rule "scrub request"
    !scrub_valid & scrubs_done < SCRUBS
  ==>
  begin
    scrub_valid := true;
    scrub_line := HOT;
    scrubs_done := scrubs_done + 1;
  end;

rule "DRAM fault"
    faults_done < FAULTS & !bad[HOT]
  ==>
  const line: HOT;
  begin
    bad[line] := true;
    faults_done := faults_done + 1;
    burst_may_poison[line] := true;
    for t: tag_t do
      if reads[t].state != READ_FREE & reads[t].line = line then
        reads[t].may_poison := true;
      end;
    end;
  end;

-- Host: reads

-- A read line is ordered when it gets its tag. While a W beat waits on a
-- forward count, no new read of its line is tagged.
rule "split"
  burst_valid & free_tag() >= 0
  & !(w_valid & w_line = burst_next & forward_pending(w_line))
==>
var t: tag_t; s: -1..SLOTS-1; line: line_t;
begin
  t := free_tag();
  line := burst_next;
  reads[t].line := line;
  reads[t].expect := golden[line];
  reads[t].may_poison := burst_may_poison[line];
  s := match(line);
  if s >= 0 then
    reads[t].state := READ_FWD;
    reads[t].source := s;
    slots[s].fwd := slots[s].fwd + 1;
  else
    reads[t].state := READ_QUEUED;
    sched_rd[t] := true;
  end;
  burst_left := burst_left - 1;
  if burst_left = 0 then
    burst_valid := false;
    undefine burst_next;
    undefine burst_may_poison;
  else
    burst_next := burst_next + 1;
  end;
end;

ruleset t: tag_t do
  rule "forward copy"
    reads[t].state = READ_FWD
    & slots[reads[t].source].merge != MERGE_QUEUED
    & slots[reads[t].source].merge != MERGE_ISSUED
  ==>
  var s: slot_t;
  begin
    s := reads[t].source;
    complete_read(t, slots[s].merge = MERGE_FAILED, slots[s].data);
    slots[s].fwd := slots[s].fwd - 1;
    if slots[s].state = SLOT_WAIT_FWD & slots[s].fwd = 0 then
      free_slot_entry(s);
    end;
  end;
end;

-- Host: writes

rule "W accept"
  w_valid & !w_held()
==>
var s: -1..SLOTS-1; id: write_t;
begin
  writes_done := writes_done + 1;
  id := writes_done;
  for h: half_t do
    if w_strobe[h] then
      golden[w_line][h] := id;
      last_writer[w_line][h] := id;
    end;
  end;

  s := match(w_line);
  if s >= 0 then
    -- coalesce
    for h: half_t do
      if w_strobe[h] then
        slots[s].strobe[h] := true;
        slots[s].data[h] := id;
      end;
    end;
    slots[s].scrub := false;
    for t: tag_t do
      if reads[t].state = READ_QUEUED & reads[t].line = w_line then
        slots[s].war[t] := true;
      end;
    end;
    write_slot[id] := s;
    assert slots[s].merge != MERGE_FAILED & slots[s].merge != MERGE_CLEAN "coalesce into a slot being cancelled";
    if full(w_strobe) | slots[s].merge = MERGE_NONE | slots[s].merge = MERGE_OK then
      bresp[id] := B_OKAY;
    else
      bresp[id] := B_WAIT;
    end;
  else
    s := free_slot();
    slots[s].state := SLOT_LIVE;
    slots[s].line := w_line;
    slots[s].strobe := w_strobe;
    for h: half_t do
      slots[s].data[h] := w_strobe[h] ? id : JUNK;
    end;
    slots[s].scrub := false;
    slots[s].fwd := 0;
    slots[s].cancel := false;
    for t: tag_t do
      slots[s].war[t] := reads[t].state = READ_QUEUED & reads[t].line = w_line;
    end;
    write_slot[id] := s;
    sched_wr[s] := true;
    if full(w_strobe) then
      slots[s].merge := MERGE_NONE;
      bresp[id] := B_OKAY;
    else
      slots[s].merge := MERGE_QUEUED;
      sched_rd[TAGS + s] := true;
      bresp[id] := B_WAIT;
    end;
  end;

  w_valid := false;
  undefine w_line;
  undefine w_strobe;
end;

-- A scrub request that meets a slot of its line is absorbed, because that
-- slot rewrites the whole line with a fresh codeword
rule "scrub accept"
  scrub_valid
  & (match(scrub_line) >= 0 | forward_pending(scrub_line) | free_slot() >= 0)
==>
var s: -1..SLOTS-1;
begin
  if match(scrub_line) < 0 & !forward_pending(scrub_line) then
    s := free_slot();
    slots[s].state := SLOT_LIVE;
    slots[s].line := scrub_line;
    slots[s].strobe[0] := false;
    slots[s].strobe[1] := false;
    slots[s].data[0] := JUNK;
    slots[s].data[1] := JUNK;
    slots[s].scrub := true;
    slots[s].fwd := 0;
    slots[s].cancel := false;
    for t: tag_t do
      slots[s].war[t] := reads[t].state = READ_QUEUED & reads[t].line = scrub_line;
    end;
    slots[s].merge := MERGE_QUEUED;
    sched_wr[s] := true;
    sched_rd[TAGS + s] := true;
  end;
  scrub_valid := false;
  undefine scrub_line;
end;

-- Host: issue broadcast and read returns

procedure host_rd_issued(r: rtag_t);
var s: slot_t;
begin
  if r < TAGS then
    if reads[r].state != READ_QUEUED then
      error "RD issue for a tag that is not queued";
    end;
    reads[r].state := READ_ISSUED;
    for x: slot_t do
      slots[x].war[r] := false;
    end;
  else
    s := r - TAGS;
    if slots[s].state != SLOT_LIVE | slots[s].merge != MERGE_QUEUED then
      error "merge RD issue for a slot that does not wait for it";
    end;
    slots[s].merge := MERGE_ISSUED;
  end;
end;

procedure host_return(r: rtag_t; status: status_t; data: data_t);
var s: slot_t;
begin
  if r < TAGS then
    if reads[r].state != READ_ISSUED then
      error "read return for a tag without an issued RD";
    end;
    complete_read(r, status = ST_UNCORR, data);
  else
    s := r - TAGS;
    if slots[s].state != SLOT_LIVE | slots[s].merge != MERGE_ISSUED then
      error "merge return for a slot that does not wait for it";
    end;
    if status = ST_UNCORR then
      if full(slots[s].strobe) then
        slots[s].merge := MERGE_OK;
        settle_responses(s, B_OKAY);
      else
        slots[s].merge := MERGE_FAILED;
        settle_responses(s, B_SLVERR);
      end;
    else
      for h: half_t do
        if !slots[s].strobe[h] then
          slots[s].data[h] := data[h];
        end;
      end;
      if slots[s].scrub & status = ST_CLEAN then
        slots[s].merge := MERGE_CLEAN;
      else
        slots[s].merge := MERGE_OK;
      end;
      settle_responses(s, B_OKAY);
    end;
    try_cancel(s);
  end;
end;

procedure host_wr_issued(s: slot_t);
begin
  if slots[s].state != SLOT_LIVE | slots[s].cancel | !locked[s] then
    error "WR issue for a slot that is not locked";
  end;
  locked[s] := false;
  if slots[s].fwd = 0 then
    free_slot_entry(s);
  else
    slots[s].state := SLOT_WAIT_FWD;
  end;
end;

procedure host_dropped(s: slot_t);
begin
  if slots[s].state != SLOT_LIVE | !slots[s].cancel | slots[s].fwd != 0 then
    error "drop of a slot that is not cancelled";
  end;
  free_slot_entry(s);
end;

-- Scheduler, timing and PHY

ruleset r: rtag_t; corrected: boolean do
  rule "issue RD"
    sched_rd[r] & (!corrected | r >= TAGS & slots[r - TAGS].scrub)
  ==>
  var line: line_t; status: status_t;
  begin
    if r < TAGS then
      line := reads[r].line;
    else
      line := slots[r - TAGS].line;
    end;
    if bad[line] then
      status := ST_UNCORR;
    elsif corrected then
      status := ST_CORRECTED;
    else
      status := ST_CLEAN;
    end;
    sched_rd[r] := false;
    host_rd_issued(r);
    pipe[pipe_count].index := r;
    pipe[pipe_count].status := status;
    pipe[pipe_count].data := dram[line];
    pipe_count := pipe_count + 1;
  end;
end;

rule "read return"
  pipe_count > 0
==>
begin
  host_return(pipe[0].index, pipe[0].status, pipe[0].data);
  for i: 0..TAGS+SLOTS-2 do
    pipe[i] := pipe[i+1];
  end;
  undefine pipe[TAGS+SLOTS-1];
  pipe_count := pipe_count - 1;
end;

ruleset s: slot_t do
  rule "choose WR"
    sched_wr[s] & !locked[s] & eligible(s)
  ==>
  begin
    locked[s] := true;
  end;

  rule "reject WR"
    sched_wr[s] & locked[s]
  ==>
  begin
    locked[s] := false;
  end;

  rule "issue WR"
    sched_wr[s] & locked[s]
  ==>
  begin
    for h: half_t do
      assert slots[s].data[h] != JUNK "WR carries unmerged bytes";
    end;
    dram[slots[s].line] := slots[s].data;
    bad[slots[s].line] := false;
    sched_wr[s] := false;
    host_wr_issued(s);
  end;

  rule "drop cancelled slot"
    sched_wr[s] & !locked[s] & slots[s].cancel & slots[s].fwd = 0
  ==>
  begin
    sched_wr[s] := false;
    host_dropped(s);
  end;
end;

startstate
begin
  burst_valid := false;
  burst_left := 0;
  w_valid := false;
  scrub_valid := false;
  for w: write_t do
    bresp[w] := B_NONE;
  end;
  for s: slot_t do
    free_slot_entry(s);
    sched_wr[s] := false;
    locked[s] := false;
  end;
  for t: tag_t do
    reads[t].state := READ_FREE;
  end;
  for r: rtag_t do
    sched_rd[r] := false;
  end;
  pipe_count := 0;
  for l: line_t do
    for h: half_t do
      dram[l][h] := 0;
      golden[l][h] := 0;
      last_writer[l][h] := 0;
    end;
    bad[l] := false;
  end;
  writes_done := 0;
  reads_done := 0;
  scrubs_done := 0;
  faults_done := 0;
end;

-- Properties

invariant "acknowledged write kept"
  quiescent() ->
  forall l: line_t do forall h: half_t do
    last_writer[l][h] = 0 | bresp[last_writer[l][h]] != B_OKAY | dram[l][h] = golden[l][h]
  end end;

invariant "response waits on a live slot"
  forall w: write_t do
    bresp[w] != B_WAIT | slots[write_slot[w]].state = SLOT_LIVE
  end;

invariant "lock only on a queued WR"
  forall s: slot_t do !locked[s] | slots[s].state = SLOT_LIVE end;

liveness "drains" quiescent();
