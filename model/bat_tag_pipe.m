-- =============================================================================
-- bat_tag_pipe.m: one tag bank's lookup and release pipelines, cycle level
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================
const
  WAYS     : 2;     -- one set
  TILES    : 3;
  COUNT_M  : 4;     -- counters wrap at COUNT_M, so the count limit is 3
  REFS_MAX : 2;     -- references taken by one lookup
  STAMP_M  : 1;     -- band sequence wraps at STAMP_M, 1 for no ages
  JOBS     : 1;     -- job queue at the bank
  REQS     : 2;     -- requests holding references, in filter order
  RQ_DEPTH : 2;     -- release queue
  OTHER    : false; -- releases with lanes in a second set
  -- Deliberate faults, used only to show that the checks fire:
  -- 0 the pipelines as the microarchitecture states them
  -- 1 no use word forward from stage 1 to the lookup issued beside it
  -- 2 no release word forward from R1 to the next R1 of the set
  -- 3 the filter's pop ignores the release queue's room
  -- 4 a re-read of a waiting lookup's set does not take R1's word
  -- 5 no release word forward from R1 to the lookup issued beside it
  -- 6 a waiting lookup decides in the cycle before its set is read again
  VARIANT  : 0;

  -- Release entries by the sets of their lanes
  SET_ONLY    : 0;
  OTHER_FIRST : 1;
  OTHER_LAST  : 2;
  OTHER_ONLY  : 3;
  NO_POP      : 4;

  LIMIT    : COUNT_M - 1;
  DUE_MAX  : 4 + 2 * RQ_DEPTH;

type
  way_t   : 0..WAYS-1;
  tile_t  : scalarset(TILES);
  count_t : 0..COUNT_M-1;
  refs_t  : 1..REFS_MAX;
  stamp_t : 0..STAMP_M-1;
  held_t  : 0..COUNT_M * 2;

  job_t : record
    tile  : tile_t;
    refs  : refs_t;
    stamp : stamp_t;
  end;

  use_t : record
    acquire : count_t;
    stamp   : stamp_t;
  end;

  use_row_t   : array[way_t] of use_t;
  count_row_t : array[way_t] of count_t;

  -- References of one request in this bank, released by the filter's pop
  request_t : record
    way  : way_t;
    refs : refs_t;
    tile : tile_t;
  end;

  -- Lanes of one release queue entry. Lanes in a second set, whose lines
  -- are outside the model, take an R0 cycle of their own, before or after
  -- the lanes of the set, as their lane order decides.
  other_t : SET_ONLY..OTHER_ONLY;
  pop_t   : SET_ONLY..NO_POP;     -- the filter's pop and the entry it gives

  release_t : record
    other : other_t;
    way   : way_t;     -- undefined for OTHER_ONLY
    refs  : refs_t;
  end;

var
  -- Line flags, flops
  line_valid   : array[way_t] of boolean;
  line_pending : array[way_t] of boolean;
  -- Tag RAM with its row buffer, which always holds the one set's newest row
  line_tag     : array[way_t] of tile_t;
  rotate       : way_t;

  -- Use RAM, release RAM and release view RAM
  use_ram      : use_row_t;
  release_ram  : count_row_t;
  view_ram     : count_row_t;
  init_active  : boolean;

  -- Job queue and stage 1
  jobs         : array[0..JOBS-1] of job_t;
  job_count    : 0..JOBS;
  valid_s1     : boolean;
  lookup_s1    : job_t;
  -- Stage 1's use and release words, the RAM words or their forwards read
  -- in the previous cycle (fresh_s1) at issue or as a re-read of the set of
  -- a lookup that waited (wait_s1). A waiting lookup has no words in the
  -- first cycle after it waited, because the RAMs were read for the head.
  use_s1       : use_row_t;
  release_s1   : count_row_t;
  fresh_s1     : boolean;
  wait_s1      : boolean;
  -- The tag RAM port writes the row of an allocation in the next cycle
  row_write    : boolean;

  -- Requests and their releases
  requests     : array[0..REQS-1] of request_t;
  request_count : 0..REQS;
  arrive_valid : boolean;      -- releases registered by the request queue
  arrive       : release_t;
  queue        : array[0..RQ_DEPTH-1] of release_t;
  queue_count  : 0..RQ_DEPTH;
  head_applied : boolean;      -- R0 has applied the first set of the head
  apply_valid  : boolean;      -- R1 holds the lanes of the set
  apply        : release_t;
  release_read : count_row_t;  -- release RAM read by R0
  last_valid   : boolean;
  last_row     : count_row_t;

  -- Cycles left until stage 1 must see every release of a line pushed so far
  settle_armed : array[way_t] of boolean;
  settle_due   : array[way_t] of 0..DUE_MAX;

