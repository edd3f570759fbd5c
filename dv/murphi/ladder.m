-- Message model of the escalation ladder, read IDs and shared resources.

-- SIZES
const
  TAGS: 2;
  GENS: 2;                -- read-ID generations per tag (four in the design)
  SENSES: 2;              -- packets of a soft read (seven in the design)
  RETRY_LIMIT: 0;         -- the walk repeats the sticky read's transitions, so it is left out
  MEMBERS: 1;             -- rebuild members of a stripe
  RUNS: 2;                -- jobs of tag 0 in one run, the other tags run one
  JOB_SLOTS: 2;           -- slots for jobs (seven in the design), the next one is the member slot
  SOFT_SETS: 1;            -- two in the design
  CORES: 2;               -- the last core takes members first
                          -- one bit-flipping engine (two in the design), whose result buffers
                          -- are never all held with two tags
  CHAN: 3;                -- packets in flight
  DUPS: 1;                -- duplicated packets in one run
  LADDER_READS: 1 + RETRY_LIMIT + 1;
  READ_BOUND: LADDER_READS * (1 + MEMBERS);

type
  tag_t: 0..TAGS-1;
  gen_t: 0..GENS-1;
  sense_t: 0..SENSES-1;
  count_t: 0..SENSES;
  slot_t: 0..JOB_SLOTS;
  set_t: 0..SOFT_SETS-1;
  core_t: 0..CORES-1;
  chan_t: 0..CHAN-1;
  qlen_t: 0..TAGS;
  qidx_t: 0..TAGS-1;

  phase_t: enum {FREE, NEED_READ, WAIT_SOFT, TO_REBUILD, WAIT_REBUILD, READING,
                 WAIT_DECODE, DECODING, RELEASING, BF_DECODING, BF_CHECKING, FINISHED};
  step_t: enum {STICKY, RETRY, SOFT};
  status_t: enum {OK, ERASED, UNCORRECTABLE, READ_ERROR};
  outcome_t: enum {OUT_ERASED, OUT_BYPASS, OUT_FAILED, OUT_DECODE};
  slot_state_t: enum {SLOT_FREE, SLOT_HELD, SLOT_ORPHAN};
  ingest_t: enum {ING_IDLE, ING_LOOKUP, ING_LOAD};
  release_t: enum {REL_BYPASS, REL_DECODED, REL_ACCUMULATOR, REL_MEMBER_BYPASS, REL_MEMBER_DECODED};

  packet_t: record
    valid: boolean;
    tag: tag_t;
    gen: gen_t;
    sense: sense_t;
    old: boolean;         -- ghost, its tag has issued a later read since
    dup: boolean;         -- ghost, a copy made by the channel
  end;

  job_t: record
    phase: phase_t;
    step: step_t;
    walk: 0..RETRY_LIMIT;
    member: boolean;
    bf: boolean;          -- its decode request waits for or holds the engine
    rebuild: boolean;     -- holds the rebuild unit
    reads: 0..READ_BOUND;
    runs: 0..RUNS;
    completions: 0..2;    -- ghost, of the current run
    has_slot: boolean;
    slot: slot_t;
    has_set: boolean;
    set: set_t;
    core: core_t;
    release: release_t;
    last_gen: gen_t;
  end;

  read_t: record
    out: boolean;
    gen: gen_t;
    soft: boolean;
    next: count_t;        -- packets looked up
    results: count_t;     -- results received
  end;

  slot_rec_t: record
    state: slot_state_t;
    loading: boolean;
    tag: tag_t;           -- ghost, the tag whose packet wrote it
    old: boolean;         -- ghost, written for an earlier read of that tag
    good: boolean;        -- ghost, written by a whole packet
  end;

  core_rec_t: record
    busy: boolean;        -- decoding or holding its hard decisions
    tag: tag_t;
  end;

var
  job: array [tag_t] of job_t;
  rd: array [tag_t] of read_t;
  due: array [tag_t] of array [gen_t] of count_t;
  slot: array [slot_t] of slot_rec_t;
  soft_set: array [set_t] of slot_rec_t;
  core: array [core_t] of core_rec_t;
  chan: array [chan_t] of packet_t;
  dups: 0..DUPS;
  ingest: ingest_t;
  ing_pkt: packet_t;
  ing_slot: slot_t;
  ing_hard: boolean;      -- the packet is written to a slot, else to a soft set
  ing_set: set_t;
  soft_q: array [qidx_t] of tag_t;
  soft_len: qlen_t;
  rebuild_q: array [qidx_t] of tag_t;
  rebuild_len: qlen_t;
  rebuild_busy: boolean;
  dec_q: array [qidx_t] of tag_t;   -- a request on the engine keeps its place
  dec_len: qlen_t;
  bf_busy: boolean;                  -- the engine decodes

