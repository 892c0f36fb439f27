-- Accelerator link: dispatch under job and cell credits, credit return,
-- out-of-order results, timeout, error and reset flush, tag reuse.

const
  NUM_TAGS : 2;
  ADV_JOBS : 2;
  ADV_CELLS : 3;
  MAX_CELLS : 2;          -- cells of one tile
  GEN_COUNT : 4;          -- generations wrap
  LIFE_COUNT : 8;         -- ghost: tile lives of one tag, twice the generations
  LINK_DEPTH : 2;         -- tiles in flight on the stream to the accelerator
  RETURN_DEPTH : 3;       -- result and credit messages in flight back
  QUARANTINE : true;      -- a timed-out tag stays held until its result or a flush

type
  tag_t : 0..NUM_TAGS-1;
  gen_t : 0..GEN_COUNT-1;
  life_t : 0..LIFE_COUNT-1;
  cells_t : 1..MAX_CELLS;
  jobs_t : 0..ADV_JOBS;
  credit_t : 0..ADV_CELLS;
  tag_state_t : enum { FREE, QUEUED, DISPATCHED, WRITING, TIMED_OUT };
  flush_t : enum { RUN, REQUEST, WAIT_RELEASE };

  job_t : record
    tag : tag_t;
    gen : gen_t;
    life : life_t;
    cells : cells_t;
  end;

  back_kind_t : enum { RESULT, CREDIT };
  back_t : record
    kind : back_kind_t;
    tag : tag_t;
    gen : gen_t;
    life : life_t;
    cells : cells_t;
  end;

var
  -- FABRIC
  state : array [tag_t] of tag_state_t;
  gen : array [tag_t] of gen_t;
  cells : array [tag_t] of cells_t;
  ended : array [tag_t] of boolean;      -- outcome given for the current generation
  life : array [tag_t] of life_t;        -- ghost: which tile the tag holds
  job_credits : jobs_t;
  cell_credits : credit_t;
  flush : flush_t;
  reset_request : boolean;

  -- LINK
  link : array [0..LINK_DEPTH-1] of job_t;
  link_count : 0..LINK_DEPTH;
  back : array [0..RETURN_DEPTH-1] of back_t;
  back_count : 0..RETURN_DEPTH;

  -- ACCELERATOR
  held : array [0..ADV_JOBS] of job_t;   -- one spare entry so an overflow is seen
  held_valid : array [0..ADV_JOBS] of boolean;
  acc_reset : boolean;
  acc_error : boolean;

-- HELPERS
function held_jobs() : 0..ADV_JOBS+1;
var n : 0..ADV_JOBS+1;
begin
  n := 0;
  for i : 0..ADV_JOBS do if held_valid[i] then n := n + 1; endif; endfor;
  return n;
end;

function held_cells() : 0..(ADV_JOBS+1)*MAX_CELLS;
var n : 0..(ADV_JOBS+1)*MAX_CELLS;
begin
  n := 0;
  for i : 0..ADV_JOBS do if held_valid[i] then n := n + held[i].cells; endif; endfor;
  return n;
end;

function link_cells() : 0..LINK_DEPTH*MAX_CELLS;
var n : 0..LINK_DEPTH*MAX_CELLS;
begin
  n := 0;
  for i : 0..LINK_DEPTH-1 do if i < link_count then n := n + link[i].cells; endif; endfor;
  return n;
end;

function returning_jobs() : 0..RETURN_DEPTH;
var n : 0..RETURN_DEPTH;
begin
  n := 0;
  for i : 0..RETURN_DEPTH-1 do
    if i < back_count & back[i].kind = CREDIT then n := n + 1; endif;
  endfor;
  return n;
end;

procedure end_tag(t : tag_t);
begin
  assert !ended[t] "tile outcome given twice";
  ended[t] := true;
  state[t] := FREE;
  gen[t] := (gen[t] + 1) % GEN_COUNT;
end;

procedure push_back(kind : back_kind_t; t : tag_t; g : gen_t; l : life_t; c : cells_t);
begin
  back[back_count].kind := kind;
  back[back_count].life := l;
  back[back_count].tag := t;
  back[back_count].gen := g;
  back[back_count].cells := c;
  back_count := back_count + 1;
end;

procedure pop_back();
begin
  for i : 0..RETURN_DEPTH-2 do back[i] := back[i+1]; endfor;
  undefine back[RETURN_DEPTH-1];
  back_count := back_count - 1;
end;

procedure start_flush();
begin
  flush := REQUEST;
  reset_request := true;
  job_credits := 0;
  cell_credits := 0;
  for t : tag_t do
    if state[t] = DISPATCHED | state[t] = WRITING then end_tag(t); endif;
    if state[t] = TIMED_OUT then state[t] := FREE; gen[t] := (gen[t] + 1) % GEN_COUNT; endif;
  endfor;
end;

-- FABRIC RULES
ruleset t : tag_t; c : cells_t do
  rule "admit"
    state[t] = FREE
  ==>
    state[t] := QUEUED;
    cells[t] := c;
    ended[t] := false;
    life[t] := (life[t] + 1) % LIFE_COUNT;
  end;
end;