-- =============================================================================
-- Helpers
-- =============================================================================
function requested_on(w : way_t) : held_t;
var total : held_t;
begin
  total := 0;
  for index : 0..REQS-1 do
    if index < request_count then
      if requests[index].way = w then
        total := total + requests[index].refs;
      endif;
    endif;
  endfor;
  return total;
end;

-- References on a way that are held by requests or still on their way to
-- the release RAM
function held_on(w : way_t) : held_t;
var total : held_t;
begin
  total := requested_on(w);
  if arrive_valid then
    if arrive.other != OTHER_ONLY then
      if arrive.way = w then
        total := total + arrive.refs;
      endif;
    endif;
  endif;
  -- The head's lanes in the set have left once R0 applied them first
  for index : 0..RQ_DEPTH-1 do
    if index < queue_count
        & !(index = 0 & head_applied & queue[index].other = OTHER_LAST) then
      if queue[index].other != OTHER_ONLY then
        if queue[index].way = w then
          total := total + queue[index].refs;
        endif;
      endif;
    endif;
  endfor;
  if apply_valid then
    if apply.way = w then
      total := total + apply.refs;
    endif;
  endif;
  return total;
end;

function wrap_count(value : 0..COUNT_M * 2) : count_t;
begin
  return value % COUNT_M;
end;

-- Counters are only added to, subtracted and compared, so the model moves
-- every copy of a way's counters down by the way's release count after each
-- clock. The release RAM then always reads zero, and states that differ only
-- by that offset are one.
function shifted(value : count_t; offset : count_t) : count_t;
begin
  return (value + COUNT_M - offset) % COUNT_M;
end;

procedure normalize_counts();
var offset : count_t;
begin
  if !init_active then
    for w : way_t do
      -- Tags and stamps of invalid lines are never used
      if !line_valid[w] & requested_on(w) = 0 then
        undefine line_tag[w];
      endif;
      if !line_valid[w] then
        use_ram[w].stamp := 0;
        if valid_s1 & fresh_s1 then
          use_s1[w].stamp := 0;
        endif;
      endif;

      offset := release_ram[w];
      use_ram[w].acquire := shifted(use_ram[w].acquire, offset);
      release_ram[w] := 0;
      view_ram[w] := shifted(view_ram[w], offset);
      if valid_s1 & fresh_s1 then
        use_s1[w].acquire := shifted(use_s1[w].acquire, offset);
        release_s1[w] := shifted(release_s1[w], offset);
      endif;
      if apply_valid & !last_valid then
        release_read[w] := shifted(release_read[w], offset);
      endif;
      if last_valid then
        last_row[w] := shifted(last_row[w], offset);
      endif;
    endfor;
  endif;
end;

-- Stamps are held relative to the band sequence, which therefore stays zero
procedure shift_stamps();
begin
  for w : way_t do
    use_ram[w].stamp := (use_ram[w].stamp + STAMP_M - 1) % STAMP_M;
    if valid_s1 & fresh_s1 then
      use_s1[w].stamp := (use_s1[w].stamp + STAMP_M - 1) % STAMP_M;
    endif;
  endfor;
  for index : 0..JOBS-1 do
    if index < job_count then
      jobs[index].stamp := (jobs[index].stamp + STAMP_M - 1) % STAMP_M;
    endif;
  endfor;
  if valid_s1 then
    lookup_s1.stamp := (lookup_s1.stamp + STAMP_M - 1) % STAMP_M;
  endif;
