-- =============================================================================
-- tol_posterior_pipe.m : posterior read-to-write pipeline and message memory
-- =============================================================================

-- One rule is one clock cycle of the sequencer, the posterior banks and the
-- message memory. The code has 3 data qubits, 3 rounds and two groups of one
-- row each (check processor 0, lanes 0 and 1, two banks):
--   group A row: columns 0 1 2, slots (q0 q1) (q2 -) (meas), no conflict
--   group B row: columns 0 2,   slots (q0 q2) (meas), q0 and q2 share a bank
--                (columns 0 1 without CONFLICT)
-- so one iteration is 3 x 3 + 3 x 2 = 15 slots, an odd count. Each run picks
-- one of the 720 layer sequences and a latency from 1 to LAT_MAX.

const
  -- code and engine
  QUBITS     : 3;
  ROUNDS     : 3;
  LAYERS     : 6;
  SLOTS_MAX  : 3;
  ITER_SLOTS : 15;
  PAIRS      : 8;
  VARS       : 15;
  NONE       : 15;
  MEAS_BASE  : 9;
  BANKS      : 2;
  LAT_MAX    : 4;
  PMAX       : 5;
  FLIGHT     : 4;
  CONFLICT   : true;   -- group B row on columns 0 2, else 0 1

  -- rule options
  LANDED_NEXT   : true;   -- dependent read waits past the last write cycle
  IDLE_RULE     : 2;      -- 0 none, 1 after the iteration, 2 before its last slot
  WRITE_THROUGH : true;   -- a pair write may take the word arriving that cycle
  PAD_ACTIVE    : false;  -- pad against the previous layer's subset cycles only

type
  var_t    : 0..NONE;
  layer_t  : 0..LAYERS-1;
  slot_t   : 0..SLOTS_MAX-1;
  lane_t   : 0..1;
  bank_t   : 0..BANKS-1;
  len_t    : 0..PMAX;
  cyc_t    : 0..PMAX-1;
  iter_t   : 0..3;
  addr_t   : 0..ITER_SLOTS-1;
  pair_t   : 0..PAIRS-1;
  phase_t  : enum { WAIT, READ, PAD };

  step_t : record
    slot  : slot_t;
    lanes : array [lane_t] of boolean;
    ends  : boolean;   -- last subset of its slot
  end;

  flight_t : record
    pos  : layer_t;
    iter : iter_t;
    wait : 1..LAT_MAX;
    wpos : len_t;
    len  : len_t;
    log  : array [cyc_t] of step_t;
  end;

  word_t : record
    addr : addr_t;
    tag  : iter_t;
  end;

var
  -- configuration, fixed per run
  sequence   : array [layer_t] of layer_t;
  chosen     : 0..LAYERS;
  lat        : 1..LAT_MAX;

  -- sequencer
  pos        : layer_t;
  iter       : iter_t;
  phase      : phase_t;
  slot       : slot_t;
  left       : array [lane_t] of boolean;
  started    : boolean;   -- current slot has issued a subset
  rr         : lane_t;
  plen       : len_t;
  alen       : len_t;
  log        : array [cyc_t] of step_t;
  held_once  : boolean;
  pad        : len_t;
  boundary   : boolean;   -- iteration idle cycle still owed
  progress   : boolean;

  -- write replay
  flight     : array [0..FLIGHT-1] of flight_t;
  nflight    : 0..FLIGHT;

  -- posterior ghost: a write of the variable is still outstanding
  pending    : array [0..VARS-1] of boolean;

  -- message memory
  ram        : array [pair_t] of array [lane_t] of iter_t;
  rb         : array [lane_t] of word_t;
  rb_n       : 0..2;
  fetch_pair : pair_t;
  wb         : array [lane_t] of word_t;
  wb_n       : 0..2;

-- =============================================================================
-- Tables
-- =============================================================================

function layer_at(p : layer_t) : layer_t;
begin
  return sequence[p];
end;

function slot_count(l : layer_t) : 2..SLOTS_MAX;
begin
  if l < ROUNDS then return 3; else return 2; end;
