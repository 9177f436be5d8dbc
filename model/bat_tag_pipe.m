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
      view   : set_t;
      hit    : boolean;
      free   : boolean;
      chosen : way_t;
      wrote  : boolean;
      advance : boolean;
  begin
    before := lines;
    wrote := false;
    advance := true;

    -- Stage 2: compare and write back
    if stage2.busy then
      if VARIANT = 2 then
        view := before;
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
            elsif VARIANT = 2 & view[chosen].valid
                & (!view[w].valid | view[w].age > view[chosen].age) then
              chosen := w;
            endif;
          endif;
        endfor;
        if free & VARIANT = 2 then
          for w : way_t do
            if before[w].refs = 0 & !before[w].pending & before[chosen].valid
                & (!before[w].valid | before[w].age > before[chosen].age) then
              error "a miss passed over an older or invalid free way";
            endif;
          endfor;
        endif;
      endif;

      if hit & view[chosen].refs < REF_MAX & held_count < HELD then
        lines[chosen].refs := view[chosen].refs + 1;
        lines[chosen].age := 0;
        wrote := true;
      elsif !hit & free & held_count < HELD then
        if before[chosen].refs != 0 | before[chosen].pending then
          error "stage 2 allocated a way that is referenced or pending";
        endif;
        lines[chosen].tag := stage2.tile;
        lines[chosen].valid := false;
        lines[chosen].pending := true;
        lines[chosen].refs := 1;
        lines[chosen].age := 0;
        wrote := true;
      else
        if !hit & held_count < HELD & VARIANT = 2 then
          for w : way_t do
            if before[w].refs = 0 & !before[w].pending then
              error "a miss waited with a free way in its set";
            endif;
          endfor;
        endif;
        -- Stated stall: the lookup waits and reads the set again
        advance := false;
        stage2.view := before;
      endif;

      if wrote then
        held[held_count].way := chosen;
        held[held_count].tile := stage2.tile;
        held_count := held_count + 1;
      endif;
    endif;

    -- Filter release of the oldest reference
    if release then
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

    -- Pipeline advance
    if advance then
      if stage1.busy then
        stage2.busy := true;
        stage2.tile := stage1.tile;
        stage2.view := before;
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
-- victim in variant 2, so the other variants keep their counterexamples.
rule "band end"
  VARIANT = 2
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
    lines[w].refs = held_on(w)
  endforall;