end;

-- =============================================================================
-- One clock
-- =============================================================================
-- Inputs of a cycle: the filter's pop (pop), room in the result and request
-- queues at issue (result_open) and room in the miss queue with the miss
-- window open (miss_open). Jobs, fills and band ends come from rules of their own
-- between two clocks, which is the same as at the clock edge before.
procedure clock(pop : pop_t; result_open : boolean; miss_open : boolean);
var held        : array[way_t] of held_t;
    count_s1    : count_row_t;
    free_s1     : array[way_t] of boolean;
    pool        : array[way_t] of boolean;
    any_invalid : boolean;
    hit         : boolean;
    hit_way     : way_t;
    victim      : way_t;
    found       : boolean;
    chosen      : way_t;
    done        : boolean;
    take        : boolean;
    write_row   : use_row_t;
    issue       : boolean;
    next_use    : use_row_t;
    next_release_s1 : count_row_t;
    r1_set      : boolean;
    next_release : count_row_t;
    base        : count_row_t;
    applied     : count_row_t;
    r0_go       : boolean;
    r0_set      : boolean;
    r0_pop      : boolean;
    r0_entry    : release_t;
    release_ready : boolean;
    popped      : boolean;
    popped_req  : request_t;
    age         : stamp_t;
    other_age   : stamp_t;
    ahead       : 0..DUE_MAX;
