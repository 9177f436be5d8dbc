-- =============================================================================
-- bat_cache_msg.m: fetch-ahead cache protocol, message level
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================
const
  WAYS     : 2;   -- one set
  LANES    : 2;   -- lanes sharing one tag bank
  TILES    : 3;   -- more tiles than ways, so lines are replaced
  QDEPTH   : 3;   -- request queue entries
  TRACKERS : 2;   -- fills in flight
  WINDOW   : 9;   -- miss numbers kept relative to the frontier
  REF_MAX  : 2;   -- a lookup waits when the count is at this value
  STOPS    : true; -- false checks deadlock without the escape of a stop

type
  way_t     : scalarset(WAYS);
  position_t: 0..WAYS-1;
  lane_t    : 0..LANES-1;
  tile_t    : scalarset(TILES);
  miss_t    : 0..WINDOW-1;   -- distance from the frontier
  offset_t  : 0..WINDOW;
  ref_t     : 0..REF_MAX;
  qindex_t  : 0..QDEPTH-1;
  qcount_t  : 0..QDEPTH;
  tracker_t : scalarset(TRACKERS);

  line_t : record
    tag     : tile_t;
    valid   : boolean;   -- filled, data or border
    pending : boolean;   -- fill outstanding
    failed  : boolean;   -- filled with border after an error response
    refs    : ref_t;
    miss    : miss_t;
  end;

  pair_t : record
    tile : array[lane_t] of tile_t;
    last : boolean;      -- last pair of its band
  end;

  -- Lane part of a queued request; tile is a ghost field for the checks
  slot_t : record
    read    : boolean;
    release : boolean;
    way     : way_t;
    tile    : tile_t;
  end;

  request_t : record
    lane  : array[lane_t] of slot_t;
    stamp : offset_t;    -- misses ahead of it when made, zero once passed
  end;

  fill_t : record
    busy : boolean;
    way  : way_t;
    miss : miss_t;
  end;

  mode_t : enum { WALK, STOPPED };

var
  lines       : array[way_t] of line_t;

  -- Walker and mapper
  mode        : mode_t;
  current     : pair_t;
  lookahead   : pair_t;
  looked_up   : array[lane_t] of boolean;
  run_open    : array[lane_t] of boolean;
  run_way     : array[lane_t] of way_t;
  run_tile    : array[lane_t] of tile_t;

  -- Request queue
  queue       : array[qindex_t] of request_t;
  queue_count : qcount_t;

  -- Miss numbering, issue and fill return
  miss_next   : offset_t;
  miss_queue  : array[position_t] of way_t;
  miss_count  : 0..WAYS;
  trackers    : array[tracker_t] of fill_t;
  completed   : array[miss_t] of boolean;

-- =============================================================================
-- Helpers
-- =============================================================================
-- All misses numbered before the stamp have completed
function passed(stamp : offset_t) : boolean;
begin
  return stamp = 0;
end;

function hit_way(tile : tile_t) : way_t;
begin
  for w : way_t do
    if (lines[w].valid | lines[w].pending) & !lines[w].failed & lines[w].tag = tile then
      return w;
    endif;
  endfor;
  error "hit_way called without a hit";
end;

function has_hit(tile : tile_t) : boolean;
begin
  return exists w : way_t do
    (lines[w].valid | lines[w].pending) & !lines[w].failed & lines[w].tag = tile
  endexists;
end;

function earlier_lanes_done(lane : lane_t) : boolean;
begin
  return forall other : lane_t do other >= lane | looked_up[other] endforall;
end;

procedure clear_slot(var slot : slot_t);
begin
  slot.read := false;
  slot.release := false;
  undefine slot.way;
  undefine slot.tile;
end;

procedure push(request : request_t);
begin
  assert queue_count < QDEPTH "push to a full request queue";
  queue[queue_count] := request;
  queue_count := queue_count + 1;
end;

procedure start_pair(first : pair_t; second : pair_t);
begin
  current := first;
  lookahead := second;
  for lane : lane_t do
    looked_up[lane] := false;
  endfor;
end;

