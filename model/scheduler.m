-- Scheduler pipeline, cycle by cycle: accelerator turn, head read at the first
-- stage, cell credits read one cycle before the commit, re-validation and
-- dequeue at commit with the runner-up taken when the winner is gone, head
-- refill with the enqueue bypass, credit returns.

const
  NUM_ACCS : 2;
  NUM_STREAMS : 2;
  QUEUE_DEPTH : 2;        -- entries behind the head
  STAGES : 3;             -- read, reduce, commit
  REFILL_CYCLES : 2;      -- head invalid after a dequeue until the next entry is read
  ADV_JOBS : 1;
  ADV_CELLS : 3;
  MAX_CELLS : 2;
  ID_COUNT : 6;           -- ghost tile numbers per stream, wrapping

type
  acc_t : 0..NUM_ACCS-1;
  stream_t : 0..NUM_STREAMS-1;
  stage_t : 0..STAGES-1;
  cells_t : 1..MAX_CELLS;
  id_t : 0..ID_COUNT-1;

  tile_t : record
    id : id_t;
    cells : cells_t;
  end;

  head_t : record
    valid : boolean;
    tile : tile_t;
  end;

  pick_t : record
    found : boolean;
    stream : stream_t;
    tile : tile_t;
  end;

  decision_t : record
    valid : boolean;
    acc : acc_t;
    first : pick_t;
    second : pick_t;
    cells_seen : 0..ADV_CELLS;  -- cell credits one cycle before the commit
  end;

var
  head : array [stream_t] of head_t;
  queue : array [stream_t] of array [0..QUEUE_DEPTH-1] of tile_t;
  queue_count : array [stream_t] of 0..QUEUE_DEPTH;
  refill : array [stream_t] of 0..REFILL_CYCLES;
  next_id : array [stream_t] of id_t;          -- ghost: number of the next tile enqueued
  expected_id : array [stream_t] of id_t;      -- ghost: number of the next tile to dispatch

  pipe : array [stage_t] of decision_t;
  in_pipe : array [acc_t] of boolean;
  turn : acc_t;

  job_credits : array [acc_t] of 0..ADV_JOBS;
  cell_credits : array [acc_t] of 0..ADV_CELLS;
  returns_owed : array [acc_t] of 0..ADV_JOBS; -- ghost: jobs the accelerator holds

-- HELPERS
procedure load_head(s : stream_t);
begin
  head[s].valid := true;
  head[s].tile := queue[s][0];
  for i : 0..QUEUE_DEPTH-2 do queue[s][i] := queue[s][i+1]; endfor;
  undefine queue[s][QUEUE_DEPTH-1];
  queue_count[s] := queue_count[s] - 1;
end;

function eligible(a : acc_t; s : stream_t) : boolean;
begin
  return head[s].valid & head[s].tile.cells <= ADV_CELLS;
end;

function at_head(p : pick_t) : boolean;
begin
  return p.found & head[p.stream].valid & head[p.stream].tile.id = p.tile.id;
end;

-- ONE CLOCK CYCLE, with the environment's choices as parameters
ruleset enqueue_stream : 0..NUM_STREAMS; enqueue_cells : cells_t;
        return_acc : 0..NUM_ACCS do
rule "cycle"
  (enqueue_stream = NUM_STREAMS | queue_count[enqueue_stream] < QUEUE_DEPTH)
  & (return_acc = NUM_ACCS | returns_owed[return_acc] > 0)
==>
var
  commit : decision_t;
  pick : pick_t;
  dequeued : array [stream_t] of boolean;
  chosen : 0..NUM_ACCS;
  best : 0..NUM_STREAMS;
  runner : 0..NUM_STREAMS;