begin
  -- ===========================================================================
  -- Stage 1: hit, victim and wait
  -- ===========================================================================
  for w : way_t do
    held[w] := held_on(w);
  endfor;
  done := false;
  take := false;
  hit := false;
  found := false;
  if valid_s1 & (fresh_s1 | VARIANT = 6) then
    if !fresh_s1 then
      error "stage 1 decided on words not read in the cycle before";
    endif;
    for w : way_t do
      if use_s1[w].acquire != use_ram[w].acquire | use_s1[w].stamp != use_ram[w].stamp then
        error "stage 1 sees an acquire count or stamp that is not the use RAM's";
      endif;
      count_s1[w] := wrap_count(use_s1[w].acquire + COUNT_M - release_s1[w]);
      if count_s1[w] < held[w] then
        error "stage 1 sees fewer references on a line than it holds";
      endif;
      if (!settle_armed[w] | settle_due[w] = 0) & count_s1[w] != held[w] then
        error "stage 1 misses a release after the stated time";
      endif;
      free_s1[w] := count_s1[w] = 0 & !line_pending[w];
      if line_valid[w] then
        if line_tag[w] = lookup_s1.tile then
          if hit then
            error "two ways hit";
          endif;
          hit := true;
          hit_way := w;
        endif;
      endif;
    endfor;

    -- Victim order: free invalid ways, else the free valid ways of the
    -- largest age, and the first of them from the way after the last
    -- allocation
    any_invalid := false;
    for w : way_t do
      if free_s1[w] & !line_valid[w] then
        any_invalid := true;
      endif;
    endfor;
    for w : way_t do
      if any_invalid then
        pool[w] := free_s1[w] & !line_valid[w];
      else
        pool[w] := free_s1[w];
        if free_s1[w] then
          age := (lookup_s1.stamp + STAMP_M - use_s1[w].stamp) % STAMP_M;
          for other : way_t do
            if free_s1[other] then
              other_age := (lookup_s1.stamp + STAMP_M - use_s1[other].stamp) % STAMP_M;
              if other_age > age then
                pool[w] := false;
              endif;
            endif;
          endfor;
        endif;
      endif;
    endfor;
    for step : 0..WAYS-1 do
      if !found & pool[(rotate + step) % WAYS] then
        found := true;
        victim := (rotate + step) % WAYS;
      endif;
    endfor;

    if hit then
      chosen := hit_way;
      done := count_s1[hit_way] + lookup_s1.refs <= LIMIT;
      if !done & !settle_armed[hit_way] & held[hit_way] + lookup_s1.refs <= LIMIT then
        error "a hit waited with room in its count";
      endif;
    else
      done := miss_open & found;
      if found then
        chosen := victim;
      endif;
      if !found then
        for w : way_t do
          if held[w] = 0 & !line_pending[w] & !settle_armed[w] then
            error "a miss waited with a free way in its set";
          endif;
        endfor;
      endif;
    endif;
    take := done;

    if take & request_count = REQS then
      error "a lookup found no result place";
    endif;

    if take then
      if !hit & (held[chosen] != 0 | line_pending[chosen]) then
        error "a miss took a line that is referenced or pending";
      endif;
      if held[chosen] + lookup_s1.refs > LIMIT then
        error "a reference count passed its limit";
      endif;
      write_row := use_s1;
      write_row[chosen].acquire := wrap_count(use_s1[chosen].acquire + lookup_s1.refs);
      write_row[chosen].stamp := lookup_s1.stamp;
    endif;
  endif;

  -- ===========================================================================
  -- Issue and RAM reads, which return the words before this cycle's writes
  -- ===========================================================================
  -- The RAMs are read at the head's set whether or not it issues, unless the
  -- tag RAM port writes a row or re-reads the set of a waiting lookup. A
  -- lookup issues only with a result place kept for it, counting the one in
  -- stage 1.
  issue := job_count > 0 & (!valid_s1 | done) & !row_write & !wait_s1 & result_open
           & request_count + (valid_s1 ? 1 : 0) < REQS;

  -- R0 takes one set of the queue head and pops the head with its last set
  r0_go := queue_count > 0;
  r0_set := false;
  r0_pop := false;
  if r0_go then
    r0_entry := queue[0];
    switch r0_entry.other
      case SET_ONLY:    r0_set := true;          r0_pop := true;
      case OTHER_ONLY:  r0_set := false;         r0_pop := true;
      case OTHER_FIRST: r0_set := head_applied;  r0_pop := head_applied;
      case OTHER_LAST:  r0_set := !head_applied; r0_pop := head_applied;
    endswitch;
    if r0_set then
      next_release := release_ram;
    endif;
  endif;

  -- R1 adds to the previous R1 word of the set when that was the last write,
  -- because R0 read the RAM while that word was written
  if apply_valid then
    if last_valid then
      if VARIANT = 2 then
        error "R1 took a release RAM word read while it was written";
      endif;
      base := last_row;
    else
      base := release_read;
    endif;
    applied := base;
    applied[apply.way] := wrap_count(base[apply.way] + apply.refs);
  endif;

  -- Stage 1 words of the next cycle. A word that a RAM returns for a set
  -- written in the same clock is never used, a forward takes its place.
  r1_set := apply_valid;
  if issue then
    if take then
      if VARIANT = 1 then
        error "stage 1 took a use RAM word read while it was written";
      endif;
      next_use := write_row;
    else
      next_use := use_ram;
    endif;
    if r1_set then
      if VARIANT = 5 then
        error "stage 1 took a view RAM word read while it was written";
      endif;
      next_release_s1 := applied;
    else
      next_release_s1 := view_ram;
    endif;
  elsif valid_s1 & !done & wait_s1 then
    -- Only stage 1 writes the use RAM, and it did not this cycle
    next_use := use_ram;
    if r1_set & VARIANT != 4 then
      next_release_s1 := applied;
    else
      next_release_s1 := view_ram;
    endif;
  endif;

  -- ===========================================================================
  -- RAM writes
  -- ===========================================================================
  if init_active then
    for w : way_t do
      use_ram[w].acquire := 0;
      use_ram[w].stamp := 0;
      release_ram[w] := 0;
      view_ram[w] := 0;
    endfor;
    init_active := false;
  endif;
  if take then
    use_ram := write_row;
  endif;
  -- The forward word is kept only while R1 will use it
  if apply_valid then
    release_ram := applied;
    view_ram := applied;
  endif;
  last_valid := apply_valid & r0_set;
  if last_valid then
    last_row := applied;
  else
    undefine last_row;
  endif;

  -- ===========================================================================
  -- Allocation and the request
  -- ===========================================================================
  if take & !hit then
    line_valid[chosen] := true;
    line_pending[chosen] := true;
    line_tag[chosen] := lookup_s1.tile;
    rotate := (chosen + 1) % WAYS;
  endif;

  -- Filter pop of the oldest request, once its line is filled and every
  -- bank has room for its releases
  release_ready := queue_count + (arrive_valid ? 1 : 0) < RQ_DEPTH | VARIANT = 3;
  popped := false;
  if pop = OTHER_ONLY & release_ready then
    popped := true;
  elsif pop != NO_POP & request_count > 0 then
    if !line_pending[requests[0].way] & release_ready then
      popped := true;
      popped_req := requests[0];
      if line_tag[popped_req.way] != popped_req.tile then
        error "the filter read a line that holds another tile";
      endif;
      for index : 0..REQS-1 do
        if index + 1 < request_count then
          requests[index] := requests[index + 1];
        endif;
      endfor;
      request_count := request_count - 1;
      undefine requests[request_count];
    endif;
  endif;

  if take then
    requests[request_count].way := chosen;
    requests[request_count].refs := lookup_s1.refs;
    requests[request_count].tile := lookup_s1.tile;
    request_count := request_count + 1;
  endif;

  -- ===========================================================================
  -- Release queue and pipeline registers
  -- ===========================================================================
  for w : way_t do
    if settle_armed[w] then
      if settle_due[w] = 0 then
        settle_armed[w] := false;
        undefine settle_due[w];
      else
        settle_due[w] := settle_due[w] - 1;
      endif;
    endif;
  endfor;

  if r0_pop then
    for index : 0..RQ_DEPTH-1 do
      if index + 1 < queue_count then
        queue[index] := queue[index + 1];
      endif;
    endfor;
    queue_count := queue_count - 1;
    undefine queue[queue_count];
  endif;
  head_applied := r0_go & !r0_pop;
  if r0_set & !last_valid then
    apply := r0_entry;
    release_read := next_release;
  elsif r0_set then
    apply := r0_entry;
    undefine release_read;
  else
    undefine apply;
    undefine release_read;
  endif;
  apply_valid := r0_set;

  -- R0 cycles ahead of the set's lanes of an arriving entry, counted after
  -- this cycle's R0 step
  if arrive_valid then
    if queue_count = RQ_DEPTH then
      error "a release arrived at a full release queue";
    endif;
    ahead := 0;
    for index : 0..RQ_DEPTH-1 do
      if index < queue_count then
        if queue[index].other = SET_ONLY | queue[index].other = OTHER_ONLY then
          ahead := ahead + 1;
        elsif index = 0 & head_applied then
          ahead := ahead + 1;
        else
          ahead := ahead + 2;
        endif;
      endif;
    endfor;
    if arrive.other = OTHER_FIRST then
      ahead := ahead + 1;
    endif;
    queue[queue_count] := arrive;
    queue_count := queue_count + 1;
    if arrive.other != OTHER_ONLY then
      settle_armed[arrive.way] := true;
      settle_due[arrive.way] := 2 + ahead;
    endif;
  endif;

  if popped then
    arrive_valid := true;
    arrive.other := pop;
    if pop != OTHER_ONLY then
      arrive.way := popped_req.way;
      arrive.refs := popped_req.refs;
    endif;
  else
    arrive_valid := false;
    undefine arrive;
  endif;

  -- ===========================================================================
  -- Stage 1 registers
  -- ===========================================================================
  if issue | (valid_s1 & !done & wait_s1) then
    use_s1 := next_use;
    release_s1 := next_release_s1;
  else
    undefine use_s1;
    undefine release_s1;
  endif;
  fresh_s1 := issue | (valid_s1 & !done & wait_s1);
  wait_s1 := valid_s1 & !done;
  row_write := take & !hit;

  if issue then
    lookup_s1 := jobs[0];
    for index : 0..JOBS-1 do
      if index + 1 < job_count then
        jobs[index] := jobs[index + 1];
      endif;
    endfor;
    job_count := job_count - 1;
    undefine jobs[job_count];
  elsif done then
    undefine lookup_s1;
  endif;
  if issue | done then
    valid_s1 := issue;
  endif;


  normalize_counts();
