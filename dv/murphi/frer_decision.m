-- Every firing of the rule is one clock cycle. Stream 0 is observed. Its counters carry values
-- modulo 3, and two fields (PASSED and DISCARDED) stand for the seven of the RAM word.
-- Stream 1 is only traffic. Its RAM word and registers stay undefined, so a bypass that picks
-- its data for stream 0 reads an undefined value, which rumur reports as an error.
const
  OBSERVED : 0;
  OTHER : 1;
  COUNT_MOD : 3;
  FIELDS : 2;
  SEQ_MOD : 2;

type
  stream_t : 0..1;
  field_t : 0..FIELDS-1;
  count_t : 0..COUNT_MOD-1;
  sequence_t : 0..SEQ_MOD-1;
  word_t : array [field_t] of count_t;
  apb_kind_t : enum { COUNTER_READ, COUNTER_CLEAR, CONTROL_RESTART };
  apb_phase_t : enum { IDLE, ACCESS, COMPLETE };
  request_t : 0..2;                                -- none, a frame of stream 0 or of stream 1
  start_t : 0..8;                                  -- none or one of the eight transfers below

var
  -- recovery state of the observed stream, in flops
  take_any : boolean;
  recov_seq_num : sequence_t;
  resets : count_t;
  resets_pending : boolean;                        -- timeout counted at the end of the next cycle

  -- counter RAM word and cleared flags of the observed stream
  ram : word_t;
  cleared : array [field_t] of boolean;

  -- decide stage
  decide_valid : boolean;
  decide_stream : stream_t;
  decide_read : word_t;                            -- RAM data of the select stage's read

  -- event stage
  event_valid : boolean;
  event_stream : stream_t;
  event_word : word_t;                             -- counter word register
  event_amount : word_t;

  -- last write register
  last_valid : boolean;
  last_stream : stream_t;
  last_word : word_t;

  -- APB transfer after its setup cycle
  apb_phase : apb_phase_t;
  apb_kind : apb_kind_t;
  apb_stream : stream_t;
  apb_field : field_t;
  apb_read : word_t;                               -- RAM data of the read issued in setup

  -- ghost counters as the specification counts them
  spec_count : word_t;
  spec_resets : count_t;
  spec_take_any : boolean;

-- HELPERS

function add(value : count_t; amount : count_t) : count_t;
begin
  return (value + amount) % COUNT_MOD;
end;

procedure tidy();
begin
  if !decide_valid | decide_stream = OTHER then
    undefine decide_read;
  endif;
  if !decide_valid then
    undefine decide_stream;
  endif;
  if !event_valid | event_stream = OTHER then
    undefine event_word;
    undefine event_amount;
  endif;
  if !event_valid then
    undefine event_stream;
  endif;
  if !last_valid | last_stream = OTHER then
    undefine last_word;
  endif;
  if !last_valid then
    undefine last_stream;
  endif;
  if apb_phase != ACCESS | apb_kind != COUNTER_READ | apb_stream = OTHER then
    undefine apb_read;
  endif;
  if apb_phase = IDLE then
    undefine apb_kind;
    undefine apb_stream;
    undefine apb_field;
  elsif apb_kind = CONTROL_RESTART | apb_stream = OTHER then
    undefine apb_field;
  endif;
  if take_any then
    undefine recov_seq_num;
  endif;
end;

-- ONE CYCLE
-- request: the frame that the select stage grants, unless a read takes the slot
-- transfer: the APB transfer whose setup cycle this is. 1 and 2 read field 0 or 1 of stream 0,
--   3 reads stream 1, 4 and 5 clear field 0 or 1 of stream 0, 6 clears stream 1, and 7 and 8
--   are STREAM_CONTROL writes that restart stream 0 or stream 1.
-- tick: this cycle is a tick cycle, in which a stream with TakeAny clear is due its timeout
-- sequence: the sequence number of the observed stream's frame in the decide stage

ruleset request : request_t; transfer : start_t; tick : boolean; sequence : sequence_t do
rule "one clock cycle"
  (transfer != 0 -> apb_phase = IDLE) &
  ((decide_valid & decide_stream = OBSERVED) | sequence = 0) &
  (!take_any | tick = false)
==>
var
  request_valid : boolean;
  request_stream : stream_t;
  start : boolean;
  start_kind : apb_kind_t;
  start_stream : stream_t;
  start_field : field_t;
  clear_now : boolean;
  restart_now : boolean;
  write_valid : boolean;
  write_stream : stream_t;
  write_word : word_t;
  passes : boolean;
  returned : count_t;
  read_collides : boolean;
  next_decide_read : word_t;
  next_event_valid : boolean;
  next_event_stream : stream_t;
  next_event_word : word_t;
  next_event_amount : word_t;