begin
  for s : stream_t do dequeued[s] := false; endfor;

  -- CREDIT READ for the decision that commits next cycle. Its accelerator has no
  -- other decision in the pipeline, so only a return can change them meanwhile.
  if pipe[STAGES-2].valid then
    pipe[STAGES-2].cells_seen := cell_credits[pipe[STAGES-2].acc];
  endif;

  -- COMMIT, against the state as it is now
  commit := pipe[STAGES-1];
  if commit.valid then
    in_pipe[commit.acc] := false;
    if at_head(commit.first) then
      pick := commit.first;
    else
      pick := commit.second;
    endif;
    if at_head(pick)
       & commit.cells_seen >= pick.tile.cells
       & job_credits[commit.acc] >= 1 then
      assert pick.tile.id = expected_id[pick.stream] "stream order broken or tile sent twice";
      expected_id[pick.stream] := (expected_id[pick.stream] + 1) % ID_COUNT;
      job_credits[commit.acc] := job_credits[commit.acc] - 1;
      cell_credits[commit.acc] := cell_credits[commit.acc] - pick.tile.cells;
      returns_owed[commit.acc] := returns_owed[commit.acc] + 1;
      head[pick.stream].valid := false;
      undefine head[pick.stream].tile;
      refill[pick.stream] := REFILL_CYCLES;
      dequeued[pick.stream] := true;
    endif;
  endif;

  -- ADVANCE
  for k := STAGES-1 to 1 by -1 do pipe[k] := pipe[k-1]; endfor;
  undefine pipe[0];
  pipe[0].valid := false;

  -- SELECT THE NEXT ACCELERATOR AND READ THE HEADS
  chosen := NUM_ACCS;
  for i : acc_t do
    if chosen = NUM_ACCS then
      if !in_pipe[(turn + i) % NUM_ACCS] & job_credits[(turn + i) % NUM_ACCS] >= 1 then
        chosen := (turn + i) % NUM_ACCS;
      endif;
    endif;
  endfor;
  if chosen != NUM_ACCS then
    in_pipe[chosen] := true;
    turn := (chosen + 1) % NUM_ACCS;
    pipe[0].valid := true;
    pipe[0].acc := chosen;
    best := NUM_STREAMS;
    runner := NUM_STREAMS;
    for s : stream_t do
      if !dequeued[s] & eligible(chosen, s) then
        if best = NUM_STREAMS then
          best := s;
        elsif runner = NUM_STREAMS then
          runner := s;
        endif;
      endif;
    endfor;
    pipe[0].first.found := best != NUM_STREAMS;
    if best != NUM_STREAMS then
      pipe[0].first.stream := best;
      pipe[0].first.tile := head[best].tile;
    endif;
    pipe[0].second.found := runner != NUM_STREAMS;
    if runner != NUM_STREAMS then
      pipe[0].second.stream := runner;
      pipe[0].second.tile := head[runner].tile;
    endif;
  endif;

  -- HEAD REFILL
  for s : stream_t do
    if !dequeued[s] & refill[s] > 0 then
      refill[s] := refill[s] - 1;
      if refill[s] = 0 & queue_count[s] > 0 then load_head(s); endif;
    endif;
  endfor;

  -- ENQUEUE, loading an empty head directly
  if enqueue_stream != NUM_STREAMS then
    queue[enqueue_stream][queue_count[enqueue_stream]].id := next_id[enqueue_stream];
    queue[enqueue_stream][queue_count[enqueue_stream]].cells := enqueue_cells;
    queue_count[enqueue_stream] := queue_count[enqueue_stream] + 1;
    next_id[enqueue_stream] := (next_id[enqueue_stream] + 1) % ID_COUNT;
    if !head[enqueue_stream].valid & refill[enqueue_stream] = 0
       & queue_count[enqueue_stream] = 1 & !dequeued[enqueue_stream] then
      load_head(enqueue_stream);
    endif;
  endif;

  -- CREDIT RETURN, one job with its cells at most per cycle
  if return_acc != NUM_ACCS then
    returns_owed[return_acc] := returns_owed[return_acc] - 1;
    job_credits[return_acc] := job_credits[return_acc] + 1;
    cell_credits[return_acc] := ADV_CELLS;
  endif;
end;
end;

startstate
begin
  for s : stream_t do
    head[s].valid := false;
    queue_count[s] := 0;
    refill[s] := 0;
    next_id[s] := 0;
    expected_id[s] := 0;
  endfor;
  for k : stage_t do pipe[k].valid := false; endfor;
  for a : acc_t do
    in_pipe[a] := false;
    job_credits[a] := ADV_JOBS;
    cell_credits[a] := ADV_CELLS;
    returns_owed[a] := 0;
  endfor;
  turn := 0;
end;

-- PROPERTIES
invariant "one decision per accelerator in the pipeline"
  forall a : acc_t do
    (exists k : stage_t do pipe[k].valid & pipe[k].acc = a end) = in_pipe[a]
  end;

invariant "at most one decision per accelerator"
  forall j : stage_t do forall k : stage_t do
    (j != k & pipe[j].valid & pipe[k].valid) -> pipe[j].acc != pipe[k].acc
  end end;

invariant "credits and jobs held never above advertised"
  forall a : acc_t do job_credits[a] + returns_owed[a] <= ADV_JOBS end;

invariant "an empty head with entries behind it is being refilled"
  forall s : stream_t do (!head[s].valid & queue_count[s] > 0) -> refill[s] > 0 end;

invariant "the head is the oldest tile not yet sent"
  forall s : stream_t do head[s].valid -> head[s].tile.id = expected_id[s] end;