end;

ruleset pop : pop_t; result_open : boolean; miss_open : boolean do
  rule "clock"
    OTHER | pop = SET_ONLY | pop = NO_POP
  ==>
  begin
    clock(pop, result_open, miss_open);
  end;
end;

-- =============================================================================
-- Jobs, fills, band end and frame start
-- =============================================================================
-- The bank takes a job once its RAMs are cleared
ruleset tile : tile_t; refs : refs_t do
  rule "job"
    !init_active & job_count < JOBS
  ==>
  begin
    jobs[job_count].tile := tile;
    jobs[job_count].refs := refs;
    jobs[job_count].stamp := 0;
    job_count := job_count + 1;
  end;
end;

ruleset w : way_t; fill_error : boolean do
  rule "fill"
    line_pending[w]
  ==>
  begin
    line_pending[w] := false;
    if fill_error then
      line_valid[w] := false;
    endif;
  end;
end;

-- The band sequence advances between two clocks. Every stamp is held
-- relative to the sequence, which stays at zero, so the band end moves the
-- stamps back by one. A frame that takes a new buffer clears every valid
-- flag once the bank holds no lookup.
rule "band end"
  !init_active
==>
begin
  shift_stamps();
end;

rule "new buffer"
  !init_active & job_count = 0 & !valid_s1
