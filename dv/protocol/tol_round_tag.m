-- =============================================================================
-- tol_round_tag.m : round-tag ordering, ring, drain and flush
-- =============================================================================

-- Tags are kept relative to the current round tag and ghost rounds relative
-- to the source's current round, so every rotation of the tag space is one
-- state. Each step is one cycle of tol_ingest, except the window consumer and
-- the drain and flush register writes, which interleave freely.

const
  -- sizes, scaled down from 16-bit tags, 24 ring slots and 54-beat rounds
  TAGS       : 8;
  HALF       : 4;
  BEATS      : 2;
  SLOTS      : 3;
  WINDOW     : 2;
  COMMIT     : 1;
  WAIT_MAX   : 2;

  -- registers
  GAP        : 2;
  CONFIRM    : 2;
  BURST      : 2;
  RATE       : 2;
  IDLE       : 3;
  ROUND_GAP  : 2;   -- source idle cycles between rounds, two tokens' worth
  COUNT_MAX  : 3;   -- candidate count saturation, 15 in the design

  -- rule options: true is the proposed rule, false the draft text
  FIRST_HOLD      : true;
  ORDERED_PAIR    : true;
  RESYNC_FILL     : true;
  CANDIDATE_FIRST : true;
  RESYNC_COUNT    : true;   -- fill every candidate round, not CONFIRM - 1

  -- true stops at the first rate-limited resynchronization, to show it is reached
  COVER_RATE_LIMIT : false;

  -- true lets a clean run empty the bucket once during the candidate rounds
  -- of a restart, so its first resynchronization attempt is refused
  SHORT_BUCKET     : false;

  GHOST_OLD  : -7;

type
  tag_t    : 0..TAGS-1;
  dist_t   : -HALF..HALF-1;
  beat_t   : 0..BEATS-1;
  sent_t   : 0..BEATS;
  pos_t    : 0..SLOTS-1;
  used_t   : 0..SLOTS;
  wait_t   : 0..WAIT_MAX+GAP+COUNT_MAX;
  backlog_t: 0..SLOTS+WAIT_MAX+GAP+COUNT_MAX;
  count_t  : 1..COUNT_MAX;
  ghost_t  : GHOST_OLD..3;
  state_t  : enum { OPEN, DONE };

  entry_t : record
    state  : state_t;
    erased : boolean;
    have   : array [beat_t] of boolean;
    round  : ghost_t;
    sample : array [beat_t] of ghost_t;
    early  : boolean;
  end;

  held_t : record
    valid : boolean;
    tag   : tag_t;
    beat  : beat_t;
    last  : boolean;
    round : ghost_t;
  end;

  candidate_t : record
    valid : boolean;
    tag   : tag_t;
    count : count_t;
  end;

var
  -- tol_ingest
  started     : boolean;
  round_open  : boolean;
  overflowed  : boolean;
  have        : array [beat_t] of boolean;
  held        : held_t;
  candidate   : candidate_t;
  tokens      : 0..BURST;
  rate_count  : 0..RATE-1;
  idle_count  : 0..IDLE;
  waiting     : wait_t;
  flushing    : boolean;
  draining    : boolean;
  drain_left  : backlog_t;
  active      : boolean;
  early_wait  : wait_t;
  quiet       : 0..IDLE;

  -- ring, oldest entry first
  ring        : array [pos_t] of entry_t;
  used        : used_t;
  backlog     : backlog_t;

  -- clean source and ghosts
  clean       : boolean;
  faulted     : boolean;
  source_tag  : tag_t;
  source_sent : sent_t;
  source_gap  : 0..ROUND_GAP;
  next_round  : ghost_t;
  bad_round   : ghost_t;
  restart     : ghost_t;
  shorted     : boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

function signed(t : tag_t) : dist_t;
begin
  if t < HALF then return t; else return t - TAGS; end;
end;

function older(g : ghost_t) : ghost_t;
begin
  if g = GHOST_OLD then return GHOST_OLD; else return g - 1; end;
end;

procedure end_clean();
begin
  if clean then
    clean := false;
    undefine source_tag;
    undefine source_sent;
    undefine source_gap;
    undefine next_round;
    undefine bad_round;
    undefine restart;
    undefine faulted;
    undefine shorted;
    undefine held.round;
    for i : pos_t do
      undefine ring[i].round;
      undefine ring[i].sample;
      if i < used & ring[i].state = DONE then
        undefine ring[i].erased;
        undefine ring[i].have;
      end;
    end;
  end;
