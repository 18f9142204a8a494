-- The sequence number is cut to three bits, the smallest width at which a history of 3, a copy
-- moved past a history of 2 and the signed delta all fit without the wrap becoming ambiguous.
const
  SEQ_MOD : 8;
  SEQ_HALF : 4;
  MAX_LENGTH : 3;
  AGES : 3;                 -- a copy in flight is at most 2 frames older than the newest
  GHOST_AGES : 6;           -- copies in flight and the history window behind RecovSeqNum

type
  sequence_t : 0..SEQ_MOD-1;
  delta_t : -SEQ_HALF..SEQ_HALF-1;
  age_t : 0..AGES-1;
  ghost_age_t : 0..GHOST_AGES-1;
  member_t : scalarset(2);
  length_t : 2..MAX_LENGTH;
  bit_t : 0..MAX_LENGTH-1;
  algorithm_t : enum { VECTOR, MATCH };
  outcome_t : enum { PASS, DISCARD, ROGUE };

var
  -- configuration
  algorithm : algorithm_t;
  history_length : length_t;
  writes_left : 0..1;

  -- talker and member streams
  next_sequence : sequence_t;
  in_flight : array [member_t] of array [age_t] of boolean;
  extra_present : boolean;                         -- one duplicated copy on either member
  extra_age : age_t;

  -- recovery state
  take_any : boolean;
  recov_seq_num : sequence_t;
  history : array [bit_t] of boolean;

  -- ghost state, indexed by frame age (0 is the newest frame sent)
  recov_age : ghost_age_t;                         -- frame that RecovSeqNum names
  passed : array [ghost_age_t] of boolean;         -- passed since the last recovery reset
  assumed : array [ghost_age_t] of boolean;        -- history bit set by a longer history

-- HELPERS

function sequence_of(age : age_t) : sequence_t;
begin
  return (next_sequence + SEQ_MOD - 1 - age) % SEQ_MOD;
end;

function delta_of(sequence : sequence_t) : delta_t;
var
  difference : 0..SEQ_MOD-1;
begin
  difference := (sequence + SEQ_MOD - recov_seq_num) % SEQ_MOD;
  if difference >= SEQ_HALF then
    return difference - SEQ_MOD;
  endif;
  return difference;
end;

function in_window(age : ghost_age_t) : boolean;
begin
  if take_any then
    return false;
  endif;
  if algorithm = MATCH then
    return age = recov_age;
  endif;
  return age >= recov_age & age < recov_age + history_length;
end;

-- Undefine every ghost entry that no copy and no history bit refers to, and every bit that the
-- algorithm does not use, to keep equal states equal. While TakeAny is set every entry stays,
-- because the first pass can bring any of them into the window, and while a history length
-- write can still come, the entries it could add to the window stay as well.
procedure tidy();
var
  last_used : 0..GHOST_AGES;
  reach : length_t;
begin
  last_used := AGES;
  if take_any then
    last_used := GHOST_AGES;
  endif;
  if writes_left > 0 then
    reach := MAX_LENGTH;
  else
    reach := history_length;
  endif;
  if !take_any & algorithm = VECTOR & recov_age + reach > last_used then
    last_used := recov_age + reach;
  endif;
  for age : ghost_age_t do
    if age >= last_used then
      undefine passed[age];
      undefine assumed[age];
    elsif !in_window(age) | algorithm = MATCH then
      assumed[age] := false;
    endif;
  endfor;
  if take_any then
    undefine recov_age;
  endif;
  if !extra_present then
    undefine extra_age;
  endif;
  if algorithm = MATCH | take_any then
    undefine history;
  else
    for bit : bit_t do
      if bit >= history_length then
        history[bit] := false;
      endif;
    endfor;
  endif;
end;

procedure recovery_reset();
begin
  take_any := true;
  recov_seq_num := SEQ_MOD - 1;
  for age : ghost_age_t do
    passed[age] := false;
    assumed[age] := false;
  endfor;
end;

procedure vector_shift(delta : delta_t);
var
  shifted : array [bit_t] of boolean;
  age : 0..GHOST_AGES + MAX_LENGTH;
begin
  -- zero bits that leave the history count as lost
  for bit : bit_t do
    if bit < history_length & bit >= history_length - delta then
      age := recov_age + bit;
      if !history[bit] then
        assert !passed[age] "LOST counted for a number that passed since the reset";
      else
        assert passed[age] | assumed[age] "history bit set for a number that never passed";
      endif;
    endif;
  endfor;

  for bit : bit_t do
    if bit >= delta & bit < history_length then
      shifted[bit] := history[bit - delta];
    else
      shifted[bit] := false;
    endif;
  endfor;
  shifted[0] := true;
  history := shifted;
end;

procedure decide(age : age_t);
var
  sequence : sequence_t;
  delta : delta_t;
  outcome : outcome_t;
  was_window : boolean;