==>
begin
  for w : way_t do
    line_valid[w] := false;
  endfor;
end;

-- =============================================================================
-- Reset state
-- =============================================================================
-- The RAMs and every register without a reset start undefined, so a read of
-- one before it is written is an error.
startstate "reset"
begin
  for w : way_t do
    line_valid[w] := false;
    line_pending[w] := false;
    settle_armed[w] := false;
  endfor;
  undefine line_tag;
  undefine settle_due;
  rotate := 0;
  undefine use_ram;
  undefine release_ram;
  undefine view_ram;
  init_active := true;
  undefine jobs;
  job_count := 0;
  valid_s1 := false;
  undefine lookup_s1;
  undefine use_s1;
  undefine release_s1;
  fresh_s1 := false;
  wait_s1 := false;
  row_write := false;
  undefine requests;
  request_count := 0;
  arrive_valid := false;
  undefine arrive;
  undefine queue;
  queue_count := 0;
  head_applied := false;
  apply_valid := false;
  undefine apply;
  undefine release_read;
  last_valid := false;
  undefine last_row;
end;

-- =============================================================================
-- Invariants
-- =============================================================================
invariant "a referenced line keeps its tile"
  forall index : 0..REQS-1 do
    index >= request_count | line_tag[requests[index].way] = requests[index].tile
  endforall;

invariant "reference counts match the references held"
  init_active |
  forall w : way_t do
    wrap_count(use_ram[w].acquire + COUNT_M - release_ram[w]) = held_on(w)
  endforall;

invariant "a reference count stays within its limit"
  forall w : way_t do
    held_on(w) <= LIMIT
  endforall;

invariant "the release view holds the release RAM's words"
  init_active |
  forall w : way_t do
    view_ram[w] = release_ram[w]
  endforall;
