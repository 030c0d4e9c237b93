-- In-band code switch announcement

const
  -- Reduced sizes
  COUNT_MODULUS : 8;
  WINDOW_MIN : 2;
  WINDOW_MAX : 3;
  BAD_LIMIT : 3;
  LOCK_RUN : 3;

  -- Protocol as specified is 0, a nonzero value plants one fault
  FAULT : 0;
  FAULT_RETARGET : 1;
  FAULT_SHORT_WINDOW : 2;
  FAULT_LATE_CODE : 3;
  FAULT_LIVE_STAGED_CODE : 4;
  FAULT_STALL : 5;
  FAULT_LONE_SCHEDULE : 6;
  FAULT_LONE_COUNT : 7;
  FAULT_LONE_LOCK : 8;
  FAULT_NO_OWN_CODE_CHECK : 9;
  FAULT_BAD_FRAME_CURRENT : 10;
  FAULT_FORGED_PAIR : 11;
  FAULT_NO_COUNTDOWN_COPY : 12;

type
  count_t : 0..COUNT_MODULUS-1;
  code_t : 0..1;
  countdown_t : 0..WINDOW_MAX;
  run_t : 0..LOCK_RUN-1;
  bad_run_t : 0..BAD_LIMIT;

  -- Header copies of one frame, at most one forged unless stated
  header_t : enum {
    HEADER_LOST,          -- no copy passes its CRC
    HEADER_AGREED,        -- two or three intact copies
    HEADER_LONE,          -- one intact copy
    HEADER_LONE_FORGED,   -- one intact copy, then a forged one
    HEADER_FORGED_FIRST,  -- a forged copy, then one intact copy
    HEADER_FORGED_ALONE,  -- one forged copy
    HEADER_FORGED_PAIR    -- two identical forged copies and an intact one
  };

  fields_t : record
    count : count_t;
    code : code_t;
    next : code_t;
    countdown : countdown_t;
  end;

var
  -- Transmitter
  tx_count : count_t;
  tx_code : code_t;
  tx_staged : code_t;
  tx_pending : boolean;
  tx_target : count_t;
  tx_armed : code_t;
  sent_countdown : countdown_t;
  sent_next : code_t;

  -- Line
  line_moved : boolean;

  -- Receiver framer
  rx_locked : boolean;
  hunt_run : run_t;
  hunt_count : count_t;
  bad_run : bad_run_t;
  rx_expected : count_t;

  -- Receive code schedule
  sched_code : code_t;
  sched_announced : boolean;
  sched_next : code_t;
  sched_switch : count_t;

  -- Header assumption for the current countdown
  countdown_agreed : boolean;
  header_assumed : boolean;

function count_after(count : count_t; step : 0..2*COUNT_MODULUS) : count_t;
begin
  return (count + step) % COUNT_MODULUS;
end;

function count_distance(origin : count_t; goal : count_t) : count_t;
begin
  return (goal + COUNT_MODULUS - origin) % COUNT_MODULUS;
end;

function forged_in(header : header_t) : boolean;
begin
  return header = HEADER_LONE_FORGED | header = HEADER_FORGED_FIRST
         | header = HEADER_FORGED_ALONE | header = HEADER_FORGED_PAIR;
end;

function intact_in(header : header_t) : boolean;
begin
  return header != HEADER_LOST & header != HEADER_FORGED_ALONE;
end;

function forged_voted(header : header_t) : boolean;
begin
  return header = HEADER_FORGED_FIRST | header = HEADER_FORGED_ALONE | header = HEADER_FORGED_PAIR;
end;

function agreed_in(header : header_t) : boolean;
begin
  return header = HEADER_AGREED | header = HEADER_FORGED_PAIR;
end;

-- Some CRC-valid copy carries this count
function count_seen(header : header_t; frame : fields_t; forged : fields_t; count : count_t) : boolean;
begin
  if intact_in(header) & frame.count = count then
    return true;
  endif;
  return forged_in(header) & forged.count = count;
end;

-- A pair decoded with the other code: a T3 pair fails every T4 check, a T4 pair passes as T3
function syndrome_left(sent_code : code_t; decoded_code : code_t) : boolean;
begin
  return sent_code = 0 & decoded_code = 1;
end;

function frames_to_go() : 0..COUNT_MODULUS;
begin
  if !tx_pending then
    return 0;
  endif;
  return count_distance(tx_count, tx_target);
end;

-- Register writes
procedure write_code_next(code : code_t);
begin
  if !tx_pending then
    tx_staged := code;
  elsif FAULT = FAULT_LIVE_STAGED_CODE then
    tx_staged := code;
    tx_armed := code;
  endif;
end;

procedure write_switch_at(target : count_t);
var
  lead : count_t;
  lowest : count_t;