-- COMMON PROCEDURES
function senses_of(soft: boolean): count_t;
begin
  if soft then return SENSES; else return 1; endif;
end;

function runs_of(t: tag_t): 0..RUNS;
begin
  if t = 0 then return RUNS; else return 1; endif;
end;

function chan_free(): 0..CHAN;
var n: 0..CHAN;
begin
  n := 0;
  for c: chan_t do if !chan[c].valid then n := n + 1; endif; end;
  return n;
end;

function tag_in_chan(t: tag_t): boolean;
begin
  return exists c: chan_t do chan[c].valid & chan[c].tag = t endexists;
end;

procedure clear_packet(var p: packet_t);
begin
  p.valid := false;
  undefine p.tag;
  undefine p.gen;
  undefine p.sense;
  undefine p.old;
  undefine p.dup;
end;

procedure put_packet(t: tag_t; g: gen_t; s: sense_t; old: boolean; dup: boolean);
var placed: boolean;
begin
  placed := false;
  for c: chan_t do
    if !placed & !chan[c].valid then
      chan[c].valid := true;
      chan[c].tag := t;
      chan[c].gen := g;
      chan[c].sense := s;
      chan[c].old := old;
      chan[c].dup := dup;
      placed := true;
    endif;
  end;
  assert placed "channel overflow";
end;

procedure free_slot_rec(var s: slot_rec_t);
begin
  if s.loading then
    s.state := SLOT_ORPHAN;
  else
    s.state := SLOT_FREE;
    undefine s.tag;
    undefine s.old;
    undefine s.good;
  endif;
end;

procedure release_resources(t: tag_t);
begin
  if job[t].has_slot then free_slot_rec(slot[job[t].slot]); endif;
  if job[t].has_set then free_slot_rec(soft_set[job[t].set]); endif;
  job[t].has_slot := false;
  undefine job[t].slot;
  job[t].has_set := false;
  undefine job[t].set;
end;

procedure queue_push(var q: array [qidx_t] of tag_t; var len: qlen_t; t: tag_t; front: boolean);
begin
  assert len < TAGS "wait queue overflow";
  if front then
    for i := TAGS-1 to 1 by -1 do
      if i <= len then q[i] := q[i-1]; endif;
    end;
    q[0] := t;
  else
    q[len] := t;
  endif;
  len := len + 1;
end;

procedure queue_pop(var q: array [qidx_t] of tag_t; var len: qlen_t; index: qidx_t);
begin
  for i := 0 to TAGS-2 do
    if i >= index & i + 1 < len then q[i] := q[i+1]; endif;
  end;
  len := len - 1;
  undefine q[len];
end;

procedure finish(t: tag_t; status: status_t);
begin
  release_resources(t);
  if job[t].rebuild then
    job[t].rebuild := false;
    rebuild_busy := false;
  endif;
  job[t].phase := FINISHED;
  job[t].member := false;
  assert !job[t].bf "job ended with its request on the engine";
  undefine job[t].step;
  undefine job[t].walk;
  undefine job[t].core;
  undefine job[t].release;
  job[t].completions := job[t].completions + 1;
  assert job[t].completions = 1 "job completed twice";
end;

-- Abandon the outstanding read with the packets still due.
procedure abandon(t: tag_t);
begin
  if rd[t].out then
    due[t][rd[t].gen] := senses_of(rd[t].soft) - rd[t].next;
    rd[t].out := false;
    undefine rd[t].gen;
    undefine rd[t].soft;
    undefine rd[t].next;
    undefine rd[t].results;
  endif;
end;

procedure go_soft(t: tag_t);
begin
  job[t].step := SOFT;
  undefine job[t].walk;
  job[t].phase := WAIT_SOFT;
  queue_push(soft_q, soft_len, t, job[t].member);
end;

