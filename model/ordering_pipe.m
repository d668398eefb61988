-- Host and scheduler ordering pipeline, cycle by cycle

const
  LINES: 2;
  HOT: LINES-1;
  SLOTS: 2;
  TAGS: 1;
  OTHER: TAGS+SLOTS;
  RTAGS: OTHER+1;
  WRITES: 2;
  READ_LINES: 2;
  LONG_BURSTS: 1;
  FILLS: 0;
  SCRUBS: 1 - FILLS;
  FAULTS: 1 - FILLS;
  OTHERS: 1;
  JUNK: 7;
  FWD_WAIT: 1;
  COPY_BOUND: FWD_WAIT + 6 + 4 * (TAGS - 1);

type
  line_t: 0..LINES-1;
  slot_t: 0..SLOTS-1;
  tag_t: 0..TAGS-1;
  rtag_t: 0..RTAGS-1;
  half_t: 0..1;
  value_t: 0..7;
  write_t: 1..WRITES;
  write_count_t: 0..WRITES;
  data_t: array [half_t] of value_t;
  strobe_t: array [half_t] of boolean;

  slot_state_t: enum { SLOT_FREE, SLOT_LIVE, SLOT_ISSUED, SLOT_WAIT_FWD };
  merge_t: enum { MERGE_NONE, MERGE_QUEUED, MERGE_ISSUED, MERGE_OK, MERGE_CLEAN, MERGE_FAILED };
  read_state_t: enum { READ_FREE, READ_FWD, READ_HELD, READ_QUEUED, READ_ISSUED };
  resp_t: enum { B_NONE, B_WAIT, B_OKAY, B_SLVERR };
  status_t: enum { ST_CLEAN, ST_CORRECTED, ST_UNCORR };
  -- column finalist: none, a read tag, or a write slot
  cand_t: 0..RTAGS+SLOTS;

  slot_rec_t: record
    state: slot_state_t;
    line: line_t;
    strobe: strobe_t;
    ram: data_t;
    merge: merge_t;
    scrub: boolean;
    fwd: 0..TAGS;
    war: array [tag_t] of boolean;
    cancel: boolean;
    desc: boolean;
    mapped: boolean;
    queued: boolean;
    locked: boolean;
  end;

  read_rec_t: record
    state: read_state_t;
    line: line_t;
    source: slot_t;
    expect_old: data_t;
    expect_new: data_t;
    may_poison: boolean;
    wait: 0..COPY_BOUND+1;
  end;

  -- entry of the read-return FIFO and the decoder
  return_t: record
    valid: boolean;
    bubble: boolean;
    tag: rtag_t;
    status: status_t;
    data: data_t;
  end;

  state_t: record
    -- AXI
    burst_valid: boolean;
    burst_next: line_t;
    burst_left: 0..LINES;
    burst_may_poison: array [line_t] of boolean;
    w_valid: boolean;
    w_strobe: strobe_t;

    -- host
    slots: array [slot_t] of slot_rec_t;
    reads: array [tag_t] of read_rec_t;
    write_slot: array [write_t] of slot_t;
    bresp: array [write_t] of resp_t;
    beat_valid: boolean;
    beat_slot: slot_t;
    beat_strobe: strobe_t;
    beat_id: write_t;
    elig: array [slot_t] of boolean;
    bubble_req: boolean;
    bubble_out: boolean;
    hold_valid: boolean;
    hold_tag: tag_t;
    hold_poison: boolean;
    hold_data: data_t;
    hold_due: boolean;
    fetch_valid: boolean;
    fetch_slot: slot_t;
    bubble_fetch: boolean;

    -- map to scheduler
    desc_rd: array [rtag_t] of boolean;
    map_rd: array [rtag_t] of boolean;
    queued_rd: array [rtag_t] of boolean;

    -- scheduler and timing
    finalist: cand_t;
    broadcast: cand_t;
    broadcast_corrected: boolean;
    reject: cand_t;
    drop_valid: boolean;
    drop_slot: slot_t;
    bubble: boolean;

    -- PHY read data, decoder correction stage and decoder output
    phy: return_t;
    slow: return_t;
    ret: return_t;

    -- DRAM
    dram: array [line_t] of data_t;
    bad: array [line_t] of boolean;

    -- reference
    golden: array [line_t] of data_t;
    last_writer: array [line_t] of array [half_t] of write_count_t;
    writes_done: write_count_t;
    reads_done: 0..READ_LINES;
    scrubs_done: 0..SCRUBS;
    faults_done: 0..FAULTS;
    fills_done: 0..FILLS;
    others_done: 0..OTHERS;
    fill_hold: boolean;
    split_block: boolean;
  end;