end;

procedure rebase(delta : tag_t);
begin
  if held.valid then held.tag := (held.tag + TAGS - delta) % TAGS; end;
  if candidate.valid then candidate.tag := (candidate.tag + TAGS - delta) % TAGS; end;
  if clean then source_tag := (source_tag + TAGS - delta) % TAGS; end;
end;

procedure drop_held();
begin
  undefine held;
  held.valid := false;
end;

procedure clear_candidate();
begin
  undefine candidate;
  candidate.valid := false;
end;

-- =============================================================================
-- Ring side of the item stream
-- =============================================================================

procedure ring_push(erased : boolean; round : ghost_t; early : boolean);
begin
  assert used < SLOTS "ring entry pushed into a full ring";
  assert used = 0 | ring[used-1].state = DONE "ring entry pushed behind an open entry";
  undefine ring[used];
  if erased then
    ring[used].state := DONE;
  else
    ring[used].state := OPEN;
    for b : beat_t do ring[used].have[b] := false; end;
  end;
  if draining then ring[used].early := early; end;
  if clean then
    ring[used].erased := erased;
    ring[used].round := round;
    if erased then
      for b : beat_t do ring[used].have[b] := false; end;
    end;
  end;
  used := used + 1;
end;

procedure ring_beat(b : beat_t; round : ghost_t);
begin
  assert used > 0 & ring[used-1].state = OPEN "beat item without an open ring entry";
  assert !ring[used-1].have[b] "beat item for a beat already written";
  ring[used-1].have[b] := true;
  if clean then ring[used-1].sample[b] := round; end;
end;

procedure ring_close();
begin
  assert used > 0 & ring[used-1].state = OPEN "close item without an open ring entry";
  ring[used-1].state := DONE;
  if clean then
    ring[used-1].erased := false;
  else
    undefine ring[used-1].have;
  end;
end;

-- =============================================================================
-- Round creation and closing
-- =============================================================================

procedure created();
begin
  backlog := backlog + 1;
  if clean then next_round := next_round + 1; end;
end;

procedure create_erased();
begin
  if used = SLOTS | waiting > 0 then
    waiting := waiting + 1;
    end_clean();
  else
    ring_push(true, next_round, false);
  end;
  created();
end;

procedure create_open();
begin
  if used = SLOTS | waiting > 0 then
    waiting := waiting + 1;
    overflowed := true;
    end_clean();
  else
    ring_push(false, next_round, false);
    overflowed := false;
  end;
  created();
  round_open := true;
  for b : beat_t do have[b] := false; end;
end;

procedure close_round();
begin
  if round_open then
    if !overflowed then ring_close(); end;
    round_open := false;
    undefine have;
    undefine overflowed;
  end;
end;

-- =============================================================================
-- Beat handling
-- =============================================================================

procedure take(b : beat_t; last : boolean; round : ghost_t);
var full : boolean;
begin
  -- duplicate beat
  if have[b] then return; end;

  have[b] := true;
  active := true;
  if !overflowed then ring_beat(b, round); end;

  full := true;
  for i : beat_t do full := full & have[i]; end;
  if full | last then close_round(); end;
end;

procedure take_pair(b : beat_t; last : boolean; round : ghost_t);
begin
  -- held beat first, then the beat that confirmed it
  if !ORDERED_PAIR | held.beat < b then
    if clean then
      take(held.beat, held.last, held.round);
    else
      take(held.beat, held.last, 0);
    end;
  end;
  drop_held();
  if round_open then take(b, last, round); end;
end;

procedure start_stream(t : tag_t; round : ghost_t);
begin
  assert tokens > 0 "stream start without a token";
  tokens := tokens - 1;
  rebase(t);
  started := true;
  if clean then next_round := round; end;
  create_open();
end;

procedure advance(t : tag_t; d : dist_t; b : beat_t; last : boolean; round : ghost_t);
var count : 0..GAP;
begin
  -- rate limit: nothing created, current round untouched
  if tokens < d then
    drop_held();
    return;
  end;
  tokens := tokens - d;

  close_round();
  count := d - 1;
  while count > 0 do
    create_erased();
    count := count - 1;
  end;
  rebase(t);
  clear_candidate();
  create_open();
  take_pair(b, last, round);
end;