-- A step failed: move to the next one.
procedure step_failed(t: tag_t);
begin
  release_resources(t);
  switch job[t].step
  case STICKY:
    if RETRY_LIMIT > 0 then
      job[t].step := RETRY;
      job[t].walk := 1;
      job[t].phase := NEED_READ;
    else
      go_soft(t);
    endif;
  case RETRY:
    if job[t].walk < RETRY_LIMIT then
      job[t].walk := job[t].walk + 1;
      job[t].phase := NEED_READ;
    else
      go_soft(t);
    endif;
  case SOFT:
    if job[t].member then
      finish(t, UNCORRECTABLE);
    else
      job[t].phase := TO_REBUILD;
      undefine job[t].step;
    endif;
  endswitch;
end;

-- A member passed: the last one sends the accumulator to the check.
procedure member_passed(t: tag_t);
begin
  release_resources(t);
  job[t].phase := RELEASING;
  job[t].release := REL_ACCUMULATOR;
  undefine job[t].step;
  undefine job[t].walk;
end;

procedure start_ladder(t: tag_t; member: boolean);
begin
  job[t].member := member;
  job[t].step := STICKY;
  undefine job[t].walk;
  job[t].phase := NEED_READ;
end;

-- The first request of the core class, whose requests leave the queue in arrival order.
function first_core(i: qidx_t): boolean;
begin
  return i < dec_len & !job[dec_q[i]].bf &
    forall j: qidx_t do j < i -> job[dec_q[j]].bf endforall;
end;

procedure dec_remove(t: tag_t);
begin
  for i: qidx_t do
    if i < dec_len then
      if dec_q[i] = t then queue_pop(dec_q, dec_len, i); endif;
    endif;
  end;
end;

-- Decision on the results of sense 0, first match wins.
procedure decide(t: tag_t; outcome: outcome_t; eligible: boolean);
begin
  switch outcome
  case OUT_ERASED:
    if job[t].member then finish(t, UNCORRECTABLE); else finish(t, ERASED); endif;
  case OUT_BYPASS:
    job[t].phase := RELEASING;
    if job[t].member then job[t].release := REL_MEMBER_BYPASS; else job[t].release := REL_BYPASS; endif;
  case OUT_FAILED:
    step_failed(t);
  case OUT_DECODE:
    job[t].phase := WAIT_DECODE;
    job[t].bf := eligible;
    queue_push(dec_q, dec_len, t, false);
  endswitch;
end;

-- START
startstate
begin
  for t: tag_t do
    job[t].phase := FREE;
    undefine job[t].step;
    undefine job[t].walk;
    job[t].member := false;
    job[t].bf := false;
    job[t].rebuild := false;
    job[t].reads := 0;
    job[t].runs := 0;
    job[t].completions := 0;
    job[t].has_slot := false;
    undefine job[t].slot;
    job[t].has_set := false;
    undefine job[t].set;
    undefine job[t].core;
    undefine job[t].release;
    job[t].last_gen := GENS - 1;
    rd[t].out := false;
    undefine rd[t].gen;
    undefine rd[t].soft;
    undefine rd[t].next;
    undefine rd[t].results;
    for g: gen_t do due[t][g] := 0; end;
    undefine soft_q[t];
    undefine rebuild_q[t];
    undefine dec_q[t];
  end;
  for s: slot_t do
    slot[s].state := SLOT_FREE;
    slot[s].loading := false;
    undefine slot[s].tag;
    undefine slot[s].old;
    undefine slot[s].good;
  end;
  for s: set_t do
    soft_set[s].state := SLOT_FREE;
    soft_set[s].loading := false;
    undefine soft_set[s].tag;
    undefine soft_set[s].old;
    undefine soft_set[s].good;
  end;
  for k: core_t do
    core[k].busy := false;
    undefine core[k].tag;
  end;
  for c: chan_t do clear_packet(chan[c]); end;
  dups := 0;
  ingest := ING_IDLE;
  clear_packet(ing_pkt);
  undefine ing_slot;
  undefine ing_hard;
  undefine ing_set;
  soft_len := 0;
  rebuild_len := 0;
  rebuild_busy := false;
  dec_len := 0;
  bf_busy := false;
end;

-- FIRMWARE
ruleset t: tag_t do
  rule "new job"
    job[t].phase = FREE & job[t].runs < runs_of(t)
  ==>
  begin
    job[t].runs := job[t].runs + 1;
    job[t].completions := 0;
    job[t].reads := 0;
    start_ladder(t, false);
  end;

  rule "completion handshake"
    job[t].phase = FINISHED
  ==>
  begin
    job[t].phase := FREE;
  end;

  -- Firmware retires only after the channel sequencer confirmed that every packet of the tag
  -- has finished its TLAST handshake. A packet waiting at the ingest still counts.
  rule "ID_RETIRE"
    (exists g: gen_t do due[t][g] > 0 endexists) & !tag_in_chan(t) &
    !(ingest != ING_IDLE & ing_pkt.tag = t)
  ==>
  begin
    for g: gen_t do due[t][g] := 0; end;
  end;