begin
  lead := count_distance(count_after(tx_count, 1), target);
  lowest := WINDOW_MIN;
  if FAULT = FAULT_SHORT_WINDOW then
    lowest := WINDOW_MIN - 1;
  endif;
  if (!tx_pending | FAULT = FAULT_RETARGET) & lead >= lowest & lead <= WINDOW_MAX then
    tx_pending := true;
    tx_target := target;
    tx_armed := tx_staged;
  endif;
end;

-- Commit the next frame and check it against the frame before
procedure commit(var frame : fields_t);
var
  old_code : code_t;
  to_go : 0..COUNT_MODULUS;
begin
  old_code := tx_code;
  tx_count := count_after(tx_count, 1);

  -- Apply a late code change left by the previous switch frame
  if FAULT = FAULT_LATE_CODE & !tx_pending & !isundefined(tx_armed) then
    tx_code := tx_armed;
    undefine tx_armed;
  endif;

  -- Take the switch at its frame
  if tx_pending & tx_count = tx_target then
    tx_pending := false;
    undefine tx_target;
    if FAULT != FAULT_LATE_CODE then
      tx_code := tx_armed;
      undefine tx_armed;
    endif;
  endif;

  -- Fill the frame fields
  to_go := frames_to_go();
  assert to_go <= WINDOW_MAX "countdown beyond the window";
  frame.count := tx_count;
  frame.code := tx_code;
  if tx_pending then
    frame.next := tx_armed;
    frame.countdown := to_go;
  else
    frame.next := tx_code;
    frame.countdown := 0;
  endif;

  -- Check the frame stream
  if sent_countdown > 1 then
    assert frame.code = old_code "code changes during a countdown";
    assert frame.next = sent_next "next_code changes during a countdown";
    assert frame.countdown = sent_countdown - 1 "countdown does not step down";
  elsif sent_countdown = 1 then
    assert frame.code = sent_next "switch frame without the announced code";
    assert frame.countdown = 0 "switch frame with a countdown";
  else
    assert frame.code = old_code "code changes without an announcement";
    assert frame.countdown = 0 | frame.countdown >= WINDOW_MIN "announcement shorter than the window";
  endif;
  sent_countdown := frame.countdown;
  sent_next := frame.next;
end;

-- Track whether the countdown of this switch had an agreed frame
procedure note_header(frame : fields_t; agreed : boolean; first_of_countdown : boolean; switch_frame : boolean);
begin
  if switch_frame then
    if !countdown_agreed then
      header_assumed := false;
    endif;
    undefine countdown_agreed;
  endif;
  if first_of_countdown then
    countdown_agreed := false;
  endif;
  if frame.countdown != 0 & agreed then
    countdown_agreed := true;
  endif;
end;

-- Check one block as it arrives
procedure take_block(sent_code : code_t; decoded_code : code_t; marked : boolean);
var
  flagged : boolean;
begin
  flagged := marked | syndrome_left(sent_code, decoded_code);
  if FAULT != FAULT_NO_OWN_CODE_CHECK then
    flagged := flagged | sent_code != decoded_code;
  endif;
  assert flagged | decoded_code = sent_code "unflagged block decoded with another code";
  if header_assumed | FAULT = FAULT_NO_COUNTDOWN_COPY then
    assert marked | decoded_code = sent_code "unmarked block decoded with another code";
  endif;
end;

-- Load the schedule from a copy, as at lock
procedure load_schedule(fields : fields_t; count : count_t);
begin
  sched_code := fields.code;
  if fields.countdown != 0 then
    sched_announced := true;
    sched_next := fields.next;
    sched_switch := count_after(count, fields.countdown);
  else
    sched_announced := false;
    undefine sched_next;
    undefine sched_switch;
  endif;
end;

-- Judge a block against the schedule and return the code it is decoded with
procedure judge(count : count_t; use_copy : boolean; fields : fields_t; var code : code_t);
var
  scheduled : code_t;
  at_switch : boolean;
  expected_next : code_t;
  expected_countdown : count_t;
begin
  at_switch := sched_announced;
  if at_switch then
    at_switch := count = sched_switch;
  endif;
  if at_switch then
    scheduled := sched_next;
  else
    scheduled := sched_code;
  endif;
  if sched_announced & !at_switch then
    expected_next := sched_next;
    expected_countdown := count_distance(count, sched_switch);
  else
    expected_next := scheduled;
    expected_countdown := 0;
  endif;

  if use_copy & (fields.code != scheduled | fields.next != expected_next | fields.countdown != expected_countdown) then
    if !sched_announced & fields.code = scheduled & fields.countdown != 0 then
      -- Take the announcement
      sched_announced := true;
      sched_next := fields.next;
      sched_switch := count_after(count, fields.countdown);
      code := scheduled;
    else
      -- Let the copy override the schedule
      load_schedule(fields, count);
      code := fields.code;
    endif;
  else
    -- Follow the schedule
    code := scheduled;
    if at_switch & !use_copy & FAULT = FAULT_BAD_FRAME_CURRENT then
      code := sched_code;
    endif;
    sched_code := scheduled;
    if at_switch then
      sched_announced := false;
      undefine sched_next;
      undefine sched_switch;
    endif;
  endif;