var
  st: state_t;
  choice_valid: boolean;
  in_ar: 0..2;
  in_w: 0..3;
  in_split: boolean;
  in_env: 0..4;

-- Helpers on the registered state

function full(strobe: strobe_t): boolean;
begin
  return strobe[0] & strobe[1];
end;

function is_write(c: cand_t): boolean;
begin
  return c > RTAGS;
end;

function is_read(c: cand_t): boolean;
begin
  return c > 0 & c <= RTAGS;
end;

function slot_of(c: cand_t): slot_t;
begin
  return c - RTAGS - 1;
end;

function tag_of(c: cand_t): rtag_t;
begin
  return c - 1;
end;

function is_merge(r: rtag_t): boolean;
begin
  return r >= TAGS & r < OTHER;
end;

-- The cycle in which the host sees a slot's WR on the broadcast is its
-- cutoff. A beat compared then still coalesces, and a read tagged then goes
-- to DRAM behind the WR.
function cutoff(s: slot_t): boolean;
begin
  return is_write(st.broadcast) & slot_of(st.broadcast) = s;
end;

function match(line: line_t): -1..SLOTS-1;
begin
  for s: slot_t do
    if st.slots[s].state = SLOT_LIVE & st.slots[s].line = line & !st.slots[s].cancel then
      return s;
    end;
  end;
  return -1;
end;

function match_read(line: line_t): -1..SLOTS-1;
var s: -1..SLOTS-1;
begin
  s := match(line);
  if s >= 0 then
    if cutoff(s) then
      return -1;
    end;
  end;
  return s;
end;

function free_slot(): -1..SLOTS-1;
begin
  for s: slot_t do
    if st.slots[s].state = SLOT_FREE then
      return s;
    end;
  end;
  return -1;
end;

function free_tag(): -1..TAGS-1;
begin
  for t: tag_t do
    if st.reads[t].state = READ_FREE then
      return t;
    end;
  end;
  return -1;
end;

-- Forwards hold a beat only while their slot is unissued
function forward_pending(line: line_t): boolean;
begin
  return exists s: slot_t do
    st.slots[s].state = SLOT_LIVE & st.slots[s].line = line & st.slots[s].fwd > 0
  end;
end;

function w_held(): boolean;
begin
  return forward_pending(HOT) | match(HOT) < 0 & free_slot() < 0;
end;

-- Host eligibility, registered before the scheduler sees it. Neither a
-- coalescing beat nor a forward count takes it back.
function eligible(s: slot_t): boolean;
begin
  return st.slots[s].state = SLOT_LIVE
       & !st.slots[s].cancel
       & (st.slots[s].merge = MERGE_NONE | st.slots[s].merge = MERGE_OK)
       & (forall t: tag_t do !st.slots[s].war[t] end);
end;

function bubble_grant(): boolean;
begin
  return st.bubble_req & !st.bubble;
end;

-- A decoded line of an AXI read takes the reorder-buffer write port, and
-- so does the read of another requester
function rob_busy(): boolean;
begin
  return st.ret.valid & !st.ret.bubble & !is_merge(st.ret.tag);
end;

-- A held copy writes the port as its bubble's empty entry leaves the
-- decoder, so a copy straight from the write queue waits that cycle
function copy_due(): boolean;
begin
  return st.hold_valid & st.ret.valid & st.ret.bubble;
end;

function rob_free(): boolean;
begin
  return !rob_busy() & !copy_due();
end;

function busy(c: cand_t): boolean;
begin
  return st.finalist = c | st.broadcast = c | st.reject = c;
end;