end;

function slot_offset(p : layer_t) : 0..ITER_SLOTS;
var sum : 0..ITER_SLOTS;
begin
  sum := 0;
  for i : layer_t do
    if i < p then sum := sum + slot_count(layer_at(i)); end;
  end;
  return sum;
end;

function lane_var(l : layer_t; s : slot_t; lane : lane_t) : var_t;
var group : 0..1;
var round : 0..ROUNDS-1;
var meas  : boolean;
begin
  group := l / ROUNDS;
  round := l % ROUNDS;
  meas := (group = 0 & s = 2) | (group = 1 & s = 1);
  if meas then
    if lane = 0 then
      if round = 0 then return NONE; end;
      return MEAS_BASE + group * ROUNDS + round - 1;
    end;
    return MEAS_BASE + group * ROUNDS + round;
  end;
  if group = 0 then
    if s = 0 then return round * QUBITS + lane; end;
    if lane = 0 then return round * QUBITS + 2; end;
    return NONE;
  end;
  if lane = 0 then return round * QUBITS; end;
  if CONFLICT then return round * QUBITS + 2; end;
  return round * QUBITS + 1;
end;

function bank(v : var_t) : bank_t;
begin
  -- data (q,t): (t N + q) mod 64; measurement f(j,t): 2k + (t mod 2), k = 0
  if v < MEAS_BASE then return v % BANKS; end;
  return ((v - MEAS_BASE) % ROUNDS) % 2;
end;

function depends(x : layer_t; y : layer_t) : boolean;
var tx : 0..ROUNDS-1;
var ty : 0..ROUNDS-1;
begin
  tx := x % ROUNDS;
  ty := y % ROUNDS;
  if tx = ty then return true; end;
  return x / ROUNDS = y / ROUNDS & (tx = ty + 1 | ty = tx + 1);
end;

-- =============================================================================
-- Sequencer helpers
-- =============================================================================

procedure load_slot(s : slot_t);
var l : layer_t;
begin
  l := layer_at(pos);
  slot := s;
  started := false;
  for k : lane_t do left[k] := lane_var(l, s, k) != NONE; end;
end;

function dependency_stall() : boolean;
var l : layer_t;
begin
  l := layer_at(pos);
  for i : 0..FLIGHT-1 do
    if i < nflight then
      if depends(l, layer_at(flight[i].pos)) then
        -- a phase in its last write cycle has landed only in the next cycle
        if LANDED_NEXT | !(flight[i].wait = 1 & flight[i].wpos = flight[i].len - 1) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

procedure end_read_phase();
var length : len_t;
begin
  if PAD_ACTIVE then length := alen; else length := plen; end;
  assert nflight < FLIGHT "in-flight list overflow";
  flight[nflight].pos := pos;
  flight[nflight].iter := iter;
  flight[nflight].wait := lat;
  flight[nflight].wpos := 0;
  flight[nflight].len := length;
  flight[nflight].log := log;
  nflight := nflight + 1;
  pad := length;

  undefine log;
  undefine slot;
  undefine left;
  undefine started;
  undefine plen;
  undefine alen;
  undefine held_once;
  phase := WAIT;
  if pos = LAYERS - 1 then
    pos := 0;
    iter := (iter + 1) % 4;
    boundary := IDLE_RULE != 0;
  else
    pos := pos + 1;
  end;
end;

procedure log_idle();
begin
  assert plen < PMAX "read phase longer than the model allows";
  log[plen].slot := 0;
  for k : lane_t do log[plen].lanes[k] := false; end;
  log[plen].ends := false;
  plen := plen + 1;
end;

-- =============================================================================
-- Message memory
-- =============================================================================

procedure message_read(addr : addr_t);
begin
  assert rb_n > 0 "message read-ahead empty at a slot read";
  assert rb[0].addr = addr "message read-ahead out of order";
  assert rb[0].tag = (iter + 3) % 4 "stale message read";
  rb[0] := rb[1];
  undefine rb[1];
  rb_n := rb_n - 1;