end;

-- READ ISSUE
ruleset t: tag_t do
  rule "issue read"
    job[t].phase = NEED_READ & chan_free() >= senses_of(job[t].step = SOFT)
  ==>
  var g: gen_t;
  var found: boolean;
  var soft: boolean;
  begin
    assert !rd[t].out "second read outstanding";
    soft := job[t].step = SOFT;
    found := false;
    g := job[t].last_gen;
    for i := 1 to GENS do
      if !found & due[t][(job[t].last_gen + i) % GENS] = 0 then
        g := (job[t].last_gen + i) % GENS;
        found := true;
      endif;
    end;
    if !found then
      finish(t, READ_ERROR);
    else
      job[t].reads := job[t].reads + 1;
      assert job[t].reads <= READ_BOUND "read bound exceeded";
      -- A duplicate that outlives its read ID cannot be told from a packet of the new read,
      -- so the channel contract excludes it and the model drops it here.
      for c: chan_t do
        if chan[c].valid & chan[c].tag = t & chan[c].gen = g then
          assert chan[c].dup "read ID issued again with its packet in flight";
          clear_packet(chan[c]);
        endif;
      end;
      if ingest != ING_IDLE & ing_pkt.tag = t & ing_pkt.gen = g then
        assert ing_pkt.dup "read ID issued again with its packet at the ingest";
      endif;
      job[t].last_gen := g;
      for c: chan_t do
        if chan[c].valid & chan[c].tag = t then chan[c].old := true; endif;
      end;
      if ingest != ING_IDLE & ing_pkt.tag = t then ing_pkt.old := true; endif;
      for s: slot_t do
        if slot[s].state != SLOT_FREE & !isundefined(slot[s].tag) then
          if slot[s].tag = t then slot[s].old := true; endif;
        endif;
      end;
      rd[t].out := true;
      rd[t].gen := g;
      rd[t].soft := soft;
      rd[t].next := 0;
      rd[t].results := 0;
      for s: sense_t do
        if s < senses_of(soft) then put_packet(t, g, s, false, false); endif;
      end;
      job[t].phase := READING;
    endif;
  end;

  -- The timer stops when the read's last packet starts, and it does not count while the
  -- ingest holds TREADY low for a lookup.
  rule "read timeout"
    job[t].phase = READING & rd[t].out & rd[t].next < senses_of(rd[t].soft) & ingest != ING_LOOKUP
  ==>
  begin
    abandon(t);
    finish(t, READ_ERROR);
  end;
end;

-- CHANNEL
ruleset c: chan_t do
  -- Senses of one read arrive in index order, reads in any order.
  -- A copy is delivered only while its read is outstanding, as a channel that re-sends within a read.
  rule "packet starts"
    chan[c].valid & ingest = ING_IDLE &
    (!chan[c].dup | rd[chan[c].tag].out & rd[chan[c].tag].gen = chan[c].gen) &
    !(exists d: chan_t do chan[d].valid & chan[d].tag = chan[c].tag & chan[d].gen = chan[c].gen
                            & chan[d].old = chan[c].old & chan[d].sense < chan[c].sense endexists)
  ==>
  begin
    ing_pkt := chan[c];
    clear_packet(chan[c]);
    ingest := ING_LOOKUP;
  end;

  rule "packet lost"
    chan[c].valid
  ==>
  begin
    clear_packet(chan[c]);
  end;

  rule "packet duplicated"
    chan[c].valid & dups < DUPS & chan_free() > 0
  ==>
  begin
    dups := dups + 1;
    put_packet(chan[c].tag, chan[c].gen, chan[c].sense, chan[c].old, true);
  end;
end;

-- HEADER LOOKUP
rule "header lookup"
  ingest = ING_LOOKUP