-- A merge return that writes the slot RAM this cycle. Input 3 stands for the
-- merge fills of slots of other lines, which take the write port for this
-- cycle and the next.
function fill_now(): boolean;
begin
  return st.ret.valid & !st.ret.bubble & is_merge(st.ret.tag) & st.ret.status != ST_UNCORR
       | choice_valid & in_env = 3 | st.fill_hold;
end;

function fwd_ready(t: tag_t): boolean;
var m: merge_t;
begin
  if st.reads[t].state != READ_FWD then
    return false;
  end;
  m := st.slots[st.reads[t].source].merge;
  return m != MERGE_QUEUED & m != MERGE_ISSUED
       & !(st.beat_valid & st.beat_slot = st.reads[t].source);
end;

function quiescent(): boolean;
begin
  return !st.burst_valid & !st.w_valid & !st.beat_valid & !st.ret.valid & !st.slow.valid
       & !st.phy.valid & !st.fetch_valid & !st.bubble_fetch
       & !st.drop_valid & !st.bubble_req & !st.bubble & !st.bubble_out & !st.hold_valid
       & st.finalist = 0 & st.broadcast = 0 & st.reject = 0
       & (forall s: slot_t do st.slots[s].state = SLOT_FREE end)
       & (forall t: tag_t do st.reads[t].state = READ_FREE end)
       & (forall r: rtag_t do !st.desc_rd[r] & !st.map_rd[r] & !st.queued_rd[r] end);
end;

-- Updates of the next state

procedure clear_slot(var n: state_t; s: slot_t);
begin
  for w: write_t do
    assert !(n.bresp[w] = B_WAIT & n.write_slot[w] = s) "slot freed under a waiting response";
  end;
  undefine n.slots[s];
  n.slots[s].state := SLOT_FREE;
  n.slots[s].fwd := 0;
  n.slots[s].cancel := false;
  n.slots[s].scrub := false;
  n.slots[s].desc := false;
  n.slots[s].mapped := false;
  n.slots[s].queued := false;
  n.slots[s].locked := false;
  n.slots[s].merge := MERGE_NONE;
  for t: tag_t do n.slots[s].war[t] := false; end;
end;

procedure settle(var n: state_t; s: slot_t; resp: resp_t);
begin
  for w: write_t do
    if n.bresp[w] = B_WAIT & n.write_slot[w] = s then
      n.bresp[w] := resp;
    end;
  end;
end;

procedure complete_read(var n: state_t; t: tag_t; poison: boolean; data: data_t);
begin
  if poison then
    assert st.reads[t].may_poison "read poisoned without a fault";
  else
    assert data = st.reads[t].expect_old | data = st.reads[t].expect_new
      "read returned data other than the last write";
  end;
  undefine n.reads[t];
  n.reads[t].state := READ_FREE;
  n.reads[t].wait := 0;
end;

-- Read broadcast or bubble into the decoder. A clean line skips the
-- correction stage only when no older line is in it.
procedure decode(var n: state_t; e: return_t; slow: boolean);
begin
  if st.slow.valid then
    n.ret := st.slow;
  else
    undefine n.ret;
    n.ret.valid := false;
  end;
  if e.valid & (st.slow.valid | slow | e.status = ST_CORRECTED) then
    n.slow := e;
  else
    undefine n.slow;
    n.slow.valid := false;
    if e.valid then
      n.ret := e;
    end;
  end;
end;

procedure allocate(var n: state_t; s: slot_t; a: boolean; b: boolean; scrub: boolean);
begin
  n.slots[s].state := SLOT_LIVE;
  n.slots[s].line := HOT;
  n.slots[s].strobe[0] := a;
  n.slots[s].strobe[1] := b;
  n.slots[s].ram[0] := JUNK;
  n.slots[s].ram[1] := JUNK;
  n.slots[s].scrub := scrub;
  n.slots[s].fwd := 0;
  n.slots[s].cancel := false;
  n.slots[s].desc := true;
  n.slots[s].mapped := false;
  n.slots[s].queued := false;
  n.slots[s].locked := false;
  for t: tag_t do
    n.slots[s].war[t] := st.reads[t].state = READ_QUEUED & st.reads[t].line = HOT;
  end;
  if a & b then
    n.slots[s].merge := MERGE_NONE;
  else
    n.slots[s].merge := MERGE_QUEUED;
    n.desc_rd[TAGS + s] := true;
  end;
