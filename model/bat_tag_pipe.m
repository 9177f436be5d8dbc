-- =============================================================================
-- bat_tag_pipe.m: one tag bank's lookup pipeline, cycle level
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================
const
  WAYS    : 2;      -- one set
  TILES   : 3;
  INQ     : 2;      -- lookups queued at the bank
  HELD    : 3;      -- references held by queued requests and open runs
  REF_MAX : 3;
  AGE_MAX : 1;      -- bands since last use, saturating
  -- Count update variants:
  -- 0 as written, lookup and release each write the count they read
  -- 1 one merged count write per cycle, stage 2 still uses its stage 1 read
  -- 2 one merged count write on the current counts, stage 1 read bypassed
  -- 3 stage 2 decides from a copy of the set made at the read and kept
  --   current, and its count write lands one cycle later with that cycle's
  --   release
  VARIANT : 0;

type
  way_t   : 0..WAYS-1;
  tile_t  : 0..TILES-1;
  ref_t   : 0..REF_MAX;
  age_t   : 0..AGE_MAX;

  line_t : record
    tag     : tile_t;
    valid   : boolean;
    pending : boolean;
    refs    : ref_t;
    age     : age_t;
  end;

  set_t : array[way_t] of line_t;

  lookup_t : record
    busy : boolean;
    tile : tile_t;
    view : set_t;       -- set as read in stage 1
  end;

  held_t : record
    way  : way_t;
    tile : tile_t;
  end;

var
  lines      : set_t;
  inq        : array[0..INQ-1] of tile_t;
  inq_count  : 0..INQ;
  stage1     : lookup_t;
  stage2     : lookup_t;
  held       : array[0..HELD-1] of held_t;
  held_count : 0..HELD;
  take_busy  : boolean;  -- variant 3, count write of the last lookup
  take_way   : way_t;

-- =============================================================================
-- Helpers
-- =============================================================================
function held_on(w : way_t) : 0..HELD;
var total : 0..HELD;
begin
  total := 0;
  for index : 0..HELD-1 do
    if index < held_count & held[index].way = w then
      total := total + 1;
    endif;
  endfor;
  return total;
end;

-- Lines with the count write in flight applied
function current_lines() : set_t;
var total : set_t;
begin
  total := lines;
  if take_busy then
    total[take_way].refs := total[take_way].refs + 1;
  endif;
  return total;
end;

function count_of(w : way_t) : ref_t;
begin
  if take_busy & take_way = w then
    return lines[w].refs + 1;
  endif;
  return lines[w].refs;
end;

-- Variant 3: tags and ages reach stage 2 exactly, through the row buffer
-- and the stamp forwarding, so the copy takes them from the lines
procedure exact_tags(var set : set_t);
begin
  for w : way_t do
    if isundefined(lines[w].tag) then
      undefine set[w].tag;
    else
      set[w].tag := lines[w].tag;
    endif;
    set[w].age := lines[w].age;
  endfor;
end;

procedure clear_lookup(var stage : lookup_t);
begin
  stage.busy := false;
  undefine stage.tile;
  undefine stage.view;
end;