==>
var t: tag_t;
var want: slot_t;
var head_ready: boolean;
var claimed: slot_t;
var found: boolean;
begin
  t := ing_pkt.tag;
  if !rd[t].out | rd[t].gen != ing_pkt.gen then
    -- DROP, and count down an abandoned read
    if due[t][ing_pkt.gen] > 0 then due[t][ing_pkt.gen] := due[t][ing_pkt.gen] - 1; endif;
    clear_packet(ing_pkt);
    ingest := ING_IDLE;
  elsif ing_pkt.sense != rd[t].next then
    -- FAIL, and the failing packet is not counted as one of the read's senses
    assert job[t].phase = READING "lookup FAIL in an unexpected phase";
    abandon(t);
    finish(t, READ_ERROR);
    clear_packet(ing_pkt);
    ingest := ING_IDLE;
  else
    assert job[t].phase = READING "lookup ACCEPT in an unexpected phase";
    assert !ing_pkt.old "late packet taken for a later read";
    -- whichever copy is taken first, the one left behind is the duplicate
    for c: chan_t do
      if chan[c].valid & chan[c].tag = t & chan[c].gen = ing_pkt.gen & !chan[c].old & chan[c].sense = ing_pkt.sense then
        chan[c].dup := true;
      endif;
    end;
    if !rd[t].soft then
      -- hard read: take a slot now, but not the one claimed by a wait queue head that can be
      -- granted, which is the member slot for a member head, else the lowest free job slot
      head_ready := false;
      if soft_len > 0 & exists s: set_t do soft_set[s].state = SLOT_FREE endexists then
        if job[soft_q[0]].member then
          head_ready := slot[JOB_SLOTS].state = SLOT_FREE;
          claimed := JOB_SLOTS;
        else
          head_ready := exists s: slot_t do s < JOB_SLOTS & slot[s].state = SLOT_FREE endexists;
          claimed := 0;
          for s := JOB_SLOTS-1 to 0 by -1 do
            if slot[s].state = SLOT_FREE then claimed := s; endif;
          end;
        endif;
      endif;
      found := false;
      want := JOB_SLOTS;
      if job[t].member then
        found := slot[JOB_SLOTS].state = SLOT_FREE & !(head_ready & claimed = JOB_SLOTS);
      else
        for s := JOB_SLOTS-1 to 0 by -1 do
          if slot[s].state = SLOT_FREE & !(head_ready & claimed = s) then
            want := s;
            found := true;
          endif;
        end;
      endif;
      if found then
        slot[want].state := SLOT_HELD;
        job[t].has_slot := true;
        job[t].slot := want;
        ing_slot := want;
        ing_hard := true;
        slot[want].loading := true;
        rd[t].next := rd[t].next + 1;
        ingest := ING_LOAD;
      endif;
      -- otherwise RETRY, and the packet waits at the ingest with TREADY low
    else
      assert job[t].has_slot & job[t].has_set "soft read without its reservation";
      rd[t].next := rd[t].next + 1;
      if ing_pkt.sense = 0 then
        ing_slot := job[t].slot;
        ing_hard := true;
        slot[ing_slot].loading := true;
      else
        ing_set := job[t].set;
        ing_hard := false;
        soft_set[ing_set].loading := true;
      endif;
      ingest := ING_LOAD;
    endif;
  endif;
end;

-- PACKET END AND RESULT
ruleset good: boolean do
  rule "packet TLAST"
    ingest = ING_LOAD
  ==>
  var t: tag_t;
  var current: boolean;
  begin
    t := ing_pkt.tag;
    if ing_hard then
      slot[ing_slot].loading := false;
      slot[ing_slot].tag := t;
      slot[ing_slot].old := ing_pkt.old;
      slot[ing_slot].good := good;
      if slot[ing_slot].state = SLOT_ORPHAN then
        slot[ing_slot].state := SLOT_FREE;
        undefine slot[ing_slot].tag;
        undefine slot[ing_slot].old;
        undefine slot[ing_slot].good;
      endif;
    else
      soft_set[ing_set].loading := false;
      if soft_set[ing_set].state = SLOT_ORPHAN then soft_set[ing_set].state := SLOT_FREE; endif;
    endif;
    current := rd[t].out & rd[t].gen = ing_pkt.gen;
    if current then
      assert !ing_pkt.old "result of an old read taken for a later read";
      assert ing_pkt.sense = rd[t].results "results out of order";
      rd[t].results := rd[t].results + 1;
      if !good then
        abandon(t);
        finish(t, READ_ERROR);
      elsif rd[t].results = senses_of(rd[t].soft) then
        rd[t].out := false;
        undefine rd[t].gen;
        undefine rd[t].soft;
        undefine rd[t].next;
        undefine rd[t].results;
      endif;
    endif;
    clear_packet(ing_pkt);
    undefine ing_slot;
    undefine ing_hard;
    undefine ing_set;
    ingest := ING_IDLE;
  end;