end;

procedure message_port(incoming : boolean; word : word_t);
var queue : array [0..2] of word_t;
var count : 0..3;
var take  : 0..2;
var a     : addr_t;
begin
  -- write buffer words, then this cycle's word
  undefine queue;
  count := 0;
  for k : lane_t do
    if k < wb_n then
      queue[count] := wb[k];
      count := count + 1;
    end;
  end;
  if incoming then
    queue[count] := word;
    count := count + 1;
  end;

  -- read-ahead has priority: an empty buffer fetches the next pair
  take := 0;
  if rb_n = 0 then
    for k : lane_t do
      if 2 * fetch_pair + k < ITER_SLOTS then
        a := 2 * fetch_pair + k;
        rb[rb_n].addr := a;
        rb[rb_n].tag := ram[fetch_pair][k];
        rb_n := rb_n + 1;
      end;
    end;
    fetch_pair := (fetch_pair + 1) % PAIRS;

  -- otherwise write a complete pair, or the lone last word of the iteration
  elsif count > 0 then
    assert queue[0].addr % 2 = 0 "write buffer holds the odd half of a pair first";
    if queue[0].addr = ITER_SLOTS - 1 then
      take := 1;
    elsif count > 1 then
      assert queue[1].addr = queue[0].addr + 1 "write buffer pair out of order";
      take := 2;
    end;
    if !WRITE_THROUGH & take > wb_n then take := 0; end;
    for k : lane_t do
      if k < take then ram[queue[0].addr / 2][k] := queue[k].tag; end;
    end;
  end;

  -- what is left stays in the write buffer
  assert count - take <= 2 "message write buffer overflow";
  undefine wb;
  wb_n := count - take;
  for k : lane_t do
    if k < wb_n then wb[k] := queue[k + take]; end;
  end;
end;

-- =============================================================================
-- Cycle
-- =============================================================================

procedure read_subset();
var l       : layer_t;
var grant   : array [lane_t] of boolean;
var reads   : array [bank_t] of 0..2;
var v       : var_t;
var first   : boolean;
begin
  l := layer_at(pos);

  -- round-robin split of a conflicting slot
  for k : lane_t do grant[k] := left[k]; end;
  if left[0] & left[1] & bank(lane_var(l, slot, 0)) = bank(lane_var(l, slot, 1)) then
    grant[1 - rr] := false;
    rr := 1 - rr;
  end;

  -- posterior reads
  for b : bank_t do reads[b] := 0; end;
  for k : lane_t do
    if grant[k] then
      v := lane_var(l, slot, k);
      assert !pending[v] "read misses an earlier write";
      pending[v] := true;
      reads[bank(v)] := reads[bank(v)] + 1;
      left[k] := false;
    end;
  end;
  for b : bank_t do
    assert reads[b] <= 1 "bank takes two reads in a cycle";
  end;

  -- message word at the first subset of the slot
  first := !started;
  started := true;
  if first then message_read(slot_offset(pos) + slot); end;

  -- log
  assert plen < PMAX "read phase longer than the model allows";
  log[plen].slot := slot;
  log[plen].lanes := grant;
  log[plen].ends := !left[0] & !left[1];
  plen := plen + 1;
  alen := plen;
  progress := true;

  if !left[0] & !left[1] then
    if slot + 1 < slot_count(l) then
      load_slot(slot + 1);
    elsif pad > 0 then
      phase := PAD;
    else
      end_read_phase();
    end;
  end;
end;

procedure sequencer(hold : boolean);
begin
  switch phase
    case WAIT:
      if boundary & IDLE_RULE = 1 then
        -- idle cycle between iterations
        boundary := false;
      elsif hold then
      elsif dependency_stall() then
      else
        phase := READ;
        plen := 0;
        alen := 0;
        held_once := false;
        undefine log;
        load_slot(0);
        read_subset();
      end;
    case READ:
      if boundary & IDLE_RULE = 2 & !started & pos = LAYERS - 1
         & slot = slot_count(layer_at(pos)) - 1 then
        -- idle cycle before the lone last word of the iteration
        boundary := false;
        log_idle();
      elsif hold & !started & !held_once then
        held_once := true;
        log_idle();
      else
        read_subset();
      end;
    case PAD:
      log_idle();
      if pad = 0 then end_read_phase(); end;
  end;