-- =============================================================================
-- Lookup, one lane at a time in lane order
-- =============================================================================
ruleset lane : lane_t do

  rule "lookup continues an open run"
    mode = WALK & !looked_up[lane] & earlier_lanes_done(lane)
    & run_open[lane] & run_tile[lane] = current.tile[lane]
  ==>
  begin
    looked_up[lane] := true;
  end;

  rule "lookup hits"
    mode = WALK & !looked_up[lane] & earlier_lanes_done(lane)
    & !(run_open[lane] & run_tile[lane] = current.tile[lane])
    & has_hit(current.tile[lane])
  ==>
  var w : way_t;
  begin
    assert !run_open[lane] "a lane changed tile while its run was open";
    w := hit_way(current.tile[lane]);
    if lines[w].refs < REF_MAX then
      lines[w].refs := lines[w].refs + 1;
      run_open[lane] := true;
      run_way[lane] := w;
      run_tile[lane] := current.tile[lane];
      looked_up[lane] := true;
    endif;
  end;

  ruleset w : way_t do
    rule "lookup misses and allocates"
      mode = WALK & !looked_up[lane] & earlier_lanes_done(lane)
      & !(run_open[lane] & run_tile[lane] = current.tile[lane])
      & !has_hit(current.tile[lane])
      & lines[w].refs = 0 & !lines[w].pending
    ==>
    begin
      assert !run_open[lane] "a lane changed tile while its run was open";
      if miss_next = WINDOW then
        error "more misses ahead of the frontier than the window holds";
      endif;
      lines[w].tag := current.tile[lane];
      lines[w].valid := false;
      lines[w].pending := true;
      lines[w].failed := false;
      lines[w].refs := 1;
      lines[w].miss := miss_next;
      miss_queue[miss_count] := w;
      miss_count := miss_count + 1;
      miss_next := miss_next + 1;
      run_open[lane] := true;
      run_way[lane] := w;
      run_tile[lane] := current.tile[lane];
      looked_up[lane] := true;
    end;
  end;

end;

-- =============================================================================
-- Request creation, with releases decided one pair ahead
-- =============================================================================
ruleset t0 : tile_t; t1 : tile_t; last : boolean do
  rule "request pushed"
    mode = WALK & queue_count < QDEPTH
    & forall lane : lane_t do looked_up[lane] endforall
  ==>
  var request : request_t;
      following : pair_t;
  begin
    for lane : lane_t do
      request.lane[lane].read := true;
      request.lane[lane].way := run_way[lane];
      request.lane[lane].tile := current.tile[lane];
      request.lane[lane].release := current.last | lookahead.tile[lane] != current.tile[lane];
      if request.lane[lane].release then
        run_open[lane] := false;
        undefine run_way[lane];
        undefine run_tile[lane];
      endif;
    endfor;
    request.stamp := miss_next;
    push(request);
    following.tile[0] := t0;
    following.tile[1] := t1;
    following.last := last;
    start_pair(lookahead, following);
  end;
end;

-- A stop may come at any point of a pair, after some of its lookups
rule "walker stops mid-band"
  STOPS & mode = WALK & !current.last
==>
begin
  mode := STOPPED;
  undefine current;
  undefine lookahead;
  undefine looked_up;
end;

-- The empty pair closes every open run, including runs opened by the cut pair
ruleset t0 : tile_t; t1 : tile_t; u0 : tile_t; u1 : tile_t do
  rule "empty last-of-band pair pushed"
    mode = STOPPED & queue_count < QDEPTH
  ==>
  var request : request_t;
      first : pair_t;
      second : pair_t;
  begin
    for lane : lane_t do
      request.lane[lane].read := false;
      request.lane[lane].release := run_open[lane];
      if run_open[lane] then
        request.lane[lane].way := run_way[lane];
        request.lane[lane].tile := run_tile[lane];
      else
        undefine request.lane[lane].way;
        undefine request.lane[lane].tile;
      endif;
      run_open[lane] := false;
      undefine run_way[lane];
      undefine run_tile[lane];
    endfor;
    request.stamp := miss_next;
    push(request);
    first.tile[0] := t0;
    first.tile[1] := t1;
    first.last := false;
    second.tile[0] := u0;
    second.tile[1] := u1;
    second.last := true;
    start_pair(first, second);
    mode := WALK;
  end;
end;

-- =============================================================================
-- Miss issue in number order, after any number of lost arbitrations
-- =============================================================================
ruleset slot : tracker_t do
  rule "miss issued"
    miss_count > 0 & !trackers[slot].busy
  ==>
  var w : way_t;
  begin
    w := miss_queue[0];
    trackers[slot].busy := true;
    trackers[slot].way := w;
    trackers[slot].miss := lines[w].miss;
    for index : position_t do
      if index + 1 < miss_count then
        miss_queue[index] := miss_queue[index + 1];
      endif;
    endfor;
    miss_count := miss_count - 1;
    undefine miss_queue[miss_count];
  end;
end;

-- =============================================================================
-- Fill return in any order, with or without an error
-- =============================================================================
ruleset slot : tracker_t; bad : boolean do
  rule "fill returns"
    trackers[slot].busy
  ==>
  var w : way_t;
  begin
    w := trackers[slot].way;
    if !lines[w].pending | lines[w].miss != trackers[slot].miss then
      error "fill for a slot that is not waiting for it";
    endif;
    lines[w].pending := false;
    lines[w].valid := true;
    lines[w].failed := bad;
    completed[trackers[slot].miss] := true;
    undefine lines[w].miss;
    trackers[slot].busy := false;
    undefine trackers[slot].way;
    undefine trackers[slot].miss;
  end;
end;

-- Numbers are kept relative to the frontier, so every stored number shifts down
rule "frontier advances"
  completed[0]