end;

-- SEQUENCER DECISIONS
-- A hard decode of the job's own die is eligible for the engine when BF_ENABLE is set and the
-- weight is at most BF_WEIGHT_LIMIT, so either way can happen.
ruleset t: tag_t; outcome: outcome_t; eligible: boolean do
  rule "read decided"
    job[t].phase = READING & !rd[t].out & job[t].has_slot & !slot[job[t].slot].loading &
    (eligible -> outcome = OUT_DECODE & !job[t].member & job[t].step != SOFT)
  ==>
  begin
    assert slot[job[t].slot].tag = t & !slot[job[t].slot].old & slot[job[t].slot].good
      "decision on data of another read";
    decide(t, outcome, eligible);
  end;
end;

ruleset t: tag_t do
  rule "soft grant"
    job[t].phase = WAIT_SOFT & soft_len > 0 & soft_q[0] = t &
    (exists s: set_t do soft_set[s].state = SLOT_FREE endexists) &
    (job[t].member & slot[JOB_SLOTS].state = SLOT_FREE |
     !job[t].member & exists s: slot_t do s < JOB_SLOTS & slot[s].state = SLOT_FREE endexists)
  ==>
  begin
    queue_pop(soft_q, soft_len, 0);
    for s: set_t do
      if !job[t].has_set & soft_set[s].state = SLOT_FREE then
        soft_set[s].state := SLOT_HELD;
        job[t].has_set := true;
        job[t].set := s;
      endif;
    end;
    if job[t].member then
      slot[JOB_SLOTS].state := SLOT_HELD;
      job[t].has_slot := true;
      job[t].slot := JOB_SLOTS;
    else
      for s: slot_t do
        if s < JOB_SLOTS & !job[t].has_slot & slot[s].state = SLOT_FREE then
          slot[s].state := SLOT_HELD;
          job[t].has_slot := true;
          job[t].slot := s;
        endif;
      end;
    endif;
    job[t].phase := NEED_READ;
  end;

  rule "rebuild entered"
    job[t].phase = TO_REBUILD
  ==>
  begin
    job[t].phase := WAIT_REBUILD;
    queue_push(rebuild_q, rebuild_len, t, false);
  end;

  -- The rebuild unit checks the entry rule on a request that waits in its queue.
  rule "rebuild refused"
    job[t].phase = WAIT_REBUILD
  ==>
  begin
    for i: qidx_t do
      if i < rebuild_len then
        if rebuild_q[i] = t then queue_pop(rebuild_q, rebuild_len, i); endif;
      endif;
    end;
    finish(t, UNCORRECTABLE);
  end;

  rule "rebuild grant"
    job[t].phase = WAIT_REBUILD & rebuild_len > 0 & rebuild_q[0] = t & !rebuild_busy
  ==>
  begin
    queue_pop(rebuild_q, rebuild_len, 0);
    rebuild_busy := true;
    job[t].rebuild := true;
    start_ladder(t, true);
  end;
end;

-- DISPATCH AND CORES
ruleset k: core_t; i: qidx_t do
  rule "dispatch"
    !core[k].busy & i < dec_len &
    (first_core(i) & !(k = CORES-1 & exists j: qidx_t do j < dec_len & job[dec_q[j]].member endexists)
     | k = CORES-1 & job[dec_q[i]].member &
       !(exists j: qidx_t do j < i & job[dec_q[j]].member endexists))
  ==>
  var t: tag_t;
  begin
    t := dec_q[i];
    assert job[t].phase = WAIT_DECODE "decode request in an unexpected phase";
    queue_pop(dec_q, dec_len, i);
    core[k].busy := true;
    core[k].tag := t;
    job[t].core := k;
    job[t].phase := DECODING;
  end;
end;

ruleset k: core_t; converged: boolean do
  rule "decode done"
    core[k].busy & job[core[k].tag].phase = DECODING & job[core[k].tag].core = k
  ==>
  var t: tag_t;
  begin
    t := core[k].tag;
    if converged then
      job[t].phase := RELEASING;
      if job[t].member then job[t].release := REL_MEMBER_DECODED; else job[t].release := REL_DECODED; endif;
    else
      core[k].busy := false;
      undefine core[k].tag;
      undefine job[t].core;
      step_failed(t);
    endif;
  end;
