-- Cycle model of the sequencer's event pipeline with its hold, forwarding and soft grants.
--
-- Left out to finish within five minutes: the retry walk (RETRY_LIMIT is 0, a walk read
-- repeats the sticky read's transitions), malformed packets and their FAIL lookup, duplicated
-- packets, ID_RETIRE, bad packet lengths, erased pages, failed releases, refused rebuilds,
-- the finish and member-report queues and their stall, the read-request queue and its table
-- lookups, best weight, sticky entries, reads counts, cores and halves. A run starts at most
-- three jobs, and a rebuild reads one member, so no second member meets a passed job head.
-- Outcomes are chosen freely, and every neighbour answers after any delay.

-- SIZES
const
  TAGS: 2;
  GENS: 2;                -- read-ID generations per tag (four in the design)
  SOFT_SENSES: 2;         -- packets of a soft read (seven in the design)
  JOB_SLOTS: 2;           -- seven in the design, the next slot is the member slot
  SETS: 1;                -- soft-plane sets, two in the design
  RESULTS: 2;             -- accepted packets whose result has not been taken
  WAIT_DEPTH: 2;          -- each soft wait queue
  JOBS: 3;                -- jobs started in one run, over both tags
  MEMBERS: 1;             -- most members of one rebuild, 31 in the design
  -- Forwarding sources of E1. Setting one to false removes it from the model.
  FORWARD_E2: true;
  FORWARD_HELD: true;
  FORWARD_WRITTEN: true;
  ROW_CHECK: true;        -- false checks only the actions, to see what a removed source breaks
  -- Outcomes that repeat the transitions of others, left out to keep the run short.
  BAD_LENGTH: false;      -- a bad packet length ends the ladder as a timeout does
  ERASED: false;          -- an erased page ends the ladder as a release pass does
  RELEASE_FAIL: false;    -- a failed release fails the step as a failed decode does
  REFUSAL: false;         -- a refused rebuild ends at once as a member failure does
  BF_PASS: true;          -- a passing bit-flipping result ends a hard decode of a job's own die

type
  tag_t: scalarset(TAGS);
  gen_t: 0..GENS-1;
  sense_t: 0..SOFT_SENSES-1;
  count_t: 0..SOFT_SENSES;
  slot_t: 0..JOB_SLOTS;
  set_t: 0..SETS-1;
  res_index_t: 0..RESULTS-1;
  res_count_t: 0..RESULTS;
  owed_t: 0..RESULTS+1;   -- accepted packets of a tag whose result E1 has not decided
  wait_index_t: 0..WAIT_DEPTH-1;
  wait_count_t: 0..WAIT_DEPTH;

  phase_t: enum {PH_IDLE, PH_READ, PH_DECODE, PH_RELEASE, PH_WAIT, PH_REBUILD};
  outcome_t: enum {OUT_ERASED, OUT_BYPASS, OUT_FAILED, OUT_DECODE};
  kind_t: enum {EV_NEW, EV_RESULT, EV_DECODE, EV_RELEASE, EV_TIMER, EV_GRANT, EV_RBDONE,
                EV_MSTART};
  source_t: enum {SRC_E2, SRC_HELD, SRC_WRITTEN, SRC_TABLE};
  action_t: enum {ACT_ACCEPT, ACT_RETRY, ACT_DROP};
  rebuild_state_t: enum {RB_IDLE, RB_START, RB_MEMBER, RB_DONE};

  row_t: record
    phase: phase_t;
    soft: boolean;
    member: boolean;
    gen: gen_t;
    slot: slot_t;
    set: set_t;
    s0: outcome_t;        -- what sense 0 of a soft read gave
  end;

  event_t: record
    valid: boolean;
    kind: kind_t;
    tag: tag_t;
    gen: gen_t;           -- timer and result
    sense: sense_t;       -- result
    good: boolean;        -- result
    slot: slot_t;         -- result
    outcome: outcome_t;   -- result
    stale: boolean;       -- result, ghost: its tag has issued a read since the packet's lookup
    pass: boolean;        -- decode converged, release passed
  end;

  rid_t: record
    next_gen: gen_t;
    out: boolean;
    gen: gen_t;
    soft: boolean;
    member: boolean;
    set: set_t;
    slot: slot_t;
    accepted: count_t;
    due: array [gen_t] of count_t;
    live: owed_t;         -- results owed to the current read
    stale: owed_t;        -- results owed to earlier reads
  end;

  result_t: record
    tag: tag_t;
    gen: gen_t;
    sense: sense_t;
    slot: slot_t;
    shown: boolean;       -- the ingest drives s_res_valid
    good: boolean;
    outcome: outcome_t;
    stale: boolean;       -- ghost, as in the event
  end;

  wait_queue_t: record
    stored: array [wait_index_t] of tag_t;
    count: wait_count_t;  -- written, not yet fetched
    head_valid: boolean;
    head: tag_t;
  end;

  ghost_queue_t: record
    entry: array [wait_index_t] of tag_t;
    count: wait_count_t;
  end;

var
  -- state table and pipeline
  ram: array [tag_t] of row_t;
  ram_out: row_t;                       -- read in E0, undefined when no read was made
  e1: event_t;
  e2_we: boolean;
  e2_tag: tag_t;
  e2_row: row_t;
  e2_read: boolean;
  e2_dec: boolean;
  e2_rel: boolean;
  e2_wait: boolean;
  e2_rbreq: boolean;
  e2_mdone: boolean;
  e2_member_ok: boolean;                -- the member report is OK
  e2_fin: boolean;
  w_valid: boolean;                     -- the row written in the previous cycle
  w_tag: tag_t;
  w_row: row_t;
  cap_valid: boolean;                   -- the copy captured while held
  cap_row: row_t;

  -- read IDs, lookup, slots and sets
  rid: array [tag_t] of rid_t;
  hdr_q_valid: boolean;
  hdr_q_tag: tag_t;
  hdr_q_gen: gen_t;
  hdr_q_sense: sense_t;
  slot_free: array [slot_t] of boolean;
  slot_pending: array [slot_t] of boolean;
  flight: array [slot_t] of res_count_t;
  set_free: array [set_t] of boolean;
  set_slot: array [set_t] of slot_t;

  -- soft wait queues
  member_queue: wait_queue_t;
  job_queue: wait_queue_t;
  grant_busy: boolean;
  grant_busy_member: boolean;
  head_passed: boolean;                 -- a member grant passed the job head with room for it

  -- neighbours
  stream: array [tag_t] of array [gen_t] of record sent: count_t; total: count_t; end;
  ing_valid: boolean;                   -- packet at the ingest, waiting for its lookup
  ing_present: boolean;                 -- first beat offered this cycle
  ing_tag: tag_t;
  ing_gen: gen_t;
  ing_sense: sense_t;
  results: array [res_index_t] of result_t;
  result_count: res_count_t;
  timer_valid: boolean;
  timer_tag: tag_t;
  timer_gen: gen_t;
  dec_pending: array [tag_t] of boolean;
  rel_pending: array [tag_t] of boolean;
  dd_valid: boolean;
  dd_tag: tag_t;
  dd_pass: boolean;
  rdone_valid: boolean;
  rdone_tag: tag_t;
  rdone_pass: boolean;
  rebuild_queue: ghost_queue_t;
  rebuild_state: rebuild_state_t;
  rebuild_tag: tag_t;
  rebuild_left: 0..MEMBERS-1;           -- members of the stripe not yet started
  new_valid: boolean;
  new_tag: tag_t;

  -- ghosts
  active: array [tag_t] of boolean;     -- a job of the tag has started and not completed
  reference: array [tag_t] of row_t;    -- rows as decided one event at a time
  owner: array [slot_t] of tag_t;
  set_owner: array [set_t] of tag_t;
  waiting_members: ghost_queue_t;       -- in push order
  waiting_jobs: ghost_queue_t;
  head_passes: 0..1;                    -- member grants made while the job head had room
  jobs_started: 0..JOBS;
  env_step: 0..8;                       -- neighbours act in a fixed order between two clocks

-- ROWS
procedure clear_row(var r: row_t);
begin
  undefine r;
  r.phase := PH_IDLE;
end;

-- Fields that no decision reads in a phase are dropped, so equal rows compare equal.
procedure trim_row(var r: row_t);
begin
  switch r.phase
  case PH_IDLE, PH_REBUILD:
    undefine r.soft;
    undefine r.member;
    undefine r.gen;
    undefine r.slot;
    undefine r.set;
    undefine r.s0;
  case PH_WAIT:
    undefine r.soft;
    undefine r.gen;
    undefine r.slot;
    undefine r.set;
    undefine r.s0;
  case PH_READ:
    if !r.soft then
      undefine r.slot;
      undefine r.set;
      undefine r.s0;
    endif;
  case PH_DECODE, PH_RELEASE:
    undefine r.gen;
    undefine r.s0;
    if !r.soft then undefine r.set; endif;
  endswitch;
end;

function same_value_gen(a: gen_t; b: gen_t): boolean;
begin
  if isundefined(a) | isundefined(b) then
    return isundefined(a) & isundefined(b);
  endif;
  return a = b;
end;

function same_value_slot(a: slot_t; b: slot_t): boolean;
begin
  if isundefined(a) | isundefined(b) then
    return isundefined(a) & isundefined(b);
  endif;
  return a = b;
end;

function same_value_set(a: set_t; b: set_t): boolean;
begin
  if isundefined(a) | isundefined(b) then
    return isundefined(a) & isundefined(b);
  endif;
  return a = b;
end;

function same_value_flag(a: boolean; b: boolean): boolean;
begin
  if isundefined(a) | isundefined(b) then
    return isundefined(a) & isundefined(b);
  endif;
  return a = b;
end;

function same_value_outcome(a: outcome_t; b: outcome_t): boolean;
begin
  if isundefined(a) | isundefined(b) then
    return isundefined(a) & isundefined(b);
  endif;
  return a = b;
end;

function same_row(a: row_t; b: row_t): boolean;
begin
  if isundefined(a.phase) | isundefined(b.phase) then return false; endif;
  return a.phase = b.phase & same_value_flag(a.soft, b.soft) & same_value_flag(a.member, b.member)
    & same_value_gen(a.gen, b.gen) & same_value_slot(a.slot, b.slot)
    & same_value_set(a.set, b.set) & same_value_outcome(a.s0, b.s0);
end;

procedure clear_event(var e: event_t);
begin
  undefine e;
  e.valid := false;
end;

-- QUEUES
procedure ghost_push(var q: ghost_queue_t; t: tag_t);
begin
  assert q.count < WAIT_DEPTH "ghost queue overflow";
  q.entry[q.count] := t;
  q.count := q.count + 1;
end;

procedure ghost_pop(var q: ghost_queue_t);
begin
  assert q.count > 0 "ghost queue underflow";
  for i := 0 to WAIT_DEPTH-2 do
    if i + 1 < q.count then q.entry[i] := q.entry[i+1]; endif;
  end;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

-- Show-ahead queue: a push is stored at the end of its cycle, fetched into the head in the
-- next cycle, and seen at the head one cycle later.
procedure queue_clock(var q: wait_queue_t; pop: boolean);
var fetch: boolean;
begin
  assert !pop | q.head_valid "wait queue popped when empty";
  fetch := q.count != 0 & (!q.head_valid | pop);
  if fetch then
    q.head_valid := true;
    q.head := q.stored[0];
    for i := 0 to WAIT_DEPTH-2 do
      if i + 1 < q.count then q.stored[i] := q.stored[i+1]; endif;
    end;
    q.count := q.count - 1;
    undefine q.stored[q.count];
  elsif pop then
    q.head_valid := false;
    undefine q.head;
  endif;
end;

procedure queue_push(var q: wait_queue_t; t: tag_t);
begin
  assert q.count + (q.head_valid ? 1 : 0) < WAIT_DEPTH + 1 "wait queue overflow";
  q.stored[q.count] := t;
  q.count := q.count + 1;
end;

function queue_level(q: wait_queue_t): 0..WAIT_DEPTH+1;
begin
  return q.count + (q.head_valid ? 1 : 0);
end;

-- START
startstate
begin
  for t: tag_t do
    clear_row(ram[t]);
    clear_row(reference[t]);
    undefine rid[t];
    rid[t].next_gen := 0;
    rid[t].out := false;
    rid[t].live := 0;
    rid[t].stale := 0;
    for g: gen_t do
      rid[t].due[g] := 0;
      stream[t][g].sent := 0;
      stream[t][g].total := 0;
    end;
    dec_pending[t] := false;
    rel_pending[t] := false;
    active[t] := false;
  end;
  undefine ram_out;
  clear_event(e1);
  e2_we := false;
  undefine e2_tag;
  undefine e2_row;
  e2_read := false;
  e2_dec := false;
  e2_rel := false;
  e2_wait := false;
  e2_rbreq := false;
  e2_mdone := false;
  undefine e2_member_ok;
  e2_fin := false;
  w_valid := false;
  undefine w_tag;
  undefine w_row;
  cap_valid := false;
  undefine cap_row;
  hdr_q_valid := false;
  undefine hdr_q_tag;
  undefine hdr_q_gen;
  undefine hdr_q_sense;
  for s: slot_t do
    slot_free[s] := true;
    slot_pending[s] := false;
    flight[s] := 0;
    undefine owner[s];
  end;
  for k: set_t do
    set_free[k] := true;
    set_slot[k] := 0;
    undefine set_owner[k];
  end;
  undefine member_queue;
  member_queue.count := 0;
  member_queue.head_valid := false;
  undefine job_queue;
  job_queue.count := 0;
  job_queue.head_valid := false;
  grant_busy := false;
  grant_busy_member := false;
  head_passed := false;
  ing_valid := false;
  ing_present := false;
  undefine ing_tag;
  undefine ing_gen;
  undefine ing_sense;
  undefine results;
  result_count := 0;
  timer_valid := false;
  undefine timer_tag;
  undefine timer_gen;
  dd_valid := false;
  undefine dd_tag;
  undefine dd_pass;
  rdone_valid := false;
  undefine rdone_tag;
  undefine rdone_pass;
  undefine rebuild_queue;
  rebuild_queue.count := 0;
  rebuild_state := RB_IDLE;
  undefine rebuild_tag;
  undefine rebuild_left;
  new_valid := false;
  undefine new_tag;
  undefine waiting_members;
  waiting_members.count := 0;
  undefine waiting_jobs;
  waiting_jobs.count := 0;
  head_passes := 0;
  env_step := 0;
  jobs_started := 0;
end;

-- ONE CLOCK CYCLE
rule "clock"
  true
==>
var serve_member: boolean;
var head_valid: boolean;
var job_slot_ok: boolean;
var job_slot: slot_t;
var grant_slot: slot_t;
var grant_set: set_t;
var any_set_free: boolean;
var job_room: boolean;
var job_waits: boolean;
var head_room: boolean;
var grant_ready: boolean;
var claimed: boolean;
var grant_ev_valid: boolean;
var grant_ev_tag: tag_t;

var lk_live: boolean;
var lk_total: count_t;
var lk_expected: boolean;
var pick_ok: boolean;
var pick_slot: slot_t;
var action: action_t;
var lk_new: rid_t;
var lk_alloc: boolean;
var lk_slot: slot_t;

var hold: boolean;
var e0: event_t;
var take_grant: boolean;
var rd_en: boolean;

var e1_active: boolean;
var cur: row_t;
var source: source_t;
var nx: row_t;
var nx_we: boolean;
var read_live: boolean;
var id_live: boolean;
var issue_ok: boolean;
var issue_gen: gen_t;
var step_failed: boolean;
var start_read: boolean;
var ladder_end: boolean;
var read_push: boolean;
var dec_push: boolean;
var rel_push: boolean;
var wait_push: boolean;
var rbreq_push: boolean;
var mdone_push: boolean;
var member_ok: boolean;
var fin_push: boolean;
var grant_alloc: boolean;
var grant_done: boolean;
var cmd_issue: boolean;
var cmd_abandon: boolean;
var cmd_new: rid_t;
var result_done: boolean;
var slot_release: boolean;
var release_slot: slot_t;

var take: boolean;
var up: boolean;
var down: boolean;
var pending_next: boolean;
var flight_next: res_count_t;
var frees: array [slot_t] of boolean;
var next_ram_out: row_t;
begin
  -- SOFT WAIT QUEUE HEAD
  if grant_busy then serve_member := grant_busy_member;
  else serve_member := queue_level(member_queue) != 0 & !head_passed; endif;
  head_valid := serve_member ? member_queue.head_valid : job_queue.head_valid;
  job_slot_ok := false;
  job_slot := 0;
  for s := JOB_SLOTS-1 to 0 by -1 do
    if slot_free[s] then job_slot_ok := true; job_slot := s; endif;
  end;
  grant_slot := serve_member ? JOB_SLOTS : job_slot;
  any_set_free := false;
  grant_set := SETS - 1;
  for k := SETS-1 to 0 by -1 do
    if set_free[k] then any_set_free := true; grant_set := k; endif;
  end;
  job_room := any_set_free & job_slot_ok;
  job_waits := queue_level(job_queue) != 0;
  grant_ready := head_valid & any_set_free & (serve_member ? slot_free[JOB_SLOTS] : job_slot_ok);
  grant_ev_valid := grant_ready & !grant_busy;
  if grant_ev_valid then
    grant_ev_tag := serve_member ? member_queue.head : job_queue.head;
  endif;

  -- HEADER LOOKUP
  action := ACT_DROP;
  lk_alloc := false;
  if hdr_q_valid then
    lk_new := rid[hdr_q_tag];
    lk_live := rid[hdr_q_tag].out;
    if lk_live then lk_live := rid[hdr_q_tag].gen = hdr_q_gen; endif;
    if lk_live then
      lk_total := rid[hdr_q_tag].soft ? SOFT_SENSES : 1;
      lk_expected := hdr_q_sense = rid[hdr_q_tag].accepted & rid[hdr_q_tag].accepted < lk_total;
      assert lk_expected "packet out of order in the model's channel";
      -- a slot claimed by the wait queue head is hidden from the lookup
      pick_ok := false;
      pick_slot := 0;
      if rid[hdr_q_tag].member then
        pick_ok := slot_free[JOB_SLOTS] & !(grant_ready & grant_slot = JOB_SLOTS);
        pick_slot := JOB_SLOTS;
      else
        for s := JOB_SLOTS-1 to 0 by -1 do
          if slot_free[s] & !(grant_ready & grant_slot = s) then pick_ok := true; pick_slot := s; endif;
        end;
      endif;
      if !rid[hdr_q_tag].soft & !pick_ok then
        action := ACT_RETRY;
      else
        action := ACT_ACCEPT;
        lk_new.accepted := rid[hdr_q_tag].accepted + 1;
        lk_new.live := rid[hdr_q_tag].live + 1;
        if rid[hdr_q_tag].soft then
          lk_slot := rid[hdr_q_tag].slot;
        else
          lk_alloc := true;
          lk_slot := pick_slot;
          lk_new.slot := pick_slot;
        endif;
        if lk_new.accepted = lk_total then
          undefine lk_new;
          lk_new.next_gen := rid[hdr_q_tag].next_gen;
          lk_new.out := false;
          lk_new.due := rid[hdr_q_tag].due;
          lk_new.live := rid[hdr_q_tag].live + 1;
          lk_new.stale := rid[hdr_q_tag].stale;
        endif;
      endif;
    elsif rid[hdr_q_tag].due[hdr_q_gen] != 0 then
      lk_new.due[hdr_q_gen] := rid[hdr_q_tag].due[hdr_q_gen] - 1;
    endif;
  endif;

  -- E0 ARBITRATION
  -- An event on the tag being looked up waits one cycle, so the lookup is applied first.
  hold := e1.valid & hdr_q_valid;
  if hold then hold := hdr_q_tag = e1.tag; endif;
  clear_event(e0);
  take_grant := false;
  if !e1.valid | !hold then
    if result_count > 0 & results[0].shown then
      e0.valid := true; e0.kind := EV_RESULT; e0.tag := results[0].tag;
      e0.gen := results[0].gen; e0.sense := results[0].sense; e0.good := results[0].good;
      e0.slot := results[0].slot;
      e0.stale := results[0].stale;
      if !isundefined(results[0].outcome) then e0.outcome := results[0].outcome; endif;
      for i := 0 to RESULTS-2 do
        if i + 1 < result_count then results[i] := results[i+1]; endif;
      end;
      result_count := result_count - 1;
      undefine results[result_count];
    elsif timer_valid then
      e0.valid := true; e0.kind := EV_TIMER; e0.tag := timer_tag; e0.gen := timer_gen;
      timer_valid := false; undefine timer_tag; undefine timer_gen;
    elsif rdone_valid then
      e0.valid := true; e0.kind := EV_RELEASE; e0.tag := rdone_tag; e0.pass := rdone_pass;
      rdone_valid := false; undefine rdone_tag; undefine rdone_pass;
    elsif dd_valid then
      e0.valid := true; e0.kind := EV_DECODE; e0.tag := dd_tag; e0.pass := dd_pass;
      dd_valid := false; undefine dd_tag; undefine dd_pass;
    elsif rebuild_state = RB_DONE then
      e0.valid := true; e0.kind := EV_RBDONE; e0.tag := rebuild_tag;
      rebuild_state := RB_IDLE; undefine rebuild_tag; undefine rebuild_left;
    elsif rebuild_state = RB_START then
      e0.valid := true; e0.kind := EV_MSTART; e0.tag := rebuild_tag;
      rebuild_state := RB_MEMBER;
    elsif grant_ev_valid then
      e0.valid := true; e0.kind := EV_GRANT; e0.tag := grant_ev_tag;
      take_grant := true;
      -- order: FIFO per queue, and a member pushed before this cycle goes first unless the
      -- job head has been passed, in which case the head has this grant
      if serve_member then
        assert waiting_members.count > 0 & waiting_members.entry[0] = grant_ev_tag
          "member grant out of order";
        -- a passed head has the next grant, so no member grant passes it a second time
        assert head_passes = 0 "member granted ahead of a passed job head";
        head_room := (exists k: set_t do set_free[k] endexists) &
                     (exists s: slot_t do s < JOB_SLOTS & slot_free[s] endexists);
        if waiting_jobs.count > 0 & head_room then head_passes := 1; endif;
        cover "a member grant passes the job head" waiting_jobs.count > 0 & head_room;
      else
        assert waiting_members.count = 0 | head_passes != 0
          "job granted while a member waits and its head was not passed";
        assert waiting_jobs.count > 0 & waiting_jobs.entry[0] = grant_ev_tag
          "job grant out of order";
      endif;
    elsif new_valid then
      e0.valid := true; e0.kind := EV_NEW; e0.tag := new_tag;
      new_valid := false; undefine new_tag;
    endif;
  endif;
  rd_en := e0.valid;
  if rd_en & e2_we then rd_en := e2_tag != e0.tag; endif;
  if rd_en then next_ram_out := ram[e0.tag]; else undefine next_ram_out; endif;

  -- E1 ROW SOURCE
  e1_active := e1.valid & !hold;
  undefine cur;
  if e1.valid then
    if FORWARD_E2 & e2_we & e2_tag = e1.tag then
      cur := e2_row; source := SRC_E2;
    elsif FORWARD_HELD & cap_valid then
      cur := cap_row; source := SRC_HELD;
    elsif FORWARD_WRITTEN & w_valid & w_tag = e1.tag then
      cur := w_row; source := SRC_WRITTEN;
    else
      cur := ram_out; source := SRC_TABLE;
    endif;
  endif;

  -- E1 DECISION
  nx_we := false; read_push := false; dec_push := false; rel_push := false; wait_push := false;
  rbreq_push := false; mdone_push := false; fin_push := false; grant_alloc := false;
  member_ok := false;
  grant_done := false; cmd_issue := false; cmd_abandon := false; result_done := false;
  slot_release := false; step_failed := false; start_read := false; ladder_end := false;
  undefine release_slot;
  undefine nx;
  if e1_active then
    assert !ROW_CHECK | same_row(cur, reference[e1.tag]) "E1 decides on a stale row";
    cover "E1 takes the E2 row" source = SRC_E2;
    cover "E1 takes the held copy" source = SRC_HELD;
    cover "E1 takes the row written the cycle before" source = SRC_WRITTEN;
    cover "E1 takes the held copy for a grant" source = SRC_HELD & e1.kind = EV_GRANT;
    -- A waiting job's other events are stale results, which write no row.
    assert e1.kind != EV_GRANT | source = SRC_HELD | source = SRC_TABLE
      "grant takes the E2 or written row";
    cover "E1 takes a forwarded row for a member start"
      source != SRC_TABLE & e1.kind = EV_MSTART;
    cover "E1 takes a forwarded row for a rebuild done"
      source != SRC_TABLE & e1.kind = EV_RBDONE;

    nx := cur;
    read_live := cur.phase = PH_READ;
    if read_live then read_live := cur.gen = e1.gen; endif;
    id_live := rid[e1.tag].out;
    if id_live then id_live := rid[e1.tag].gen = e1.gen; endif;

    switch e1.kind
    case EV_NEW:
      nx_we := true;
      clear_row(nx);
      nx.soft := false;
      nx.member := false;
      start_read := true;

    case EV_MSTART:
      assert cur.phase = PH_REBUILD "member start outside the rebuild phase";
      nx_we := true;
      nx.soft := false;
      nx.member := true;
      start_read := true;

    case EV_RBDONE:
      assert cur.phase = PH_REBUILD "rebuild done outside the rebuild phase";
      nx_we := true;
      fin_push := true;
      nx.phase := PH_IDLE;

    case EV_GRANT:
      assert cur.phase = PH_WAIT "grant for a job that does not wait";
      nx_we := true;
      grant_done := true;
      start_read := true;
      grant_alloc := true;      -- qualified by the issue below
      nx.soft := true;
      nx.set := grant_set;
      nx.slot := grant_slot;

    case EV_RESULT:
      result_done := true;
      release_slot := e1.slot;
      assert (rid[e1.tag].stale != 0) = e1.stale "result counted for the wrong read";
      if !read_live | rid[e1.tag].stale != 0 then
        slot_release := true;
      elsif !e1.good then
        nx_we := true;
        slot_release := true;
        ladder_end := true;
        if id_live then cmd_abandon := true; endif;
      elsif cur.soft & e1.sense = 0 then
        nx_we := true;
        nx.s0 := e1.outcome;
      elsif cur.soft & e1.sense != SOFT_SENSES-1 then
        nx_we := false;
      else
        nx_we := true;
        if !cur.soft then nx.slot := e1.slot; endif;
        switch (cur.soft ? cur.s0 : e1.outcome)
        case OUT_ERASED:
          slot_release := true;
          ladder_end := true;
        case OUT_BYPASS:
          rel_push := true;
          nx.phase := PH_RELEASE;
        case OUT_FAILED:
          slot_release := true;
          step_failed := true;
        case OUT_DECODE:
          dec_push := true;
          nx.phase := PH_DECODE;
        endswitch;
      endif;

    case EV_DECODE:
      assert cur.phase = PH_DECODE "decode done outside the decode phase";
      nx_we := true;
      if e1.pass then
        rel_push := true;
        nx.phase := PH_RELEASE;
      else
        slot_release := true;
        release_slot := cur.slot;
        step_failed := true;
      endif;

    case EV_RELEASE:
      assert cur.phase = PH_RELEASE | cur.phase = PH_DECODE & e1.pass
        "release done outside the release phase";
      nx_we := true;
      slot_release := true;
      release_slot := cur.slot;
      if e1.pass then ladder_end := true; else step_failed := true; endif;

    case EV_TIMER:
      if id_live & read_live then
        cmd_abandon := true;
        nx_we := true;
        ladder_end := true;
        if cur.soft then
          slot_release := true;
          release_slot := cur.slot;
        endif;
      endif;
    endswitch;

    -- next ladder step
    if step_failed then
      if !cur.soft then
        nx.phase := PH_WAIT;
        wait_push := true;
      elsif !cur.member then
        nx.phase := PH_REBUILD;
        rbreq_push := true;
      else
        ladder_end := true;
      endif;
    endif;

    -- read issue, generations tried in the order g+1, g after the last one used
    issue_ok := false;
    for step := GENS-1 to 0 by -1 do
      if rid[e1.tag].due[(rid[e1.tag].next_gen + step) % GENS] = 0 then
        issue_ok := true;
        issue_gen := (rid[e1.tag].next_gen + step) % GENS;
      endif;
    end;
    if start_read then
      if issue_ok then
        cmd_issue := true;
        read_push := true;
        nx.phase := PH_READ;
        nx.gen := issue_gen;
      else
        ladder_end := true;
        grant_alloc := false;
      endif;
    else
      grant_alloc := false;
    endif;

    if ladder_end then
      if nx.member then
        mdone_push := true;
        member_ok := e1.kind = EV_RELEASE & e1.pass;
        nx.phase := PH_REBUILD;
      else
        fin_push := true;
        nx.phase := PH_IDLE;
      endif;
    endif;
    trim_row(nx);

    -- ownership and data of what leaves E1
    if result_done & e1.stale then
      assert !(nx_we | read_push | dec_push | rel_push | wait_push | rbreq_push | mdone_push |
               fin_push | cmd_abandon) "a result of an earlier read is decided";
    endif;
    if slot_release then
      assert !slot_free[release_slot] & owner[release_slot] = e1.tag
        "slot released by a job that does not hold it";
    endif;
    if dec_push | rel_push then
      assert !slot_free[nx.slot] & owner[nx.slot] = e1.tag "decode or release of a slot not held";
      if nx.soft then
        assert !set_free[nx.set] & set_owner[nx.set] = e1.tag & set_slot[nx.set] = nx.slot
          "soft decode of a set not held";
      endif;
    endif;
    if grant_alloc then
      assert slot_free[grant_slot] "grant takes a slot that is not free";
      assert set_free[grant_set] "grant takes a set that is not free";
      assert (grant_slot = JOB_SLOTS) = cur.member "grant takes a slot of the wrong kind";
    endif;
    if grant_done then
      if cur.member then
        ghost_pop(waiting_members);
      else
        ghost_pop(waiting_jobs);
        head_passes := 0;
      endif;
    endif;

    if nx_we then reference[e1.tag] := nx; endif;
  endif;

  -- READ-ID TABLE
  -- A result is counted down first, so an issue moves to the stale count what is left.
  if e1_active & (cmd_issue | cmd_abandon | result_done) then
    assert !(hdr_q_valid & hdr_q_tag = e1.tag) "lookup and command meet on one entry";
    cmd_new := rid[e1.tag];
    if result_done then
      if cmd_new.stale != 0 then
        cmd_new.stale := cmd_new.stale - 1;
      else
        assert cmd_new.live != 0 "result of a packet that was never accepted";
        cmd_new.live := cmd_new.live - 1;
      endif;
    endif;
    if cmd_issue then
      -- every result of the tag still on its way now belongs to an earlier read
      if e0.valid & e0.kind = EV_RESULT then
        if e0.tag = e1.tag then e0.stale := true; endif;
      endif;
      for i: res_index_t do
        if i < result_count then
          if results[i].tag = e1.tag then results[i].stale := true; endif;
        endif;
      end;
      cmd_new.stale := cmd_new.stale + cmd_new.live;
      cmd_new.live := 0;
      cmd_new.next_gen := (issue_gen + 1) % GENS;
      cmd_new.out := true;
      cmd_new.gen := issue_gen;
      cmd_new.soft := nx.soft;
      cmd_new.member := nx.member;
      cmd_new.accepted := 0;
      if nx.soft then
        cmd_new.set := nx.set;
        cmd_new.slot := nx.slot;
      else
        undefine cmd_new.set;
        undefine cmd_new.slot;
      endif;
    elsif cmd_abandon then
      cmd_new.due[cmd_new.gen] := (cmd_new.soft ? SOFT_SENSES : 1) - cmd_new.accepted;
      undefine cmd_new.gen;
      undefine cmd_new.soft;
      undefine cmd_new.member;
      undefine cmd_new.set;
      undefine cmd_new.slot;
      undefine cmd_new.accepted;
      cmd_new.out := false;
    endif;
    rid[e1.tag] := cmd_new;
  endif;
  if hdr_q_valid then rid[hdr_q_tag] := lk_new; endif;

  -- SLOTS AND SETS
  for s: slot_t do
    take := lk_alloc & pick_slot = s | grant_alloc & grant_slot = s;
    up := action = ACT_ACCEPT & lk_slot = s;
    down := result_done & e1.slot = s;
    flight_next := flight[s] + (up ? 1 : 0) - (down ? 1 : 0);
    pending_next := slot_pending[s] | slot_release & release_slot = s;
    frees[s] := !slot_free[s] & pending_next & flight_next = 0;
    flight[s] := flight_next;
    if take then
      assert slot_free[s] "slot taken while held";
      slot_free[s] := false;
      slot_pending[s] := false;
      if lk_alloc & pick_slot = s then owner[s] := hdr_q_tag; else owner[s] := e1.tag; endif;
    elsif frees[s] then
      slot_free[s] := true;
      slot_pending[s] := false;
      undefine owner[s];
    else
      slot_pending[s] := pending_next;
    endif;
  end;
  for k: set_t do
    if grant_alloc & grant_set = k then
      set_free[k] := false;
      set_slot[k] := grant_slot;
      set_owner[k] := e1.tag;
    elsif !set_free[k] & frees[set_slot[k]] then
      set_free[k] := true;
      undefine set_owner[k];
    endif;
  end;

  -- WAIT QUEUES
  queue_clock(member_queue, grant_done & grant_busy_member);
  queue_clock(job_queue, grant_done & !grant_busy_member);
  if e2_wait then
    if e2_row.member then queue_push(member_queue, e2_tag); else queue_push(job_queue, e2_tag); endif;
  endif;
  if take_grant & serve_member & job_room & job_waits then
    head_passed := true;
  elsif grant_done & !grant_busy_member then
    head_passed := false;
  endif;
  if take_grant then
    grant_busy := true;
    grant_busy_member := serve_member;
  elsif grant_done then
    grant_busy := false;
    grant_busy_member := false;
  endif;

  -- E2 WRITE AND PUSHES
  if e2_we then ram[e2_tag] := e2_row; endif;
  if e2_read then
    assert stream[e2_tag][e2_row.gen].sent = stream[e2_tag][e2_row.gen].total
      "read ID issued with packets of its last use still due";
    stream[e2_tag][e2_row.gen].sent := 0;
    stream[e2_tag][e2_row.gen].total := e2_row.soft ? SOFT_SENSES : 1;
  endif;
  if e2_wait then
    if e2_row.member then ghost_push(waiting_members, e2_tag); else ghost_push(waiting_jobs, e2_tag); endif;
  endif;
  if e2_dec then dec_pending[e2_tag] := true; endif;
  if e2_rel then rel_pending[e2_tag] := true; endif;
  if e2_rbreq then ghost_push(rebuild_queue, e2_tag); endif;
  if e2_mdone then
    assert rebuild_state = RB_MEMBER & rebuild_tag = e2_tag "member report without a member";
    if e2_member_ok & rebuild_left != 0 then
      rebuild_state := RB_START;
      rebuild_left := rebuild_left - 1;
    else
      rebuild_state := RB_DONE;
      undefine rebuild_left;
    endif;
  endif;
  if e2_fin then
    assert active[e2_tag] "job completed twice";
    active[e2_tag] := false;
  endif;

  w_valid := e2_we;
  if e2_we then w_tag := e2_tag; w_row := e2_row; else undefine w_tag; undefine w_row; endif;
  cap_valid := e1.valid & hold;
  if cap_valid then cap_row := cur; else undefine cap_row; endif;

  e2_we := e1_active & nx_we;
  e2_read := e1_active & read_push;
  e2_dec := e1_active & dec_push;
  e2_rel := e1_active & rel_push;
  e2_wait := e1_active & wait_push;
  e2_rbreq := e1_active & rbreq_push;
  e2_mdone := e1_active & mdone_push;
  if e2_mdone then e2_member_ok := member_ok; else undefine e2_member_ok; endif;
  e2_fin := e1_active & fin_push;
  if e1_active then
    e2_tag := e1.tag;
    e2_row := nx;
  else
    undefine e2_tag;
    undefine e2_row;
  endif;
  if !e2_we & !e2_read & !e2_dec & !e2_rel & !e2_wait & !e2_rbreq & !e2_mdone & !e2_fin then
    undefine e2_tag;
    undefine e2_row;
  endif;

  if !e1.valid | !hold then
    e1 := e0;
    ram_out := next_ram_out;
  else
    undefine ram_out;
  endif;

  -- INGEST
  if hdr_q_valid then
    switch action
    case ACT_ACCEPT:
      assert result_count < RESULTS "result queue overflow";
      results[result_count].tag := hdr_q_tag;
      results[result_count].gen := hdr_q_gen;
      results[result_count].sense := hdr_q_sense;
      results[result_count].slot := lk_slot;
      results[result_count].shown := false;
      results[result_count].stale := false;
      result_count := result_count + 1;
      ing_valid := false;
      undefine ing_tag; undefine ing_gen; undefine ing_sense;
    case ACT_RETRY:
      -- the packet stays at the ingest and offers its first beat again
    case ACT_DROP:
      ing_valid := false;
      undefine ing_tag; undefine ing_gen; undefine ing_sense;
    endswitch;
  endif;
  hdr_q_valid := ing_present;
  if ing_present then
    hdr_q_tag := ing_tag; hdr_q_gen := ing_gen; hdr_q_sense := ing_sense;
  else
    undefine hdr_q_tag; undefine hdr_q_gen; undefine hdr_q_sense;
  endif;
  ing_present := false;
  env_step := 0;
end;

-- FIRMWARE
ruleset t: tag_t do
  rule "new job offered"
    env_step < 1 & !active[t] & !new_valid & jobs_started < JOBS
  ==>
  begin
    env_step := 1;
    jobs_started := jobs_started + 1;
    new_valid := true;
    new_tag := t;
    active[t] := true;
  end;
end;

-- CHANNEL AND INGEST
-- Packets of one read come in sense order, packets of different reads in any order.
ruleset t: tag_t; g: gen_t do
  rule "packet reaches the ingest"
    env_step < 2 & !ing_valid & stream[t][g].sent < stream[t][g].total & result_count < RESULTS
  ==>
  begin
    env_step := 2;
    ing_valid := true;
    ing_tag := t;
    ing_gen := g;
    ing_sense := stream[t][g].sent;
    stream[t][g].sent := stream[t][g].sent + 1;
  end;
end;

rule "first beat offered"
  env_step < 3 & ing_valid & !ing_present & !hdr_q_valid
==>
begin
  env_step := 3;
  ing_present := true;
end;

ruleset good: boolean; outcome: outcome_t do
  rule "result offered"
    env_step < 4 & result_count > 0 & !results[0].shown & (good | outcome = OUT_ERASED) &
    (results[0].sense = 0 | outcome = OUT_ERASED) & (good | BAD_LENGTH) &
    (ERASED | outcome != OUT_ERASED | !good | results[0].sense != 0)
  ==>
  begin
    env_step := 4;
    results[0].shown := true;
    results[0].good := good;
    if good & results[0].sense = 0 then
      results[0].outcome := outcome;
    else
      undefine results[0].outcome;
    endif;
  end;
end;

-- READ TIMER
ruleset t: tag_t do
  rule "read timeout"
    env_step < 5 & !timer_valid & rid[t].out
  ==>
  begin
    env_step := 5;
    timer_valid := true;
    timer_tag := t;
    timer_gen := rid[t].gen;
  end;
end;

-- CORES AND RELEASE CHECKER
ruleset t: tag_t; pass: boolean do
  rule "decode done offered"
    env_step < 6 & dec_pending[t] & !dd_valid
  ==>
  begin
    env_step := 6;
    dec_pending[t] := false;
    dd_valid := true;
    dd_tag := t;
    dd_pass := pass;
  end;

  rule "release done offered"
    env_step < 7 & rel_pending[t] & !rdone_valid & (pass | RELEASE_FAIL)
  ==>
  begin
    env_step := 7;
    rel_pending[t] := false;
    rdone_valid := true;
    rdone_tag := t;
    rdone_pass := pass;
  end;
end;

-- The release checker reports a passing bit-flipping result in place of the decode result.
ruleset t: tag_t do
  rule "engine pass offered"
    BF_PASS & env_step < 7 & dec_pending[t] & !rdone_valid & !reference[t].soft &
    !reference[t].member
  ==>
  begin
    env_step := 7;
    dec_pending[t] := false;
    rdone_valid := true;
    rdone_tag := t;
    rdone_pass := true;
  end;
end;

-- REBUILD UNIT
-- One job at a time, with a stripe of 1 to MEMBERS members started in turn. The next member
-- starts only after an OK report, and a refused request ends at once.
ruleset refused: boolean; members: 1..MEMBERS do
  rule "rebuild request taken"
    env_step < 8 & rebuild_state = RB_IDLE & rebuild_queue.count > 0 & (!refused | REFUSAL) &
    (!refused | members = 1)
  ==>
  begin
    env_step := 8;
    rebuild_tag := rebuild_queue.entry[0];
    ghost_pop(rebuild_queue);
    rebuild_state := refused ? RB_DONE : RB_START;
    if !refused then rebuild_left := members - 1; endif;
  end;
end;

-- PROPERTIES

invariant "a held slot has one owner"
  forall t: tag_t do
    (reference[t].phase = PH_DECODE | reference[t].phase = PH_RELEASE |
     reference[t].phase = PH_READ & reference[t].soft)
    -> !slot_free[reference[t].slot] & owner[reference[t].slot] = t
  endforall;

invariant "a soft read holds its set with its slot"
  forall t: tag_t do
    (reference[t].phase = PH_DECODE | reference[t].phase = PH_RELEASE |
     reference[t].phase = PH_READ) & reference[t].soft
    -> !set_free[reference[t].set] & set_owner[reference[t].set] = t
       & set_slot[reference[t].set] = reference[t].slot
  endforall;

invariant "members hold only the member slot"
  forall t: tag_t do
    (reference[t].phase = PH_DECODE | reference[t].phase = PH_RELEASE |
     reference[t].phase = PH_READ & reference[t].soft)
    -> (reference[t].slot = JOB_SLOTS) = reference[t].member
  endforall;

invariant "one soft read per set"
  forall a: tag_t do forall b: tag_t do
    a != b & reference[a].phase = PH_READ & reference[a].soft &
    reference[b].phase = PH_READ & reference[b].soft -> reference[a].set != reference[b].set
  endforall endforall;

liveness "every job completes"
  forall t: tag_t do !active[t] endforall;