==>
begin
  for m : miss_t do
    if m + 1 < WINDOW then
      completed[m] := completed[m + 1];
    else
      completed[m] := false;
    endif;
  endfor;
  miss_next := miss_next - 1;
  for w : way_t do
    if lines[w].pending then
      lines[w].miss := lines[w].miss - 1;
    endif;
  endfor;
  for slot : tracker_t do
    if trackers[slot].busy then
      trackers[slot].miss := trackers[slot].miss - 1;
    endif;
  endfor;
  for index : qindex_t do
    if index < queue_count & queue[index].stamp > 0 then
      queue[index].stamp := queue[index].stamp - 1;
    endif;
  endfor;
end;

-- =============================================================================
-- Filter pop
-- =============================================================================
rule "filter pops a request"
  queue_count > 0 & passed(queue[0].stamp)
==>
var head : request_t;
begin
  head := queue[0];
  for lane : lane_t do
    if head.lane[lane].read then
      if !lines[head.lane[lane].way].valid | lines[head.lane[lane].way].pending then
        error "filter read a slot whose fill is pending";
      endif;
      if lines[head.lane[lane].way].tag != head.lane[lane].tile then
        error "filter read a slot holding another tile";
      endif;
    endif;
    if head.lane[lane].release then
      if lines[head.lane[lane].way].refs = 0 then
        error "release of a slot with no reference";
      endif;
      lines[head.lane[lane].way].refs := lines[head.lane[lane].way].refs - 1;
    endif;
  endfor;
  for index : qindex_t do
    if index + 1 < queue_count then
      queue[index] := queue[index + 1];
    endif;
  endfor;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

-- =============================================================================
-- Reset state
-- =============================================================================
ruleset t0 : tile_t; t1 : tile_t; u0 : tile_t; u1 : tile_t do
  startstate "reset"
  var first : pair_t;
      second : pair_t;
  begin
    for w : way_t do
      undefine lines[w].tag;
      lines[w].valid := false;
      lines[w].pending := false;
      lines[w].failed := false;
      lines[w].refs := 0;
      undefine lines[w].miss;
    endfor;
    for index : position_t do
      undefine miss_queue[index];
    endfor;
    for lane : lane_t do
      run_open[lane] := false;
      undefine run_way[lane];
      undefine run_tile[lane];
    endfor;
    for index : qindex_t do
      undefine queue[index];
    endfor;
    for slot : tracker_t do
      trackers[slot].busy := false;
      undefine trackers[slot].way;
      undefine trackers[slot].miss;
    endfor;
    for m : miss_t do
      completed[m] := false;
    endfor;
    queue_count := 0;
    miss_count := 0;
    miss_next := 0;
    mode := WALK;
    first.tile[0] := t0;
    first.tile[1] := t1;
    first.last := false;
    second.tile[0] := u0;
    second.tile[1] := u1;
    second.last := true;
    start_pair(first, second);
  end;
end;

-- =============================================================================
-- Invariants
-- =============================================================================
invariant "a referenced line is never replaced"
  forall index : qindex_t do
    index >= queue_count |
    forall lane : lane_t do
      !(queue[index].lane[lane].read | queue[index].lane[lane].release)
      | lines[queue[index].lane[lane].way].tag = queue[index].lane[lane].tile
    endforall
  endforall;

invariant "an open run keeps its line"
  forall lane : lane_t do
    !run_open[lane]
    | (lines[run_way[lane]].tag = run_tile[lane] & lines[run_way[lane]].refs > 0)
  endforall;

-- Every reference is held by exactly one open run or one queued release
invariant "reference counts match the references held"
  forall w : way_t do
    lines[w].refs =
      (run_open[0] & run_way[0] = w ? 1 : 0)
      + (run_open[1] & run_way[1] = w ? 1 : 0)
      + (0 < queue_count & queue[0].lane[0].release & queue[0].lane[0].way = w ? 1 : 0)
      + (0 < queue_count & queue[0].lane[1].release & queue[0].lane[1].way = w ? 1 : 0)
      + (1 < queue_count & queue[1].lane[0].release & queue[1].lane[0].way = w ? 1 : 0)
      + (1 < queue_count & queue[1].lane[1].release & queue[1].lane[1].way = w ? 1 : 0)
      + (2 < queue_count & queue[2].lane[0].release & queue[2].lane[0].way = w ? 1 : 0)
      + (2 < queue_count & queue[2].lane[1].release & queue[2].lane[1].way = w ? 1 : 0)
  endforall;

invariant "a pending line has exactly one miss in flight"
  forall w : way_t do
    lines[w].pending =
      ((exists index : position_t do index < miss_count & miss_queue[index] = w endexists)
       | (exists slot : tracker_t do trackers[slot].busy & trackers[slot].way = w endexists))
  endforall;

invariant "a queued stamp never runs ahead of the miss counter"
  forall index : qindex_t do
    index >= queue_count | queue[index].stamp <= miss_next
  endforall;