procedure far_tag(t : tag_t; b : beat_t; last : boolean; round : ghost_t);
var count : 0..COUNT_MAX;
var need  : 1..CONFIRM;
begin
  -- candidate update
  -- A rate-limited attempt leaves the count at CONFIRM or above, and the
  -- count saturates at COUNT_MAX.
  if candidate.valid & t = candidate.tag then
    count := candidate.count;
  elsif candidate.valid & t = (candidate.tag + 1) % TAGS then
    if candidate.count < COUNT_MAX then
      count := candidate.count + 1;
    else
      count := COUNT_MAX;
    end;
  else
    count := 1;
  end;
  candidate.valid := true;
  candidate.tag := t;
  candidate.count := count;

  if count < CONFIRM then
    drop_held();
    return;
  end;

  -- resynchronize, rate limit keeps the new candidate
  if RESYNC_FILL then need := CONFIRM; else need := 1; end;
  if tokens < need then
    assert !COVER_RATE_LIMIT "rate-limited resynchronization reached";
    drop_held();
    return;
  end;
  tokens := tokens - need;

  close_round();
  if RESYNC_FILL then
    if RESYNC_COUNT then
      count := count - 1;
    else
      count := CONFIRM - 1;
    end;
    while count > 0 do
      create_erased();
      count := count - 1;
    end;
  end;
  rebase(t);
  clear_candidate();
  create_open();
  take_pair(b, last, round);
end;

procedure hold_or_confirm(t : tag_t; b : beat_t; last : boolean; round : ghost_t);
var d : dist_t;
begin
  d := signed(t);
  if held.valid & held.tag = t then
    if 1 <= d & d <= GAP then
      advance(t, d, b, last, round);
    else
      far_tag(t, b, last, round);
    end;
  else
    drop_held();
    held.valid := true;
    held.tag := t;
    held.beat := b;
    held.last := last;
    if clean then held.round := round; end;
    active := true;
  end;
end;

procedure receive(t : tag_t; b : beat_t; last : boolean; round : ghost_t);
var d : dist_t;
begin
  -- flushed
  if flushing then return; end;

  -- first round of a stream
  if !started then
    if !FIRST_HOLD then
      start_stream(t, round);
      take(b, last, round);
    elsif held.valid & held.tag = t then
      start_stream(t, round);
      take_pair(b, last, round);
    else
      drop_held();
      rebase(t);
      held.valid := true;
      held.tag := 0;
      held.beat := b;
      held.last := last;
      if clean then held.round := round; end;
      active := true;
    end;
    return;
  end;

  d := signed(t);
  if d = 0 then
    drop_held();
    if round_open then take(b, last, round); end;
  elsif CANDIDATE_FIRST & candidate.valid
        & (t = candidate.tag | t = (candidate.tag + 1) % TAGS) then
    hold_or_confirm(t, b, last, round);
  elsif -GAP <= d & d < 0 then
    -- late
    drop_held();
  else
    hold_or_confirm(t, b, last, round);
  end;
end;

-- =============================================================================
-- Cycle
-- =============================================================================

procedure cycle_start();
begin
  -- one waiting overflowed round enters per cycle
  if waiting > 0 & used < SLOTS then
    ring_push(true, 0, draining & early_wait > 0);
    waiting := waiting - 1;
    if draining & early_wait > 0 then early_wait := early_wait - 1; end;
  end;
end;

procedure cycle_end();
begin
  -- token bucket
  if rate_count = RATE - 1 then
    rate_count := 0;
    if tokens < BURST then tokens := tokens + 1; end;
  else
    rate_count := rate_count + 1;
  end;

  -- idle timeout
  if active then
    idle_count := 0;
  elsif round_open | held.valid then
    idle_count := idle_count + 1;
    if idle_count = IDLE then
      close_round();
      drop_held();
      idle_count := 0;
    end;
  else
    idle_count := 0;
  end;
  active := false;
end;

-- =============================================================================
-- Window consumer
-- =============================================================================

function head_done(n : used_t) : boolean;
begin
  if used < n then return false; end;
  for i : pos_t do
    if i < n & ring[i].state != DONE then return false; end;
  end;
  return true;
end;