begin
  sequence := sequence_of(age);
  delta := delta_of(sequence);
  was_window := in_window(age);

  -- decision
  if take_any then
    outcome := PASS;
  elsif algorithm = MATCH then
    outcome := (delta = 0) ? DISCARD : PASS;
  elsif delta >= history_length | -delta >= history_length then
    outcome := ROGUE;
  elsif delta <= 0 then
    outcome := history[-delta] ? DISCARD : PASS;
  else
    outcome := PASS;
  endif;

  -- duplicates and first copies
  if was_window & passed[age] then
    assert outcome != PASS "a number passed twice inside the history";
  endif;
  if algorithm = VECTOR & !take_any & passed[age] then
    assert outcome != PASS "a number passed twice between recovery resets";
  endif;
  if was_window & !passed[age] & !assumed[age] then
    assert outcome = PASS "the first copy of a number inside the window was discarded";
  endif;
  if algorithm = VECTOR & !take_any & age < recov_age & recov_age - age < history_length then
    assert outcome = PASS "a number less than the history length ahead was discarded";
  endif;
  if algorithm = MATCH & !take_any & !passed[age] then
    assert outcome = PASS "match recovery discarded a first copy";
  endif;

  -- state update
  if take_any then
    take_any := false;
    recov_seq_num := sequence;
    recov_age := age;
    if algorithm = VECTOR then
      for bit : bit_t do
        history[bit] := bit = 0;
      endfor;
    endif;
  elsif outcome = PASS & algorithm = MATCH then
    recov_seq_num := sequence;
    recov_age := age;
  elsif outcome = PASS & delta <= 0 then
    history[-delta] := true;
  elsif outcome = PASS then
    vector_shift(delta);
    recov_seq_num := sequence;
    recov_age := age;
  endif;

  if outcome = PASS then
    passed[age] := true;
  endif;
end;

-- RULES

rule "talker sends the next frame to both members"
  take_any | recov_age + 1 < SEQ_HALF
==>
begin
  for member : member_t do
    for age := AGES - 1 to 1 by -1 do
      in_flight[member][age] := in_flight[member][age - 1];
    endfor;
    in_flight[member][0] := true;
  endfor;
  if extra_present & extra_age = AGES - 1 then
    extra_present := false;
  elsif extra_present then
    extra_age := extra_age + 1;
  endif;
  for age := GHOST_AGES - 1 to 1 by -1 do
    if isundefined(passed[age - 1]) then
      undefine passed[age];
      undefine assumed[age];
    else
      passed[age] := passed[age - 1];
      assumed[age] := assumed[age - 1];
    endif;
  endfor;
  passed[0] := false;
  assumed[0] := false;
  if !take_any then
    recov_age := recov_age + 1;
  endif;
  next_sequence := (next_sequence + 1) % SEQ_MOD;
  tidy();
end;

ruleset member : member_t; age : age_t do

  rule "a copy is lost"
    in_flight[member][age]
  ==>
  begin
    in_flight[member][age] := false;
    tidy();
  end;

  rule "a copy is duplicated"
    in_flight[member][age] & !extra_present
  ==>
  begin
    extra_present := true;
    extra_age := age;
    tidy();
  end;

  rule "a copy reaches recovery"
    in_flight[member][age]
  ==>
  begin
    in_flight[member][age] := false;
    decide(age);
    tidy();
  end;

endruleset;

rule "the duplicate is lost"
  extra_present
==>
begin
  extra_present := false;
  tidy();
end;

rule "the duplicate reaches recovery"
  extra_present
==>
begin
  extra_present := false;
  decide(extra_age);
  tidy();
end;

rule "the reset timeout expires"
  !take_any
==>
begin
  recovery_reset();
  tidy();
end;

rule "STREAM_CONTROL changes the algorithm"
  writes_left > 0
==>
begin
  writes_left := writes_left - 1;
  algorithm := (algorithm = VECTOR) ? MATCH : VECTOR;
  recovery_reset();
  if algorithm = VECTOR then
    for bit : bit_t do
      history[bit] := false;
    endfor;
  endif;
  tidy();
end;

ruleset new_length : length_t do
  rule "STREAM_CONTROL changes only the history length"
    writes_left > 0 & new_length != history_length
  ==>
  begin
    writes_left := writes_left - 1;
    if algorithm = VECTOR & !take_any then
      for bit : bit_t do
        if bit >= new_length then
          history[bit] := false;
        elsif bit >= history_length then
          history[bit] := true;
          assumed[recov_age + bit] := true;
        endif;
      endfor;
    endif;
    history_length := new_length;
    tidy();
  end;
endruleset;

-- START STATES

ruleset start_algorithm : algorithm_t; start_length : length_t do
  startstate "reset"
  begin
    algorithm := start_algorithm;
    history_length := start_length;
    writes_left := 1;
    next_sequence := 0;
    for member : member_t do
      for age : age_t do
        in_flight[member][age] := false;
      endfor;
    endfor;
    for age : ghost_age_t do
      passed[age] := false;
      assumed[age] := false;
    endfor;
    extra_present := false;
    recovery_reset();
    if algorithm = VECTOR then
      for bit : bit_t do
        history[bit] := false;
      endfor;
    endif;
    tidy();
  end;
endruleset;

-- PROPERTIES

invariant "RecovSeqNum names its ghost frame"
  take_any | recov_seq_num = (next_sequence + SEQ_MOD * 2 - 1 - recov_age) % SEQ_MOD;

invariant "history matches the numbers passed"
  take_any | algorithm = MATCH |
  forall bit : bit_t do
    bit >= history_length |
    recov_age + bit >= GHOST_AGES |
    history[bit] = (passed[recov_age + bit] | assumed[recov_age + bit])
  endforall;

-- The timeout may expire in any state with TakeAny clear, since time is not modelled. With the
-- timeout off, L numbers lost on both members stop the stream for good, as the standard's rogue
-- rule intends, so progress is asked only with the timeout on.
liveness "recovery can always catch up with the talker"
  take_any | recov_age = 0;