end;

procedure replay(older : 0..FLIGHT; var incoming : boolean; var word : word_t);
var writers : 0..FLIGHT;
var writes  : array [bank_t] of 0..2;
var v       : var_t;
var l       : layer_t;
begin
  writers := 0;
  for b : bank_t do writes[b] := 0; end;
  incoming := false;
  for i : 0..FLIGHT-1 do
    if i < older then
      if flight[i].wait > 1 then
        flight[i].wait := flight[i].wait - 1;
      else
        writers := writers + 1;
        l := layer_at(flight[i].pos);
        alias step : flight[i].log[flight[i].wpos] do
          for k : lane_t do
            if step.lanes[k] then
              v := lane_var(l, step.slot, k);
              assert pending[v] "write without an outstanding read";
              pending[v] := false;
              writes[bank(v)] := writes[bank(v)] + 1;
            end;
          end;
          if step.ends then
            incoming := true;
            word.addr := slot_offset(flight[i].pos) + step.slot;
            word.tag := flight[i].iter;
          end;
        end;
        flight[i].wpos := flight[i].wpos + 1;
      end;
    end;
  end;
  assert writers <= 1 "two write phases overlap";
  for b : bank_t do
    assert writes[b] <= 1 "bank takes two writes in a cycle";
  end;

  -- retire finished write phases, oldest first
  while nflight > 0 & flight[0].wait = 1 & flight[0].wpos = flight[0].len do
    for i : 0..FLIGHT-2 do flight[i] := flight[i+1]; end;
    undefine flight[FLIGHT-1];
    nflight := nflight - 1;
  end;
end;

-- layer sequence table: every order of the six layers
ruleset l : layer_t do
  rule "layer sequence entry"
    chosen < LAYERS & forall p : layer_t do p < chosen -> sequence[p] != l end
  ==>
  begin
    sequence[chosen] := l;
    chosen := chosen + 1;
  end;
end;

-- the sequencer may be held any number of cycles between layers and once
-- inside a layer, at a slot boundary
ruleset hold : boolean do
  rule "cycle"
    chosen = LAYERS
  ==>
  var incoming : boolean;
  var word     : word_t;
  var older    : 0..FLIGHT;
  begin
    progress := false;
    if pad > 0 then pad := pad - 1; end;

    -- reads see the banks as they were at the start of the cycle, and a
    -- layer that ends its read phase now starts its latency next cycle
    older := nflight;
    sequencer(hold);
    replay(older, incoming, word);
    message_port(incoming, word);
  end;
end;

-- =============================================================================
-- Reset, one start state per latency
-- =============================================================================

ruleset latency : 1..LAT_MAX do
  startstate "window start"
  begin
    undefine sequence;
    chosen := 0;
    lat := latency;
    pos := 0;
    iter := 0;
    phase := WAIT;
    undefine slot;
    undefine left;
    undefine started;
    rr := 0;
    undefine plen;
    undefine alen;
    undefine log;
    undefine held_once;
    pad := 0;
    boundary := IDLE_RULE != 0;
    progress := false;
    undefine flight;
    nflight := 0;
    for v : 0..VARS-1 do pending[v] := false; end;

    -- every message word starts as the previous iteration's, pair 0 fetched
    for p : pair_t do
      for k : lane_t do ram[p][k] := 3; end;
    end;
    undefine ram[PAIRS-1][1];
    rb[0].addr := 0;
    rb[0].tag := 3;
    rb[1].addr := 1;
    rb[1].tag := 3;
    rb_n := 2;
    fetch_pair := 1;
    undefine wb;
    wb_n := 0;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

liveness "slots keep issuing" progress;