-- =============================================================================
-- One clock
-- =============================================================================
-- Inputs per cycle: a new lookup (TILES for none), the oldest held
-- reference released by the filter, and a fill completing (WAYS for none).
ruleset arrive : 0..TILES; release : boolean; fill : 0..WAYS do
  rule "clock"
    (arrive = TILES | inq_count < INQ)
    & (!release | held_count > 0)
    & (fill = WAYS | lines[fill].pending)
  ==>
  var before : set_t;
      current : set_t;
      view   : set_t;
      copy   : set_t;
      hit    : boolean;
      free   : boolean;
      chosen : way_t;
      wrote  : boolean;
      advance : boolean;
      landed : boolean;
      landed_way : way_t;
      released : way_t;
  begin
    before := lines;
    current := current_lines();
    wrote := false;
    advance := true;
    landed := take_busy;
    if take_busy then
      landed_way := take_way;
    endif;

    -- Stage 2: compare and write back
    if stage2.busy then
      if VARIANT = 2 then
        view := before;
      elsif VARIANT = 3 then
        view := stage2.view;
        exact_tags(view);
      else
        view := stage2.view;
      endif;
      hit := false;
      free := false;
      for w : way_t do
        if !hit & (view[w].valid | view[w].pending) & view[w].tag = stage2.tile then
          hit := true;
          chosen := w;
        endif;
      endfor;
      -- Victim order: a free invalid way, else the free way used longest ago
      if !hit then
        for w : way_t do
          if view[w].refs = 0 & !view[w].pending then
            if !free then
              free := true;
              chosen := w;
            elsif VARIANT >= 2 & view[chosen].valid
                & (!view[w].valid | view[w].age > view[chosen].age) then
              chosen := w;
            endif;
          endif;
        endfor;
        if free & VARIANT >= 2 then
          for w : way_t do
            if current[w].refs = 0 & !current[w].pending & current[chosen].valid
                & (!current[w].valid | current[w].age > current[chosen].age) then
              error "a miss passed over an older or invalid free way";
            endif;
          endfor;
        endif;
      endif;

      if hit & view[chosen].refs < REF_MAX & held_count < HELD then
        if VARIANT != 3 then
          lines[chosen].refs := view[chosen].refs + 1;
        endif;
        lines[chosen].age := 0;
        wrote := true;
      elsif !hit & free & held_count < HELD then
        if current[chosen].refs != 0 | current[chosen].pending then
          error "stage 2 allocated a way that is referenced or pending";
        endif;
        lines[chosen].tag := stage2.tile;
        lines[chosen].valid := false;
        lines[chosen].pending := true;
        if VARIANT != 3 then
          lines[chosen].refs := 1;
        endif;
        lines[chosen].age := 0;
        wrote := true;
      else
        if !hit & held_count < HELD & VARIANT >= 2 then
          for w : way_t do
            if current[w].refs = 0 & !current[w].pending then
              error "a miss waited with a free way in its set";
            endif;
          endfor;
        endif;
        -- Stated stall: the lookup waits and reads the set again, or in
        -- variant 3 keeps its copy
        advance := false;
        if VARIANT != 3 then
          stage2.view := before;
        endif;
      endif;

      if wrote then
        held[held_count].way := chosen;
        held[held_count].tile := stage2.tile;
        held_count := held_count + 1;
      endif;
    endif;

    -- Variant 3: the last lookup's count write lands, and this one's waits
    if landed then
      lines[landed_way].refs := lines[landed_way].refs + 1;
    endif;
    take_busy := VARIANT = 3 & wrote;
    if take_busy then
      take_way := chosen;
    else
      undefine take_way;
    endif;

    -- Filter release of the oldest reference
    if release then
      released := held[0].way;
      if wrote & held[0].way = chosen & VARIANT = 0 then
        error "a release and a lookup write one count in the same cycle";
      endif;
      if lines[held[0].way].refs = 0 then
        error "release of a line with no reference";
      endif;
      lines[held[0].way].refs := lines[held[0].way].refs - 1;
      for index : 0..HELD-1 do
        if index + 1 < held_count then
          held[index] := held[index + 1];
        endif;
      endfor;
      held_count := held_count - 1;
      undefine held[held_count];
    endif;

    -- Fill return, valid and pending are reset flops
    if fill != WAYS then
      lines[fill].pending := false;
      lines[fill].valid := true;
    endif;

    -- Variant 3: the copy for stage 2, read at the start of the cycle or
    -- kept, with every change of the cycle applied
    if VARIANT = 3 then
      if advance then
        copy := before;
        if landed then
          copy[landed_way].refs := copy[landed_way].refs + 1;
        endif;
      else
        copy := stage2.view;
      endif;
      if release then
        copy[released].refs := copy[released].refs - 1;
      endif;
      if fill != WAYS then
        copy[fill].pending := false;
        copy[fill].valid := true;
      endif;
      if advance & wrote then
        copy[chosen].refs := copy[chosen].refs + 1;
        copy[chosen].valid := lines[chosen].valid;
        copy[chosen].pending := lines[chosen].pending;
      endif;
      exact_tags(copy);
      if !advance then
        stage2.view := copy;
      endif;
    endif;

    -- Pipeline advance
    if advance then
      if stage1.busy then
        stage2.busy := true;
        stage2.tile := stage1.tile;
        if VARIANT = 3 then
          stage2.view := copy;
        else
          stage2.view := before;
        endif;
      else
        clear_lookup(stage2);
      endif;
      if inq_count > 0 then
        stage1.busy := true;
        stage1.tile := inq[0];
        for index : 0..INQ-1 do
          if index + 1 < inq_count then
            inq[index] := inq[index + 1];
          endif;
        endfor;
        inq_count := inq_count - 1;
        undefine inq[inq_count];
      else
        clear_lookup(stage1);
      endif;
    endif;

    if arrive != TILES then
      inq[inq_count] := arrive;
      inq_count := inq_count + 1;
    endif;
  end;
end;

-- =============================================================================
-- Band end
-- =============================================================================
-- The end of a band ages every line between two clocks. Ages only steer the
-- victim in variants 2 and 3, so the other variants keep their
-- counterexamples.
rule "band end"
  VARIANT >= 2
==>
begin
  for w : way_t do
    if lines[w].age < AGE_MAX then
      lines[w].age := lines[w].age + 1;
    endif;
  endfor;
end;

-- =============================================================================
-- Reset state
-- =============================================================================
startstate "reset"
begin
  for w : way_t do
    undefine lines[w].tag;
    lines[w].valid := false;
    lines[w].pending := false;
    lines[w].refs := 0;
    lines[w].age := 0;
  endfor;
  undefine inq;
  inq_count := 0;
  clear_lookup(stage1);
  clear_lookup(stage2);
  undefine held;
  held_count := 0;
  take_busy := false;
  undefine take_way;
end;

-- =============================================================================
-- Invariants
-- =============================================================================
invariant "a referenced line is never replaced"
  forall index : 0..HELD-1 do
    index >= held_count | lines[held[index].way].tag = held[index].tile
  endforall;

invariant "reference counts match the references held"
  forall w : way_t do
    count_of(w) = held_on(w)
  endforall;

invariant "the stage 2 copy matches the lines"
  VARIANT != 3 | !stage2.busy |
  forall w : way_t do
    stage2.view[w].refs = count_of(w)
    & stage2.view[w].valid = lines[w].valid
    & stage2.view[w].pending = lines[w].pending
  endforall;