procedure check_entry(i : pos_t);
var cost : boolean;
begin
  cost := (!isundefined(bad_round) & ring[i].round = bad_round)
        | (!isundefined(restart) & restart <= ring[i].round
           & ring[i].round <= restart + COUNT_MAX - 2);
  assert ring[i].round != GHOST_OLD "ghost round range too small";
  if !ring[i].erased then
    for b : beat_t do
      if ring[i].have[b] then
        assert ring[i].sample[b] = ring[i].round "round holds samples of another round";
      end;
    end;
  end;
  if !cost then
    assert !ring[i].erased "good round lost";
    for b : beat_t do
      assert ring[i].have[b] "good round incomplete";
    end;
  end;
end;

procedure commit(n : used_t);
var count : used_t;
begin
  count := n;
  while count > 0 do
    count := count - 1;
    assert used > 0 & ring[0].state = DONE "commit of a round that is not closed";
    assert !draining | ring[0].early "drain commits a round after the drain point";
    if clean then check_entry(0); end;
    for i : pos_t do
      if i < SLOTS - 1 then ring[i] := ring[i+1]; end;
    end;
    undefine ring[SLOTS-1];
    used := used - 1;
    backlog := backlog - 1;
  end;
end;

function window_ready() : boolean;
begin
  if draining & drain_left <= WINDOW then
    return drain_left <= used;
  end;
  return head_done(WINDOW);
end;

rule "window commit"
  window_ready()
==>
begin
  if draining & drain_left <= WINDOW then
    -- final drain window
    commit(drain_left);
    assert early_wait = 0 "drain leaves a round before the drain point";
    for i : pos_t do
      if i < used then
        assert !ring[i].early "drain leaves a round before the drain point";
        undefine ring[i].early;
      end;
    end;
    draining := false;
    undefine drain_left;
    undefine early_wait;
  else
    commit(COMMIT);
    if draining then drain_left := drain_left - COMMIT; end;
  end;
end;

-- =============================================================================
-- Registers
-- =============================================================================

rule "drain request"
  !flushing & !draining
==>
begin
  end_clean();
  close_round();
  if used + waiting > 0 then
    draining := true;
    drain_left := used + waiting;
    early_wait := waiting;
    for i : pos_t do
      if i < used then ring[i].early := true; end;
    end;
  end;
end;

rule "flush set"
  !flushing
==>
begin
  end_clean();
  flushing := true;
  started := false;
  round_open := false;
  undefine have;
  undefine overflowed;
  drop_held();
  clear_candidate();
  waiting := 0;
  draining := false;
  undefine drain_left;
  undefine early_wait;
  undefine ring;
  used := 0;
  backlog := 0;
end;

rule "flush release"
  flushing
==>
begin
  flushing := false;
  tokens := BURST;
  rate_count := 0;
  idle_count := 0;
end;

-- =============================================================================
-- Source: any beat, or a clean stream with at most one fault
-- =============================================================================

-- The clean source sends its rounds in order, beats in order, with ROUND_GAP
-- idle cycles between rounds, and spends at most one fault. At commit a round
-- may be damaged only by that fault: the round it hit, or the candidate rounds
-- after a restart, CONFIRM - 1 of them or more when the bucket refused the
-- first attempts. Any other beat ends the clean run.

ruleset t : tag_t; b : beat_t; last : boolean do
  rule "beat"
    true
  ==>
  begin
    end_clean();
    quiet := 0;
    cycle_start();
    receive(t, b, last, 0);
    cycle_end();
  end;
end;

rule "idle cycle"
  !clean | source_sent = 0
==>
begin
  cycle_start();
  cycle_end();
  if quiet < IDLE then quiet := quiet + 1; end;
  if clean & source_gap < ROUND_GAP then source_gap := source_gap + 1; end;
end;

procedure source_sent_beat();
begin
  source_sent := source_sent + 1;
  if source_sent = BEATS then
    source_sent := 0;
    source_gap := 0;
    source_tag := (source_tag + 1) % TAGS;
    if !isundefined(next_round) then next_round := older(next_round); end;
    if !isundefined(bad_round) then bad_round := older(bad_round); end;
    if !isundefined(restart) then restart := older(restart); end;
    if held.valid then held.round := older(held.round); end;
    for i : pos_t do
      if i < used then
        ring[i].round := older(ring[i].round);
        for k : beat_t do
          if !isundefined(ring[i].sample[k]) then
            ring[i].sample[k] := older(ring[i].sample[k]);
          end;
        end;
      end;
    end;
  end;
end;