end;

-- One controller cycle

-- Host side inputs of the cycle, picked before the scheduler side to keep
-- the rule count low
--
-- A read of another requester enters only while a forward waits, because
-- only a copy can meet it at the reorder-buffer port. One such read is
-- enough to put an older line in the correction stage ahead of a bubble.
ruleset ar: 0..2; w_new: 0..3; split_go: boolean; env: 0..4 do
  rule "host inputs"
    !choice_valid
    & (ar = 0 | !st.burst_valid & (ar = 2 | LONG_BURSTS > 0)
       & st.reads_done + (ar = 1 ? LINES : 1) <= READ_LINES)
    & (w_new = 0 | !st.w_valid & st.writes_done < WRITES)
    & (!split_go | st.burst_valid & free_tag() >= 0
       & !(st.split_block & st.burst_next = HOT))
    & (env != 1 | st.scrubs_done < SCRUBS & !(st.w_valid & !w_held() & !fill_now())
       & (match(HOT) >= 0 | forward_pending(HOT) | free_slot() >= 0))
    & (env != 2 | st.faults_done < FAULTS & !st.bad[HOT])
    & (env != 3 | st.fills_done < FILLS & !st.ret.valid & !st.slow.valid
       & !(st.phy.valid & !st.phy.bubble & st.phy.tag != OTHER)
       & (st.w_valid | st.beat_valid))
    & (env != 4 | st.others_done < OTHERS & st.broadcast = 0 & !st.bubble
       & exists t: tag_t do st.reads[t].state = READ_FWD end)
  ==>
  begin
    choice_valid := true;
    in_ar := ar;
    in_w := w_new;
    in_split := split_go;
    in_env := env;
  end;
end;