begin
  request_valid := request != 0;
  request_stream := (request = 2) ? OTHER : OBSERVED;
  start := transfer != 0;
  start_kind := (transfer >= 7) ? CONTROL_RESTART : ((transfer >= 4) ? COUNTER_CLEAR : COUNTER_READ);
  start_stream := (transfer = 3 | transfer = 6 | transfer = 8) ? OTHER : OBSERVED;
  start_field := (transfer = 2 | transfer = 5) ? 1 : 0;
  clear_now := apb_phase = COMPLETE & apb_kind = COUNTER_CLEAR;
  restart_now := apb_phase = COMPLETE & apb_kind = CONTROL_RESTART;

  -- APB READ
  -- The first access cycle takes zero for a flagged field, else the last write when it was to
  -- the stream at the end of the setup cycle, else the RAM data.
  if apb_phase = ACCESS & apb_kind = COUNTER_READ & apb_stream = OBSERVED then
    if cleared[apb_field] then
      returned := 0;
    elsif last_valid & last_stream = OBSERVED then
      returned := last_word[apb_field];
    else
      returned := apb_read[apb_field];
    endif;
    assert returned = spec_count[apb_field] "a counter read returned the wrong value";
  endif;

  -- EVENT STAGE
  -- A flagged field counts from zero, and so does a field whose clear completes now.
  write_valid := event_valid;
  if event_valid then
    write_stream := event_stream;
  endif;
  if event_valid & event_stream = OBSERVED then
    for field : field_t do
      if cleared[field] | (clear_now & apb_stream = OBSERVED & apb_field = field) then
        write_word[field] := add(0, event_amount[field]);
      else
        write_word[field] := add(event_word[field], event_amount[field]);
      endif;
    endfor;
  endif;

  -- a clear at this edge keeps the events counted at it
  if clear_now & apb_stream = OBSERVED then
    spec_count[apb_field] := 0;
  endif;
  if event_valid & event_stream = OBSERVED then
    for field : field_t do
      spec_count[field] := add(spec_count[field], event_amount[field]);
    endfor;
  endif;

  -- DECIDE STAGE
  -- The counter word takes the event stage's write of this cycle, else the last write, else
  -- the RAM data.
  next_event_valid := decide_valid;
  passes := false;
  if decide_valid then
    next_event_stream := decide_stream;
  endif;
  if decide_valid & decide_stream = OBSERVED then
    if write_valid & write_stream = OBSERVED then
      next_event_word := write_word;
    elsif last_valid & last_stream = OBSERVED then
      next_event_word := last_word;
    else
      next_event_word := decide_read;
    endif;
    passes := take_any | sequence != recov_seq_num;
    next_event_amount[0] := passes ? 1 : 0;
    next_event_amount[1] := passes ? 0 : 1;
  endif;

  -- recovery state at the end of the cycle: a restart, else a due timeout, else the decision
  if resets_pending then
    resets := add(resets, 1);
    resets_pending := false;
  endif;
  -- as the specification words it: a restart counts no reset, and a pass wins over a timeout
  if tick & !spec_take_any & !passes & !(restart_now & apb_stream = OBSERVED) then
    spec_resets := add(spec_resets, 1);
  endif;
  if restart_now & apb_stream = OBSERVED | tick & !spec_take_any & !passes then
    spec_take_any := true;
  elsif passes then
    spec_take_any := false;
  endif;

  if restart_now & apb_stream = OBSERVED then
    take_any := true;
  elsif tick & !passes then
    take_any := true;
    resets_pending := true;
  elsif passes then
    take_any := false;
    recov_seq_num := sequence;
  endif;

  -- SELECT STAGE
  -- A counter read in its setup cycle takes the RAM port, and nothing is granted.
  read_collides := write_valid & write_stream = OBSERVED;
  if request_valid & !(start & start_kind = COUNTER_READ) & request_stream = OBSERVED &
     !read_collides then
    next_decide_read := ram;
  endif;

  -- RAM read of an APB read, undefined when the word is written in the same cycle
  if start & start_kind = COUNTER_READ & start_stream = OBSERVED & !read_collides then
    apb_read := ram;
  endif;

  -- FLAGS AND RAM WRITE
  if clear_now & apb_stream = OBSERVED & !(write_valid & write_stream = OBSERVED) then
    cleared[apb_field] := true;
  endif;
  if write_valid & write_stream = OBSERVED then
    ram := write_word;
    for field : field_t do
      cleared[field] := false;
    endfor;
  endif;

  last_valid := write_valid;
  if write_valid then
    last_stream := write_stream;
  endif;
  if write_valid & write_stream = OBSERVED then
    last_word := write_word;
  endif;

  -- PIPELINE REGISTERS
  event_valid := next_event_valid;
  if next_event_valid then
    event_stream := next_event_stream;
  endif;
  if next_event_valid & next_event_stream = OBSERVED then
    event_word := next_event_word;
    event_amount := next_event_amount;
  endif;

  decide_valid := request_valid & !(start & start_kind = COUNTER_READ);
  if decide_valid then
    decide_stream := request_stream;
  endif;
  if decide_valid & request_stream = OBSERVED then
    if read_collides then
      undefine decide_read;
    else
      decide_read := next_decide_read;
    endif;
  endif;

  -- APB PHASES
  if apb_phase = COMPLETE then
    apb_phase := IDLE;
  elsif apb_phase = ACCESS then
    apb_phase := COMPLETE;
  endif;
  if start then
    apb_phase := ACCESS;
    apb_kind := start_kind;
    apb_stream := start_stream;
    apb_field := start_field;
    if start_kind = COUNTER_READ & start_stream = OBSERVED & read_collides then
      undefine apb_read;
    endif;
  endif;

  tidy();
end;
endruleset;

-- START STATE

startstate "reset"
begin
  take_any := true;
  resets := 0;
  resets_pending := false;
  spec_resets := 0;
  spec_take_any := true;
  for field : field_t do
    ram[field] := 0;
    cleared[field] := false;
    spec_count[field] := 0;
  endfor;
  decide_valid := false;
  event_valid := false;
  last_valid := false;
  apb_phase := IDLE;
  tidy();
end;

-- PROPERTIES

invariant "every counter reads as the specification counts it"
  forall field : field_t do
    (cleared[field] ? 0 : ram[field]) = spec_count[field]
  endforall;

invariant "TakeAny follows the same-cycle rules"
  take_any = spec_take_any;

invariant "RESETS counts every timeout once"
  add(resets, resets_pending ? 1 : 0) = spec_resets;