ruleset last : boolean do
  rule "clean beat"
    clean & (source_sent > 0 | source_gap = ROUND_GAP)
    & (!last | source_sent = BEATS - 1)
  ==>
  begin
    quiet := 0;
    cycle_start();
    receive(source_tag, source_sent, last, 0);
    cycle_end();
    if clean then source_sent_beat(); end;
  end;
end;

ruleset t : tag_t; last : boolean do
  rule "clean corrupted beat"
    clean & !faulted & t != source_tag
    & (source_sent > 0 | source_gap = ROUND_GAP)
    & (!last | source_sent = BEATS - 1)
  ==>
  begin
    faulted := true;
    bad_round := 0;
    quiet := 0;
    cycle_start();
    receive(t, source_sent, last, 0);
    cycle_end();
    if clean then source_sent_beat(); end;
  end;
end;

ruleset b : beat_t do
  rule "clean repeated beat"
    clean & !faulted & started
  ==>
  begin
    faulted := true;
    bad_round := 0;
    quiet := 0;
    cycle_start();
    receive((source_tag + TAGS - 1) % TAGS, b, false, -1);
    cycle_end();
  end;
end;

-- the whole last round again, between rounds, must cost nothing
rule "clean repeated round"
  clean & !faulted & started & source_sent = 0
==>
begin
  faulted := true;
  for b : beat_t do
    quiet := 0;
    cycle_start();
    receive((source_tag + TAGS - 1) % TAGS, b, b = BEATS - 1, -1);
    cycle_end();
  end;
end;

rule "clean missing beat"
  clean & !faulted
==>
begin
  faulted := true;
  bad_round := 0;
  source_sent_beat();
end;

rule "clean missing round"
  clean & !faulted & source_sent = 0
==>
begin
  faulted := true;
  bad_round := 0;
  for b : beat_t do source_sent_beat(); end;
end;

-- counter restart or jump, only to a tag more than GAP from the current one
ruleset t : tag_t do
  rule "clean restart"
    clean & !faulted & started & source_sent = 0 & source_gap = 0
    & t != source_tag & (signed(t) > GAP | signed(t) < -GAP)
  ==>
  begin
    faulted := true;
    restart := 0;
    source_tag := t;
  end;
end;

-- A clean run whose bucket is short at the first attempt, as after other
-- traffic. Every candidate round must still be filled at the resync.
rule "clean short bucket"
  SHORT_BUCKET & clean & !shorted & !isundefined(restart) & candidate.valid
==>
begin
  shorted := true;
  tokens := 0;
end;

-- =============================================================================
-- Reset
-- =============================================================================

startstate "reset"
begin
  undefine have;
  undefine overflowed;
  undefine drain_left;
  undefine early_wait;
  undefine ring;
  undefine bad_round;
  undefine restart;
  undefine next_round;
  started := false;
  round_open := false;
  drop_held();
  clear_candidate();
  tokens := BURST;
  rate_count := 0;
  idle_count := 0;
  waiting := 0;
  flushing := false;
  draining := false;
  active := false;
  quiet := 0;
  used := 0;
  backlog := 0;
  clean := true;
  faulted := false;
  shorted := false;
  source_tag := 0;
  source_sent := 0;
  source_gap := ROUND_GAP;
end;

-- =============================================================================
-- Properties
-- =============================================================================

assume "source waits for the window" waiting <= WAIT_MAX;

invariant "every created round is waiting, in the ring or committed"
  backlog = used + waiting;

invariant "only the newest entry is being written"
  forall i : pos_t do
    (i < used & ring[i].state = OPEN) -> (i = used - 1 & round_open & !overflowed)
  end;

invariant "the open round has its entry"
  (round_open & !overflowed) -> (used > 0 & ring[used-1].state = OPEN);

invariant "no round is dropped without an erased round"
  (clean & started) -> next_round >= -COUNT_MAX;

invariant "open round or held beat times out"
  idle_count < IDLE;

invariant "a round closes after IDLE cycles without beats"
  quiet = IDLE -> (!round_open & !held.valid);

invariant "held beat is never of the current round"
  (started & held.valid) -> held.tag != 0;

invariant "drain counts only earlier rounds"
  draining -> (drain_left > 0 & drain_left <= used + waiting);

invariant "flush empties everything"
  flushing -> (used = 0 & waiting = 0 & !round_open & !held.valid
               & !candidate.valid & !draining & !started);

liveness "round closes" !round_open & !held.valid;
liveness "ring empties" used = 0 & waiting = 0;
liveness "drain completes" !draining;