ruleset pick: cand_t; issue: 0..2; fwd_go: boolean; slow: boolean do
  rule "cycle"
    choice_valid
    & (pick = 0
       | is_read(pick) & st.queued_rd[tag_of(pick)] & !busy(pick)
       | is_write(pick) & st.elig[slot_of(pick)] & st.slots[slot_of(pick)].queued
         & !st.slots[slot_of(pick)].locked & !busy(pick))
    & (issue = 0 | st.finalist != 0 & !bubble_grant())
    & (issue != 2 | is_read(st.finalist) & is_merge(tag_of(st.finalist))
       & st.slots[st.finalist - TAGS - 1].scrub)
    & (!fwd_go | exists t: tag_t do fwd_ready(t) end & rob_free())
    & (!slow | st.phy.valid & !st.slow.valid & st.phy.status != ST_CORRECTED)
  ==>
  var n: state_t; s: -1..SLOTS-1; t: -1..TAGS-1; id: write_count_t; line: line_t;
      status: status_t; w_accept: boolean; fetch: boolean; hit: -1..SLOTS-1; taken: -1..SLOTS-1;
      copied: boolean; rob_taken: boolean; ar: 0..2; w_new: 0..3; split_go: boolean;
      scrub: boolean; fault: boolean; entry: return_t; data: data_t;
  begin
    ar := in_ar;
    w_new := in_w;
    split_go := in_split;
    scrub := in_env = 1;
    fault := in_env = 2;
    n := st;
    w_accept := st.w_valid & !w_held() & !fill_now();
    n.fill_hold := in_env = 3;
    -- The splitter sees the W beat's forward hold one cycle late
    n.split_block := st.w_valid & forward_pending(HOT);
    if in_env = 3 then
      n.fills_done := st.fills_done + 1;
    end;
    hit := -1;
    taken := -1;

    -- W handshake and compare
    if !(st.beat_valid & fill_now()) then
      n.beat_valid := false;
      undefine n.beat_slot;
      undefine n.beat_strobe;
      undefine n.beat_id;
    end;
    if w_accept then
      n.writes_done := st.writes_done + 1;
      id := n.writes_done;
      for h: half_t do
        if st.w_strobe[h] then
          n.golden[HOT][h] := id;
          n.last_writer[HOT][h] := id;
        end;
      end;
      s := match(HOT);
      if s >= 0 then
        hit := s;
        assert st.slots[s].merge != MERGE_FAILED & st.slots[s].merge != MERGE_CLEAN
          "coalesce into a slot being cancelled";
        for h: half_t do
          if st.w_strobe[h] then
            n.slots[s].strobe[h] := true;
          end;
        end;
        n.slots[s].scrub := false;
        for x: tag_t do
          if st.reads[x].state = READ_QUEUED & st.reads[x].line = HOT then
            n.slots[s].war[x] := true;
          end;
        end;
        if full(st.w_strobe) | st.slots[s].merge = MERGE_NONE | st.slots[s].merge = MERGE_OK then
          n.bresp[id] := B_OKAY;
        else
          n.bresp[id] := B_WAIT;
        end;
      else
        s := free_slot();
        taken := s;
        allocate(n, s, st.w_strobe[0], st.w_strobe[1], false);
        n.bresp[id] := full(st.w_strobe) ? B_OKAY : B_WAIT;
      end;
      n.write_slot[id] := s;
      n.beat_valid := true;
      n.beat_slot := s;
      n.beat_strobe := st.w_strobe;
      n.beat_id := id;
      n.w_valid := false;
      undefine n.w_strobe;
    end;

    -- W beat presented
    if w_new != 0 then
      n.w_valid := true;
      n.w_strobe[0] := w_new != 2;
      n.w_strobe[1] := w_new != 1;
    end;

    -- Scrub request, absorbed by a slot of its line
    if scrub then
      n.scrubs_done := st.scrubs_done + 1;
      if match(HOT) < 0 & !forward_pending(HOT) then
        taken := free_slot();
        allocate(n, taken, false, false, true);
      end;
    end;

    -- AR handshake
    if ar != 0 then
      n.burst_valid := true;
      n.burst_next := ar = 1 ? 0 : HOT;
      n.burst_left := ar = 1 ? LINES : 1;
      n.reads_done := st.reads_done + n.burst_left;
      for l: line_t do
        n.burst_may_poison[l] := st.bad[l];
      end;
    end;

    -- Split one line
    if split_go then
      t := free_tag();
      line := st.burst_next;
      n.reads[t].line := line;
      n.reads[t].expect_old := st.golden[line];
      n.reads[t].expect_new := n.golden[line];
      n.reads[t].may_poison := st.burst_may_poison[line];
      -- The split stage sees a slot that a beat or a scrub takes in the
      -- cycle of the tag
      s := match_read(line);
      if s < 0 & line = HOT then
        s := taken;
      end;
      if s >= 0 then
        n.reads[t].state := READ_FWD;
        n.reads[t].source := s;
        n.slots[s].fwd := n.slots[s].fwd + 1;
      else
        n.reads[t].state := READ_QUEUED;
        n.desc_rd[t] := true;
      end;
      n.burst_left := st.burst_left - 1;
      if n.burst_left = 0 then
        n.burst_valid := false;
        undefine n.burst_next;
        undefine n.burst_may_poison;
      else
        n.burst_next := st.burst_next + 1;
      end;
    end;

    -- Map stage and its output register into the scheduler queues
    for r: rtag_t do
      if st.map_rd[r] then
        n.map_rd[r] := false;
        n.queued_rd[r] := true;
      end;
      if st.desc_rd[r] then
        n.desc_rd[r] := false;
        n.map_rd[r] := true;
      end;
    end;
    for x: slot_t do
      if st.slots[x].mapped then
        n.slots[x].mapped := false;
        n.slots[x].queued := true;
      end;
      if st.slots[x].desc then
        n.slots[x].desc := false;
        n.slots[x].mapped := true;
      end;
    end;

    -- Beat RAM write, which waits while a merge fill holds the port
    if st.beat_valid & !fill_now() then
      for h: half_t do
        if st.beat_strobe[h] then
          n.slots[st.beat_slot].ram[h] := st.beat_id;
        end;
      end;
    end;

    -- WR broadcast, the cutoff of its slot
    n.fetch_valid := false;
    undefine n.fetch_slot;
    if is_write(st.broadcast) then
      s := slot_of(st.broadcast);
      if st.slots[s].state != SLOT_LIVE | st.slots[s].cancel | !st.slots[s].locked then
        error "WR broadcast for a slot that is not locked";
      end;
      n.slots[s].queued := false;
      n.slots[s].locked := false;
      n.slots[s].state := SLOT_ISSUED;
      n.fetch_valid := true;
      n.fetch_slot := s;
    end;

    -- WR data fetch in the cycle after the cutoff. The beat buffer's entry
    -- for the slot is merged under its strobes, because merge fills can keep
    -- a beat that coalesced up to the cutoff away from the RAM.
    fetch := false;
    s := st.fetch_valid ? st.fetch_slot : -1;
    if s >= 0 then
      data := st.slots[s].ram;
      if st.beat_valid & st.beat_slot = s then
        for h: half_t do
          if st.beat_strobe[h] then
            data[h] := st.beat_id;
          end;
        end;
      end;
      for h: half_t do
        assert data[h] != JUNK "WR carries unmerged bytes";
      end;
      fetch := true;
      n.dram[st.slots[s].line] := data;
      n.bad[st.slots[s].line] := false;
      n.slots[s].state := SLOT_WAIT_FWD;
    end;

    -- Issue broadcast from the previous cycle's finalist. The DRAM takes
    -- commands in order, so an RD reads the line after any earlier WR.
    undefine entry;
    entry.valid := false;
    entry.bubble := false;
    if is_read(st.broadcast) then
      if tag_of(st.broadcast) < TAGS then
        t := tag_of(st.broadcast);
        if st.reads[t].state != READ_QUEUED then
          error "RD broadcast for a tag that is not queued";
        end;
        n.reads[t].state := READ_ISSUED;
        for x: slot_t do n.slots[x].war[t] := false; end;
        line := st.reads[t].line;
      else
        s := tag_of(st.broadcast) - TAGS;
        if st.slots[s].state != SLOT_LIVE | st.slots[s].merge != MERGE_QUEUED then
          error "merge RD broadcast for a slot that does not wait for it";
        end;
        n.slots[s].merge := MERGE_ISSUED;
        line := st.slots[s].line;
      end;
      if n.bad[line] then
        status := ST_UNCORR;
      elsif st.broadcast_corrected then
        status := ST_CORRECTED;
      else
        status := ST_CLEAN;
      end;
      entry.valid := true;
      entry.tag := tag_of(st.broadcast);
      entry.status := status;
      entry.data := n.dram[line];
    end;

    -- Read of another requester in a free column slot, which takes only the
    -- decoder and the reorder-buffer write port
    if in_env = 4 then
      n.others_done := st.others_done + 1;
      entry.valid := true;
      entry.tag := OTHER;
      entry.status := ST_CLEAN;
      entry.data := st.dram[0];
    end;

    -- Bubble: an empty entry towards the decoder, and the free WR-fetch
    -- cycle after it
    n.bubble_fetch := st.bubble;
    if st.bubble then
      entry.valid := true;
      entry.bubble := true;
      entry.status := ST_CLEAN;
      n.bubble_req := false;
    end;

    -- The waiting copy reads its line into the holding register
    n.hold_due := false;
    if st.bubble_fetch then
      for x: tag_t do
        if !fetch & fwd_ready(x) then
          s := st.reads[x].source;
          assert !(st.beat_valid & st.beat_slot = s) "forward copy meets a beat write";
          n.reads[x].state := READ_HELD;
          n.hold_valid := true;
          n.hold_tag := x;
          n.hold_poison := st.slots[s].merge = MERGE_FAILED;
          n.hold_data := st.slots[s].ram;
          n.hold_due := true;
          assert !st.hold_valid | st.ret.valid & st.ret.bubble "holding register taken twice";
          fetch := true;
        end;
      end;
    end;
    decode(n, st.phy, slow);
    n.phy := entry;
    if is_write(st.reject) then
      n.slots[slot_of(st.reject)].locked := false;
    end;

    -- Finalist resolves in the next cycle. A bubble grant issues no column
    -- command, and its finalist stays at its bank head like a rejected one.
    n.broadcast := 0;
    n.broadcast_corrected := false;
    n.reject := 0;
    n.bubble := bubble_grant();
    if st.finalist != 0 then
      if issue != 0 then
        n.broadcast := st.finalist;
        n.broadcast_corrected := issue = 2;
        if is_read(st.finalist) then
          n.queued_rd[tag_of(st.finalist)] := false;
        end;
      else
        n.reject := st.finalist;
      end;
    end;

    -- Candidate sample from the registered eligibility
    n.finalist := 0;
    if pick != 0 then
      n.finalist := pick;
      if is_write(pick) then
        n.slots[slot_of(pick)].locked := true;
      end;
    end;

    -- Eligibility register, which the W compare clears in its own cycle
    for x: slot_t do
      n.elig[x] := eligible(x) & hit != x;
    end;

    -- Decoder output
    if st.ret.valid & !st.ret.bubble then
      if st.ret.tag < TAGS then
        t := st.ret.tag;
        if st.reads[t].state != READ_ISSUED then
          error "read return for a tag without an issued RD";
        end;
        complete_read(n, t, st.ret.status = ST_UNCORR, st.ret.data);
      elsif is_merge(st.ret.tag) then
        s := st.ret.tag - TAGS;
        if st.slots[s].state != SLOT_LIVE | st.slots[s].merge != MERGE_ISSUED then
          error "merge return for a slot that does not wait for it";
        end;
        if st.ret.status = ST_UNCORR then
          if full(n.slots[s].strobe) then
            n.slots[s].merge := MERGE_OK;
            settle(n, s, B_OKAY);
          else
            n.slots[s].merge := MERGE_FAILED;
            settle(n, s, B_SLVERR);
          end;
        else
          for h: half_t do
            if !n.slots[s].strobe[h] then
              n.slots[s].ram[h] := st.ret.data[h];
            end;
          end;
          if st.slots[s].scrub & n.slots[s].scrub & st.ret.status = ST_CLEAN then
            n.slots[s].merge := MERGE_CLEAN;
          else
            n.slots[s].merge := MERGE_OK;
          end;
          settle(n, s, B_OKAY);
        end;
      end;
    end;

    -- Held copy into the reorder buffer as the bubble's entry leaves the decoder
    rob_taken := rob_busy();
    if st.hold_valid & st.ret.valid & st.ret.bubble then
      assert !rob_taken "reorder-buffer write port taken twice";
      rob_taken := true;
      t := st.hold_tag;
      s := st.reads[t].source;
      complete_read(n, t, st.hold_poison, st.hold_data);
      n.slots[s].fwd := n.slots[s].fwd - 1;
      if !n.hold_due then
        n.hold_valid := false;
        undefine n.hold_tag;
        undefine n.hold_poison;
        undefine n.hold_data;
      end;
    end;

    -- One bubble outstanding, from its request until its empty entry has left
    -- the decoder
    if st.bubble then
      n.bubble_out := true;
    elsif st.ret.valid & st.ret.bubble then
      n.bubble_out := false;
    end;

    -- Forward copy, when no WR fetch or bubble takes the read port
    copied := false;
    if fwd_go & !fetch & rob_free() then
      for x: tag_t do
        if !copied & fwd_ready(x) then
          s := st.reads[x].source;
          assert !(st.beat_valid & st.beat_slot = s) "forward copy meets a beat write";
          assert !rob_taken "reorder-buffer write port taken twice";
          complete_read(n, x, st.slots[s].merge = MERGE_FAILED, st.slots[s].ram);
          n.slots[s].fwd := n.slots[s].fwd - 1;
          copied := true;
        end;
      end;
    end;

    -- Copy wait, and the bubble request once it reaches FWD_WAIT
    for x: tag_t do
      if n.reads[x].state != READ_FREE
         & (st.reads[x].state = READ_HELD | fwd_ready(x)) then
        if st.reads[x].wait <= COPY_BOUND then
          n.reads[x].wait := st.reads[x].wait + 1;
        end;
        if n.reads[x].state = READ_FWD & n.reads[x].wait >= FWD_WAIT & !st.bubble_req
           & !st.bubble_out then
          n.bubble_req := true;
        end;
      end;
    end;

    -- Cancel and drop
    if st.drop_valid then
      s := st.drop_slot;
      if st.slots[s].state != SLOT_LIVE | !st.slots[s].cancel | st.slots[s].fwd != 0 then
        error "drop of a slot that is not cancelled";
      end;
      clear_slot(n, s);
    end;
    n.drop_valid := false;
    undefine n.drop_slot;
    -- A slot marked for cancel or drop takes no new forwards, and it is
    -- dropped once its forward count is zero
    for x: slot_t do
      if n.slots[x].state = SLOT_LIVE
         & (n.slots[x].merge = MERGE_FAILED | n.slots[x].merge = MERGE_CLEAN) then
        n.slots[x].cancel := true;
      end;
      if st.slots[x].state = SLOT_LIVE & st.slots[x].cancel & st.slots[x].queued
         & st.slots[x].fwd = 0
         & !st.slots[x].locked & !n.drop_valid & !(st.drop_valid & st.drop_slot = x) then
        n.drop_valid := true;
        n.drop_slot := x;
        n.slots[x].queued := false;
      end;
    end;

    -- Slot free once its WR has issued, its fetch has read it and its
    -- forward count is zero
    for x: slot_t do
      if n.slots[x].state = SLOT_WAIT_FWD & n.slots[x].fwd = 0 then
        clear_slot(n, x);
      end;
    end;

    -- DRAM fault
    if fault then
      n.bad[HOT] := true;
      n.faults_done := st.faults_done + 1;
      n.burst_may_poison[HOT] := true;
      for x: tag_t do
        if n.reads[x].state != READ_FREE & n.reads[x].line = HOT then
          n.reads[x].may_poison := true;
        end;
      end;
    end;

    st := n;
    choice_valid := false;
    undefine in_ar;
    undefine in_w;
    undefine in_split;
    undefine in_env;
  end;