end;

procedure lose_lock();
begin
  rx_locked := false;
  line_moved := false;
  hunt_run := 0;
  undefine hunt_count;
  bad_run := 0;
  undefine rx_expected;
  sched_announced := false;
  undefine sched_code;
  undefine sched_next;
  undefine sched_switch;
end;

-- Hunt for three good frames with rising counts
procedure hunt(frame : fields_t; header : header_t; voted : fields_t);
begin
  if header = HEADER_LOST then
    hunt_run := 0;
    undefine hunt_count;
    return;
  endif;

  if hunt_run = LOCK_RUN - 1 & voted.count = count_after(hunt_count, 1) then
    if agreed_in(header) | FAULT = FAULT_LONE_LOCK then
      -- Lock on this frame, the lock block is marked
      rx_locked := true;
      hunt_run := 0;
      undefine hunt_count;
      bad_run := 0;
      rx_expected := count_after(voted.count, 1);
      load_schedule(voted, voted.count);
      take_block(frame.code, voted.code, true);
    else
      -- Keep the last two frames of the run for the next one
      hunt_count := voted.count;
    endif;
  elsif hunt_run != 0 & voted.count = count_after(hunt_count, 1) then
    hunt_run := hunt_run + 1;
    hunt_count := voted.count;
  else
    hunt_run := 1;
    hunt_count := voted.count;
  endif;
end;

-- Decide a frame at the expected offset while locked
procedure track(frame : fields_t; header : header_t; voted : fields_t; forged : fields_t);
var
  good : boolean;
  agreed : boolean;
  slip : boolean;
  count : count_t;
  code : code_t;
begin
  good := header != HEADER_LOST;
  agreed := agreed_in(header);
  slip := false;

  -- Look beside the expected offset once the line has moved
  if line_moved then
    slip := count_seen(header, frame, forged, rx_expected);
    good := slip;
  endif;
  if !good & bad_run = BAD_LIMIT then
    lose_lock();
    return;
  endif;

  -- Pick the frame count and judge the block
  if !good then
    bad_run := bad_run + 1;
    judge(rx_expected, false, voted, code);
    count := rx_expected;
  else
    bad_run := 0;
    if slip | (!agreed & FAULT != FAULT_LONE_COUNT) then
      count := rx_expected;
    else
      count := voted.count;
    endif;
    judge(count, agreed | FAULT = FAULT_LONE_SCHEDULE, voted, code);
  endif;
  rx_expected := count_after(count, 1);
  if slip then
    line_moved := false;
  endif;
  take_block(frame.code, code, slip);
end;

procedure send_frame(header : header_t; forged : fields_t);
var
  frame : fields_t;
  voted : fields_t;
  before : countdown_t;
begin
  before := sent_countdown;
  commit(frame);
  if forged_voted(header) then
    voted := forged;
  else
    voted := frame;
  endif;
  note_header(frame, agreed_in(header), before = 0 & frame.countdown != 0, before = 1);
  if rx_locked then
    track(frame, header, voted, forged);
  else
    hunt(frame, header, voted);
  endif;
end;

ruleset code : code_t do
  startstate "transmitter and receiver out of reset"
    tx_count := 0;
    tx_code := code;
    tx_staged := code;
    tx_pending := false;
    undefine tx_target;
    undefine tx_armed;
    sent_countdown := 0;
    sent_next := code;
    line_moved := false;
    lose_lock();
    undefine countdown_agreed;
    header_assumed := true;
  end;
end;

ruleset code : code_t do
  rule "write TX_CODE_NEXT"
    true
  ==>
    write_code_next(code);
  end;
end;

ruleset target : count_t do
  rule "write TX_SWITCH_AT"
    true
  ==>
    write_switch_at(target);
  end;
end;

ruleset header : header_t; count : count_t; code : code_t; next : code_t; countdown : countdown_t do
  rule "send a frame"
    (forged_in(header) | (count = 0 & code = 0 & next = 0 & countdown = 0))
    & (header = HEADER_FORGED_PAIR -> FAULT = FAULT_FORGED_PAIR)
    & !(FAULT = FAULT_STALL & tx_pending)
  ==>
  var
    forged : fields_t;
  begin
    forged.count := count;
    forged.code := code;
    forged.next := next;
    forged.countdown := countdown;
    send_frame(header, forged);
  end;
end;

rule "slip on the line"
  rx_locked & !line_moved
==>
  line_moved := true;
end;

invariant "switch state changes together"
  (tx_pending -> (!isundefined(tx_target) & !isundefined(tx_armed)
                  & frames_to_go() >= 1 & frames_to_go() <= WINDOW_MAX + 1))
  & (!tx_pending -> (isundefined(tx_target) & isundefined(tx_armed)));

liveness "transmitter returns to no pending switch"
  !tx_pending;
