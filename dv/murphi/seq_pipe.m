-- Cycle model of the sequencer's state-table pipeline and its forwarding.

-- SIZES
const
  TAGS: 2;
  GENS: 2;                -- read-ID generations per tag (four in the design)
  SENSES: 2;              -- packets of a read (one or seven in the design)
  WRITTEN_FORWARD: true;  -- forward the row written in the previous cycle, false shows the stale row

type
  tag_t: scalarset(TAGS);
  gen_t: 0..GENS-1;
  sense_t: 0..SENSES-1;
  count_t: 0..SENSES;

  kind_t: enum {EV_ISSUE, EV_TIMEOUT, EV_LOOKUP, EV_RETIRE};
  answer_t: enum {ANS_NONE, ANS_ISSUED, ANS_NO_ID, ANS_ACCEPT, ANS_DROP, ANS_FAIL};

  row_t: record
    out: boolean;         -- read ID outstanding
    gen: gen_t;           -- generation of the last read
    next: count_t;        -- packets of the outstanding read looked up
    due: array [gen_t] of count_t;
  end;

  event_t: record
    valid: boolean;
    kind: kind_t;
    tag: tag_t;
    gen: gen_t;           -- lookup only
    sense: sense_t;       -- lookup only
  end;

  stage_t: record
    valid: boolean;
    tag: tag_t;
    row: row_t;           -- the row after the event
  end;

var
  ram: array [tag_t] of row_t;
  reference: array [tag_t] of row_t;    -- ghost, events applied one at a time in order
  decide_event: event_t;                -- D: table data arrives this cycle
  decide_ram: row_t;                    -- RAM output for the D event, read one cycle earlier
  decide_expect_row: row_t;             -- ghost
  decide_expect_answer: answer_t;       -- ghost
  table_stage: stage_t;                 -- T: retry table read for an issue, and a plain delay
  write_stage: stage_t;                 -- W: RAM written at the end of this cycle
  written: stage_t;                     -- the row written in the previous cycle

-- SEQUENTIAL SEMANTICS
procedure apply(var row: row_t; e: event_t; var answer: answer_t);
var g: gen_t;
begin
  answer := ANS_NONE;
  switch e.kind
  case EV_ISSUE:
    if !row.out then
      g := (row.gen + 1) % GENS;
      if row.due[g] != 0 then g := row.gen; endif;
      if row.due[g] = 0 then
        row.out := true;
        row.gen := g;
        row.next := 0;
        answer := ANS_ISSUED;
      else
        answer := ANS_NO_ID;
      endif;
    endif;
  case EV_TIMEOUT:
    if row.out & row.next < SENSES then
      row.due[row.gen] := SENSES - row.next;
      row.out := false;
      row.next := 0;
    endif;
  case EV_LOOKUP:
    if row.out & row.gen = e.gen & row.next = e.sense then
      row.next := row.next + 1;
      if row.next = SENSES then
        row.out := false;
        row.next := 0;
      endif;
      answer := ANS_ACCEPT;
    elsif row.out & row.gen = e.gen then
      row.due[row.gen] := SENSES - row.next;
      row.out := false;
      row.next := 0;
      answer := ANS_FAIL;
    else
      if row.due[e.gen] > 0 then row.due[e.gen] := row.due[e.gen] - 1; endif;
      answer := ANS_DROP;
    endif;
  case EV_RETIRE:
    for h: gen_t do row.due[h] := 0; end;
  endswitch;
end;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.tag;
  undefine s.row;
end;

procedure clear_decide();
begin
  decide_event.valid := false;
  undefine decide_event.kind;
  undefine decide_event.tag;
  undefine decide_event.gen;
  undefine decide_event.sense;
  undefine decide_ram;
  undefine decide_expect_row;
  undefine decide_expect_answer;
end;

procedure reset_row(var row: row_t);
begin
  row.out := false;
  row.gen := GENS - 1;
  row.next := 0;
  for h: gen_t do row.due[h] := 0; end;
end;

startstate
begin
  for t: tag_t do
    reset_row(ram[t]);
    reset_row(reference[t]);
  end;
  clear_decide();
  clear_stage(table_stage);
  clear_stage(write_stage);
  clear_stage(written);
end;

-- ONE CLOCK CYCLE
-- Every cycle the pipeline advances and at most one new event enters.
procedure clock(e: event_t);
var row: row_t;
var answer: answer_t;
var next_table: stage_t;
var next_decide_ram: row_t;
var expect_answer: answer_t;
begin
  -- D: forward from the youngest older stage with the same tag
  clear_stage(next_table);
  if decide_event.valid then
    if table_stage.valid & table_stage.tag = decide_event.tag then
      row := table_stage.row;
    elsif write_stage.valid & write_stage.tag = decide_event.tag then
      row := write_stage.row;
    elsif WRITTEN_FORWARD & written.valid & written.tag = decide_event.tag then
      row := written.row;
    else
      row := decide_ram;
    endif;
    apply(row, decide_event, answer);
    assert answer = decide_expect_answer "answer differs from the sequential order";
    assert row = decide_expect_row "row differs from the sequential order";
    next_table.valid := true;
    next_table.tag := decide_event.tag;
    next_table.row := row;
  endif;

  -- R: the RAM read sees the table before this cycle's write
  if e.valid then next_decide_ram := ram[e.tag]; endif;

  -- W: write, and keep the written row for one cycle
  if write_stage.valid then
    ram[write_stage.tag] := write_stage.row;
  endif;
  written := write_stage;
  write_stage := table_stage;
  table_stage := next_table;

  clear_decide();
  if e.valid then
    decide_event := e;
    decide_ram := next_decide_ram;
    apply(reference[e.tag], e, expect_answer);
    decide_expect_row := reference[e.tag];
    decide_expect_answer := expect_answer;
  endif;
end;

rule "idle cycle"
  true
==>
var e: event_t;
begin
  e.valid := false;
  clock(e);
end;

ruleset kind: kind_t; t: tag_t do
  rule "event"
    kind != EV_LOOKUP
  ==>
  var e: event_t;
  begin
    e.valid := true;
    e.kind := kind;
    e.tag := t;
    clock(e);
  end;
end;

ruleset t: tag_t; g: gen_t; s: sense_t do
  rule "header lookup"
    true
  ==>
  var e: event_t;
  begin
    e.valid := true;
    e.kind := EV_LOOKUP;
    e.tag := t;
    e.gen := g;
    e.sense := s;
    clock(e);
  end;
end;

-- PROPERTIES
-- With the pipeline empty the table equals the sequential one.
invariant "table matches when the pipeline drains"
  (!decide_event.valid & !table_stage.valid & !write_stage.valid) ->
  forall t: tag_t do ram[t] = reference[t] endforall;