end;

startstate
begin
  undefine st;
  st.burst_valid := false;
  st.burst_left := 0;
  st.w_valid := false;
  st.beat_valid := false;
  st.bubble_req := false;
  st.bubble := false;
  st.bubble_out := false;
  st.hold_valid := false;
  st.hold_due := false;
  st.fetch_valid := false;
  st.bubble_fetch := false;
  st.phy.valid := false;
  st.phy.bubble := false;
  st.slow.valid := false;
  st.slow.bubble := false;
  st.ret.valid := false;
  st.ret.bubble := false;
  for s: slot_t do
    st.elig[s] := false;
  end;
  for w: write_t do
    st.bresp[w] := B_NONE;
  end;
  for s: slot_t do
    clear_slot(st, s);
  end;
  for t: tag_t do
    st.reads[t].state := READ_FREE;
    st.reads[t].wait := 0;
  end;
  for r: rtag_t do
    st.desc_rd[r] := false;
    st.map_rd[r] := false;
    st.queued_rd[r] := false;
  end;
  st.finalist := 0;
  st.broadcast := 0;
  st.broadcast_corrected := false;
  choice_valid := false;
  st.reject := 0;
  st.drop_valid := false;
  for l: line_t do
    for h: half_t do
      st.dram[l][h] := 0;
      st.golden[l][h] := 0;
      st.last_writer[l][h] := 0;
    end;
    st.bad[l] := false;
  end;
  st.writes_done := 0;
  st.reads_done := 0;
  st.scrubs_done := 0;
  st.faults_done := 0;
  st.fills_done := 0;
  st.others_done := 0;
  st.fill_hold := false;
  st.split_block := false;
end;

-- Properties

invariant "acknowledged write kept"
  quiescent() ->
  forall l: line_t do forall h: half_t do
    st.last_writer[l][h] = 0 | st.bresp[st.last_writer[l][h]] != B_OKAY
    | st.dram[l][h] = st.golden[l][h]
  end end;

invariant "forward copy within its bound"
  forall t: tag_t do st.reads[t].wait <= COPY_BOUND end;

invariant "response waits on a live slot"
  forall w: write_t do
    st.bresp[w] != B_WAIT | st.slots[st.write_slot[w]].state = SLOT_LIVE
  end;

liveness "drains" quiescent();