ruleset t : tag_t do
  rule "dispatch"
    state[t] = QUEUED & flush = RUN & job_credits >= 1 & cell_credits >= cells[t]
    & link_count < LINK_DEPTH & !acc_reset
  ==>
    state[t] := DISPATCHED;
    job_credits := job_credits - 1;
    cell_credits := cell_credits - cells[t];
    link[link_count].tag := t;
    link[link_count].gen := gen[t];
    link[link_count].cells := cells[t];
    link[link_count].life := life[t];
    link_count := link_count + 1;
  end;

  rule "drop queued"
    state[t] = QUEUED
  ==>
    end_tag(t);
  end;

  rule "write done"
    state[t] = WRITING
  ==>
    end_tag(t);
  end;

  rule "timeout"
    state[t] = DISPATCHED & flush = RUN
  ==>
    assert !ended[t] "timeout after outcome";
    ended[t] := true;
    if QUARANTINE then
      state[t] := TIMED_OUT;
    else
      state[t] := FREE;
      gen[t] := (gen[t] + 1) % GEN_COUNT;
    endif;
  end;
end;

rule "take result or credit"
  back_count > 0
==>
  if back[0].kind = CREDIT then
    if flush = RUN then
      if job_credits < ADV_JOBS then job_credits := job_credits + 1; endif;
      if cell_credits + back[0].cells <= ADV_CELLS then
        cell_credits := cell_credits + back[0].cells;
      else
        cell_credits := ADV_CELLS;
      endif;
    endif;
  elsif flush = RUN then
    if state[back[0].tag] = DISPATCHED & gen[back[0].tag] = back[0].gen then
      assert life[back[0].tag] = back[0].life "result taken for another tile of the same tag";
      state[back[0].tag] := WRITING;
    elsif state[back[0].tag] = TIMED_OUT & gen[back[0].tag] = back[0].gen then
      state[back[0].tag] := FREE;
      gen[back[0].tag] := (gen[back[0].tag] + 1) % GEN_COUNT;
    endif;
  endif;
  pop_back();
end;

rule "flush on error or register"
  flush = RUN & (acc_error | acc_reset)
==>
  start_flush();
end;

rule "flush by software"
  flush = RUN
==>
  start_flush();
end;

rule "reset seen"
  flush = REQUEST & acc_reset
==>
  flush := WAIT_RELEASE;
  reset_request := false;
end;

rule "flush end"
  flush = WAIT_RELEASE & !acc_reset & !acc_error
==>
  flush := RUN;
  job_credits := ADV_JOBS;
  cell_credits := ADV_CELLS;
end;

-- ACCELERATOR RULES
rule "accelerator takes a tile"
  link_count > 0 & !acc_reset
==>
  for i : 0..ADV_JOBS do
    if !held_valid[i] then
      held[i] := link[0];
      held_valid[i] := true;
      for j : 0..LINK_DEPTH-2 do link[j] := link[j+1]; endfor;
      undefine link[LINK_DEPTH-1];
      link_count := link_count - 1;
      return;
    endif;
  endfor;
  error "accelerator job slots overrun";
end;

ruleset i : 0..ADV_JOBS do
  rule "accelerator finishes a job, out of order"
    held_valid[i] & !acc_reset & back_count + 2 <= RETURN_DEPTH
  ==>
    push_back(RESULT, held[i].tag, held[i].gen, held[i].life, held[i].cells);
    push_back(CREDIT, held[i].tag, held[i].gen, held[i].life, held[i].cells);
    held_valid[i] := false;
    undefine held[i];
  end;
end;

rule "accelerator fails"
  !acc_error & !acc_reset
==>
  acc_error := true;
end;

rule "accelerator reset asserted"
  !acc_reset & (reset_request | acc_error)
==>
  acc_reset := true;
  acc_error := false;
  for i : 0..ADV_JOBS do held_valid[i] := false; undefine held[i]; endfor;
  -- The link is reset with the accelerator and the egress engine discards the rest
  for j : 0..LINK_DEPTH-1 do undefine link[j]; endfor;
  link_count := 0;

  -- Results and credit returns not yet presented die with the accelerator's reset
  for j : 0..RETURN_DEPTH-1 do undefine back[j]; endfor;
  back_count := 0;
end;

rule "accelerator reset released"
  acc_reset
==>
  acc_reset := false;
end;

startstate
begin
  for t : tag_t do
    state[t] := FREE;
    gen[t] := 0;
    cells[t] := 1;
    ended[t] := true;
    life[t] := 0;
  endfor;
  job_credits := 0;
  cell_credits := 0;
  flush := REQUEST;
  reset_request := true;
  link_count := 0;
  back_count := 0;
  for i : 0..ADV_JOBS do held_valid[i] := false; endfor;
  acc_reset := false;
  acc_error := false;
end;

-- PROPERTIES
invariant "credits never above advertised"
  job_credits <= ADV_JOBS & cell_credits <= ADV_CELLS;

invariant "accelerator never holds more jobs than it advertised"
  held_jobs() + link_count <= ADV_JOBS;

invariant "accelerator never holds more cells than it advertised"
  held_cells() + link_cells() <= ADV_CELLS;

invariant "credits plus jobs out never above advertised"
  flush != RUN | job_credits + held_jobs() + link_count + returning_jobs() <= ADV_JOBS;

invariant "a writing tile belongs to its generation"
  forall t : tag_t do state[t] = WRITING -> !ended[t] end;