end;

-- BIT-FLIPPING ENGINE
-- The oldest eligible request takes the engine and keeps its place in the queue. A result that
-- does not converge, or fails the release check, moves it to the core class in that place.
ruleset i: qidx_t do
  rule "engine start"
    !bf_busy & i < dec_len & job[dec_q[i]].bf & job[dec_q[i]].phase = WAIT_DECODE &
    forall j: qidx_t do j < i -> !(job[dec_q[j]].bf & job[dec_q[j]].phase = WAIT_DECODE) endforall
  ==>
  begin
    bf_busy := true;
    job[dec_q[i]].phase := BF_DECODING;
  end;
end;

ruleset t: tag_t; converged: boolean do
  rule "engine result"
    job[t].phase = BF_DECODING
  ==>
  begin
    assert bf_busy & job[t].bf "engine result without an engine decode";
    bf_busy := false;
    if converged then
      job[t].phase := BF_CHECKING;
    else
      job[t].bf := false;
      job[t].phase := WAIT_DECODE;
    endif;
  end;
end;

-- A passing result ends the step as a passing release of a core result does.
ruleset t: tag_t; pass: boolean do
  rule "engine result checked"
    job[t].phase = BF_CHECKING
  ==>
  begin
    assert job[t].has_slot & slot[job[t].slot].tag = t & !slot[job[t].slot].old &
      slot[job[t].slot].good "engine result checked against data of another read";
    job[t].bf := false;
    if pass then
      dec_remove(t);
      finish(t, OK);
    else
      job[t].phase := WAIT_DECODE;
    endif;
  end;
end;

-- RELEASE CHECKER
ruleset t: tag_t; pass: boolean do
  rule "release done"
    job[t].phase = RELEASING & (pass | job[t].release != REL_BYPASS & job[t].release != REL_MEMBER_BYPASS)
  ==>
  var kind: release_t;
  begin
    kind := job[t].release;
    if kind != REL_ACCUMULATOR then
      assert job[t].has_slot & slot[job[t].slot].tag = t & !slot[job[t].slot].old & slot[job[t].slot].good
        "release of data of another read";
    endif;
    if kind = REL_DECODED | kind = REL_MEMBER_DECODED then
      core[job[t].core].busy := false;
      undefine core[job[t].core].tag;
      undefine job[t].core;
    endif;
    if !pass then
      if kind = REL_ACCUMULATOR then finish(t, UNCORRECTABLE); else step_failed(t); endif;
    elsif kind = REL_MEMBER_BYPASS | kind = REL_MEMBER_DECODED then
      member_passed(t);
    else
      finish(t, OK);
    endif;
  end;
end;

-- END OF RUN
-- Every job of the run has completed. This state is not stuck, so the deadlock check passes it.
rule "run complete"
  forall t: tag_t do job[t].phase = FREE & job[t].runs = runs_of(t) endforall
==>
begin
end;

-- PROPERTIES
invariant "one outstanding read per job"
  forall t: tag_t do rd[t].out -> job[t].phase = READING endforall;

invariant "read bound"
  forall t: tag_t do job[t].reads <= READ_BOUND endforall;

invariant "slot owned by one job"
  forall s: slot_t do
    forall a: tag_t do forall b: tag_t do
      (a != b & job[a].has_slot & job[b].has_slot) -> job[a].slot != job[b].slot
    endforall endforall
  endforall;

invariant "members use the member slot"
  forall t: tag_t do (job[t].has_slot & job[t].member) -> job[t].slot = JOB_SLOTS endforall;

invariant "engine requests are hard reads of the job's own die"
  forall t: tag_t do job[t].bf -> !job[t].member & job[t].step != SOFT endforall;

invariant "a decode request keeps its place until it ends"
  forall t: tag_t do
    (job[t].phase = WAIT_DECODE | job[t].phase = BF_DECODING | job[t].phase = BF_CHECKING) ->
    exists i: qidx_t do i < dec_len & dec_q[i] = t endexists
  endforall;

invariant "one rebuild at a time"
  forall a: tag_t do forall b: tag_t do (a != b & job[a].rebuild) -> !job[b].rebuild endforall endforall;

liveness "every job completes"
  forall t: tag_t do job[t].phase = FREE | job[t].phase = FINISHED endforall;
