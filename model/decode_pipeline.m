-- Receive decode pipeline and syndrome store

const
  -- Reduced layout
  DECODERS : 2;
  CODEWORDS : 4;
  GROUPS : 2;
  WINDOW_PAIRS : 3;
  SLOTS : 5;
  BANKS : 2;
  DECODE_STAGES : 2;
  QUEUE_DEPTH : 2;
  ROUTER_SLOTS : 2;

  -- Decoder output
  FLIPS_PER_CODEWORD : 1;
  FLIP_KINDS : 3 + 2 * BANKS;
  GROUP_UPDATES : DECODERS * FLIPS_PER_CODEWORD;
  MAX_VALUE : 15;

  -- Claimed bounds, in cycles that are not frozen
  DRAIN_BOUND : DECODE_STAGES + 1;
  FINAL_BOUND : DECODE_STAGES + QUEUE_DEPTH + 3;
  FREEZE_BOUND : 2;
  COUNTER_LIMIT : 15;

  -- Protocol as specified is 0, a nonzero value removes one rule
  FAULT : 0;
  FAULT_NO_DRAIN : 1;
  FAULT_NO_TAKE : 2;
  FAULT_NO_BYPASS : 3;
  FAULT_MERGE_INTO_HEAD : 4;
  FAULT_NO_FREEZE : 5;
  FAULT_DRAIN_FROM_STAGES : 6;

type
  slot_t : 0..SLOTS-1;
  pair_t : 0..WINDOW_PAIRS-1;
  codeword_t : 0..CODEWORDS-1;
  group_t : 0..GROUPS-1;
  lane_t : 0..DECODERS-1;
  bank_t : 0..BANKS-1;
  stage_t : 0..DECODE_STAGES-1;
  entry_t : 0..QUEUE_DEPTH-1;
  fill_t : 0..QUEUE_DEPTH;
  update_count_t : 0..GROUP_UPDATES;
  value_t : 0..MAX_VALUE;
  flip_t : 0..FLIP_KINDS-1;
  counter_t : 0..COUNTER_LIMIT;

  -- Crossing updates of one group, other entries are counted per bank
  updates_t : record
    watched_delta : value_t;
    plain : array [bank_t] of update_count_t;
    mergeable : array [bank_t] of update_count_t;
  end;

  -- Queue entries are kept in age order from index 0
  queue_entry_t : record
    valid : boolean;
    watched : boolean;
    delta : value_t;
  end;

  -- One decoder group between issue and router
  group_result_t : record
    valid : boolean;
    pair : pair_t;
    group : group_t;
    updates : updates_t;
    own_value : value_t;
    own_carried : value_t;
  end;

  op_kind_t : enum { OP_UPDATE, OP_WRITE_BACK };

  -- Store pipeline operation
  op_t : record
    valid : boolean;
    kind : op_kind_t;
    watched : boolean;
    data : value_t;
    delta : value_t;
  end;

  bank_state_t : record
    queue : array [entry_t] of queue_entry_t;
    read_stage : op_t;
    write_stage : op_t;
  end;

var
  stages : array [stage_t] of group_result_t;
  router : updates_t;
  banks : array [bank_t] of bank_state_t;
  issue_read : array [bank_t] of boolean;
  next_pair : pair_t;
  next_group : group_t;
  issue_done : boolean;
  issue_ready : boolean;
  finished : boolean;
  deciding : 0..DECODERS;
  watch_slot : slot_t;
  watch_codeword : codeword_t;
  stored : value_t;
  ghost : value_t;
  drain_held : counter_t;
  final_held : counter_t;
  freeze_run : counter_t;

function bank_of(codeword : codeword_t) : bank_t;
begin
  return codeword % BANKS;
end;

function watched(slot : slot_t; codeword : codeword_t) : boolean;
begin
  return slot = watch_slot & codeword = watch_codeword;
end;

function watch_bank() : bank_t;
begin
  return bank_of(watch_codeword);
end;

function op_watched(op : op_t) : boolean;
begin
  if !op.valid then
    return false;
  endif;
  return op.watched;
end;

function write_value(op : op_t) : value_t;
begin
  if op.kind = OP_UPDATE then
    return op.data + op.delta;
  endif;
  return op.data;
end;

function queue_fill(bank : bank_t) : fill_t;
var
  fill : fill_t;
begin
  fill := 0;
  for entry : entry_t do
    if banks[bank].queue[entry].valid then
      fill := fill + 1;
    endif;
  endfor;
  return fill;
end;

function bank_updates(updates : updates_t; bank : bank_t) : 0..3*GROUP_UPDATES;
var
  count : 0..3*GROUP_UPDATES;
begin
  count := updates.plain[bank] + updates.mergeable[bank];
  if bank = watch_bank() & updates.watched_delta != 0 then
    count := count + 1;
  endif;
  return count;
end;

-- Entry that the watched update merges into, never the head because it may leave now
function watched_merge_entry(bank : bank_t) : fill_t;
begin
  for entry : entry_t do
    if banks[bank].queue[entry].valid & (entry != 0 | FAULT = FAULT_MERGE_INTO_HEAD) then
      if banks[bank].queue[entry].watched then
        return entry;
      endif;
    endif;
  endfor;
  return QUEUE_DEPTH;
end;

-- Other entries that mergeable updates may merge into, one update each
function merge_targets(bank : bank_t) : fill_t;
var
  count : fill_t;
begin
  count := 0;
  for entry : entry_t do
    if banks[bank].queue[entry].valid & (entry != 0 | FAULT = FAULT_MERGE_INTO_HEAD) then
      if !banks[bank].queue[entry].watched then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

function merged_others(bank : bank_t) : update_count_t;
begin
  if router.mergeable[bank] < merge_targets(bank) then
    return router.mergeable[bank];
  endif;
  return merge_targets(bank);
end;

-- Router updates of a bank that need a free entry
function appends_needed(bank : bank_t) : 0..3*GROUP_UPDATES;
var
  count : 0..3*GROUP_UPDATES;
begin
  count := router.plain[bank] + router.mergeable[bank] - merged_others(bank);
  if bank = watch_bank() & router.watched_delta != 0 & watched_merge_entry(bank) = QUEUE_DEPTH then
    count := count + 1;
  endif;
  return count;
end;

-- A bank takes every router update in one cycle or none, counting entries free at the edge
function push_accepted(bank : bank_t) : boolean;
begin
  if bank_updates(router, bank) = 0 | bank_updates(router, bank) > ROUTER_SLOTS then
    return false;
  endif;
  return appends_needed(bank) <= QUEUE_DEPTH - queue_fill(bank);
end;

-- Freeze when a bank cannot take every router update this cycle
function router_blocked() : boolean;
begin
  for bank : bank_t do
    if bank_updates(router, bank) != 0 & !push_accepted(bank) then
      return true;
    endif;
  endfor;
  return false;
end;

function stages_empty() : boolean;
begin
  for stage : stage_t do
    if stages[stage].valid then
      return false;
    endif;
  endfor;
  return true;
end;

function router_empty() : boolean;
begin
  for bank : bank_t do
    if bank_updates(router, bank) != 0 then
      return false;
    endif;
  endfor;
  return true;
end;

function store_idle() : boolean;
begin
  for bank : bank_t do
    if banks[bank].read_stage.valid | banks[bank].write_stage.valid | queue_fill(bank) != 0 then
      return false;
    endif;
  endfor;
  return true;
end;

-- A new pair waits until every update of the previous pair has left the router
function drained() : boolean;
begin
  if FAULT = FAULT_NO_DRAIN then
    return true;
  endif;
  if FAULT = FAULT_DRAIN_FROM_STAGES then
    return stages_empty();
  endif;
  return stages_empty() & router_empty();
end;

function at_pair_boundary() : boolean;
begin
  return !issue_done & next_group = 0 & next_pair != 0;
end;

function can_issue() : boolean;
begin
  if issue_done | router_blocked() then
    return false;
  endif;
  if at_pair_boundary() then
    return drained();
  endif;
  return true;
end;

-- Sum of watched deltas not yet written to the store
function pending() : value_t;
var
  sum : 0..4*MAX_VALUE;
begin
  sum := router.watched_delta;
  for stage : stage_t do
    if stages[stage].valid then
      sum := sum + stages[stage].updates.watched_delta;
      if !isundefined(stages[stage].own_carried) then
        sum := sum + stages[stage].own_carried;
      endif;
    endif;
  endfor;
  for bank : bank_t do
    for entry : entry_t do
      if banks[bank].queue[entry].valid then
        if banks[bank].queue[entry].watched then
          sum := sum + banks[bank].queue[entry].delta;
        endif;
      endif;
    endfor;
    if op_watched(banks[bank].read_stage) then
      sum := sum + banks[bank].read_stage.delta;
    endif;
    if op_watched(banks[bank].write_stage) then
      sum := sum + banks[bank].write_stage.delta;
    endif;
  endfor;
  return sum;
end;

procedure clear_op(var op : op_t);
begin
  undefine op;
  op.valid := false;
end;

procedure clear_updates(var updates : updates_t);
begin
  updates.watched_delta := 0;
  for bank : bank_t do
    updates.plain[bank] := 0;
    updates.mergeable[bank] := 0;
  endfor;
end;

procedure clear_entry(var entry : queue_entry_t);
begin
  undefine entry;
  entry.valid := false;
end;

procedure clear_group(var group : group_result_t);
begin
  undefine group;
  group.valid := false;
  clear_updates(group.updates);
end;

-- Close the gaps left by entries that left the queue
procedure compact(bank : bank_t);
var
  fill : fill_t;
  old_queue : array [entry_t] of queue_entry_t;
begin
  old_queue := banks[bank].queue;
  fill := 0;
  for entry : entry_t do
    clear_entry(banks[bank].queue[entry]);
  endfor;
  for entry : entry_t do
    if old_queue[entry].valid then
      banks[bank].queue[fill] := old_queue[entry];
      fill := fill + 1;
    endif;
  endfor;
end;

-- Read the watched entry through the store pipeline bypass
function bypassed_read(old_stored : value_t; read_op : op_t; write_op : op_t) : value_t;
begin
  if FAULT != FAULT_NO_BYPASS then
    if op_watched(read_op) then
      return write_value(read_op);
    endif;
    if op_watched(write_op) then
      return write_value(write_op);
    endif;
  endif;
  return old_stored;
end;

-- One clock cycle of scheduler, decoders, router and store banks
procedure clock();
var
  old_banks : array [bank_t] of bank_state_t;
  old_stored : value_t;
  issuing : boolean;
  frozen : boolean;
  exiting : group_result_t;
  issued : group_result_t;
  entering : array [bank_t] of op_t;
  taken : array [bank_t] of array [entry_t] of boolean;
  accepted : array [bank_t] of boolean;
  merge_at : array [bank_t] of fill_t;
  appends : array [bank_t] of 0..3*GROUP_UPDATES;
  fill : array [bank_t] of fill_t;
  tail : fill_t;
  watched_push : boolean;
  slot : slot_t;
  codeword : codeword_t;
  bank : bank_t;
  value : value_t;
  carried : value_t;
begin
  issuing := issue_ready;
  old_banks := banks;
  old_stored := stored;
  for b : bank_t do
    issue_read[b] := false;
    clear_op(entering[b]);
    for entry : entry_t do
      taken[b][entry] := false;
    endfor;
  endfor;

  -- Plan router pushes and freeze from the state at the edge
  frozen := router_blocked();
  if FAULT = FAULT_NO_FREEZE then
    frozen := false;
  endif;
  assert !(issuing & frozen) "issue while frozen";
  for b : bank_t do
    accepted[b] := push_accepted(b);
    fill[b] := queue_fill(b);
    appends[b] := appends_needed(b);
    merge_at[b] := QUEUE_DEPTH;
    if b = watch_bank() & router.watched_delta != 0 then
      merge_at[b] := watched_merge_entry(b);
    endif;
  endfor;

  -- Send write-backs of the leaving group ahead of queued updates
  clear_group(exiting);
  if !frozen & stages[DECODE_STAGES-1].valid then
    exiting := stages[DECODE_STAGES-1];
    for lane : lane_t do
      codeword := exiting.group * DECODERS + lane;
      bank := bank_of(codeword);
      assert !entering[bank].valid "two write-backs in one bank";
      entering[bank].valid := true;
      entering[bank].kind := OP_WRITE_BACK;
      entering[bank].watched := watched(exiting.pair + 1, codeword);
      if entering[bank].watched then
        entering[bank].data := exiting.own_value;
        entering[bank].delta := exiting.own_carried;
      endif;
    endfor;
  endif;

  -- Issue one group, reading through bypass and taking queued updates
  clear_group(issued);
  if issuing then
    issued.valid := true;
    issued.pair := next_pair;
    issued.group := next_group;
    slot := next_pair + 1;
    for lane : lane_t do
      codeword := next_group * DECODERS + lane;
      bank := bank_of(codeword);
      assert !issue_read[bank] "two issue reads in one bank";
      issue_read[bank] := true;
      if watched(slot, codeword) then
        value := bypassed_read(old_stored, old_banks[bank].read_stage, old_banks[bank].write_stage);
        carried := 0;
        if FAULT != FAULT_NO_TAKE then
          for entry : entry_t do
            if old_banks[bank].queue[entry].valid then
              if old_banks[bank].queue[entry].watched then
                assert !(merge_at[bank] = entry) "merge into an entry taken by issue";
                taken[bank][entry] := true;
                value := value + old_banks[bank].queue[entry].delta;
                carried := carried + old_banks[bank].queue[entry].delta;
              endif;
            endif;
          endfor;
        endif;
        assert value = ghost "issue read misses an update";
        issued.own_value := value;
        issued.own_carried := carried;
      endif;
    endfor;
  endif;

  -- Serve the queue head when the read port and the pipeline slot are free
  for b : bank_t do
    if old_banks[b].queue[0].valid & !issue_read[b] & !entering[b].valid then
      taken[b][0] := true;
      entering[b].valid := true;
      entering[b].kind := OP_UPDATE;
      entering[b].watched := old_banks[b].queue[0].watched;
      if entering[b].watched then
        entering[b].delta := old_banks[b].queue[0].delta;
        entering[b].data := bypassed_read(old_stored, old_banks[b].read_stage, old_banks[b].write_stage);
      endif;
    endif;
  endfor;

  -- Write, then advance the store pipelines
  for b : bank_t do
    if op_watched(old_banks[b].write_stage) then
      stored := write_value(old_banks[b].write_stage);
    endif;
    banks[b].write_stage := old_banks[b].read_stage;
    banks[b].read_stage := entering[b];
  endfor;

  -- Merge, retire and append queue entries, the watched update last
  for b : bank_t do
    watched_push := b = watch_bank() & router.watched_delta != 0;
    if accepted[b] & watched_push & merge_at[b] != QUEUE_DEPTH then
      banks[b].queue[merge_at[b]].delta := banks[b].queue[merge_at[b]].delta + router.watched_delta;
    endif;
    for entry : entry_t do
      if taken[b][entry] then
        clear_entry(banks[b].queue[entry]);
      endif;
    endfor;
    compact(b);
    if accepted[b] then
      assert appends[b] <= QUEUE_DEPTH - fill[b] "push into a full queue";
      for entry : entry_t do
        if appends[b] != 0 & !banks[b].queue[entry].valid then
          tail := entry;
          banks[b].queue[tail].valid := true;
          banks[b].queue[tail].watched := false;
          appends[b] := appends[b] - 1;
          if appends[b] = 0 & watched_push & merge_at[b] = QUEUE_DEPTH then
            banks[b].queue[tail].watched := true;
            banks[b].queue[tail].delta := router.watched_delta;
          endif;
        endif;
      endfor;
      assert appends[b] = 0 "appended update lost";
    endif;
  endfor;

  -- Remove pushed updates from the router, or drop all of them without freeze
  for b : bank_t do
    if accepted[b] then
      router.plain[b] := 0;
      router.mergeable[b] := 0;
      if b = watch_bank() then
        router.watched_delta := 0;
      endif;
    endif;
  endfor;
  if FAULT = FAULT_NO_FREEZE then
    clear_updates(router);
  endif;

  -- Advance the decoder pipeline unless frozen
  if !frozen then
    if exiting.valid then
      assert router_empty() "router overwritten";
      router := exiting.updates;
    endif;
    for offset : stage_t do
      if offset < DECODE_STAGES - 1 then
        stages[DECODE_STAGES - 1 - offset] := stages[DECODE_STAGES - 2 - offset];
      endif;
    endfor;
    stages[0] := issued;
  endif;

  -- Count held and frozen cycles
  if frozen then
    if freeze_run < COUNTER_LIMIT then
      freeze_run := freeze_run + 1;
    endif;
  else
    freeze_run := 0;
    if issue_done then
      if final_held < COUNTER_LIMIT then
        final_held := final_held + 1;
      endif;
    elsif at_pair_boundary() & !issuing then
      if drain_held < COUNTER_LIMIT then
        drain_held := drain_held + 1;
      endif;
    endif;
  endif;

  -- Step the issue pointer
  if issuing then
    deciding := 0;
    drain_held := 0;
    if next_group = GROUPS - 1 then
      next_group := 0;
      if next_pair = WINDOW_PAIRS - 1 then
        issue_done := true;
        final_held := 0;
      else
        next_pair := next_pair + 1;
      endif;
    else
      next_group := next_group + 1;
    endif;
  endif;

  issue_ready := can_issue();
  finished := issue_done & stages_empty() & router_empty() & store_idle();
end;

-- Add one flip of a decoder to the router counts of its group
procedure add_flip(kind : flip_t);
begin
  if kind = 2 then
    stages[0].updates.watched_delta := stages[0].updates.watched_delta + 1;
    ghost := ghost + 1;
  elsif kind >= 3 + BANKS then
    stages[0].updates.mergeable[kind - 3 - BANKS] := stages[0].updates.mergeable[kind - 3 - BANKS] + 1;
  elsif kind >= 3 then
    stages[0].updates.plain[kind - 3] := stages[0].updates.plain[kind - 3] + 1;
  endif;
end;

-- Flip kinds: none, merged in the router, watched entry, other entry of a bank
function flip_allowed(kind : flip_t) : boolean;
var
  pair_slot : slot_t;
begin
  if kind != 2 then
    return true;
  endif;
  pair_slot := stages[0].pair + 1;
  return watch_slot + 1 = pair_slot | watch_slot = pair_slot + 1;
end;

procedure decide(first : flip_t; second : flip_t);
var
  flips : 0..2;
  codeword : codeword_t;
begin
  codeword := stages[0].group * DECODERS + deciding;
  flips := 0;
  if first != 0 then
    flips := flips + 1;
    add_flip(first);
  endif;
  if second != 0 then
    flips := flips + 1;
    add_flip(second);
  endif;
  if watched(stages[0].pair + 1, codeword) then
    ghost := ghost + flips;
    stages[0].own_value := stages[0].own_value + flips;
    stages[0].own_carried := stages[0].own_carried + flips;
  endif;
  deciding := deciding + 1;
end;

procedure reset_pass();
begin
  for stage : stage_t do
    clear_group(stages[stage]);
  endfor;
  clear_updates(router);
  for bank : bank_t do
    for entry : entry_t do
      clear_entry(banks[bank].queue[entry]);
    endfor;
    clear_op(banks[bank].read_stage);
    clear_op(banks[bank].write_stage);
    issue_read[bank] := false;
  endfor;
  next_pair := 0;
  next_group := 0;
  issue_done := false;
  issue_ready := true;
  finished := false;
  deciding := DECODERS;
  stored := 0;
  ghost := 0;
  drain_held := 0;
  final_held := 0;
  freeze_run := 0;
end;

ruleset slot : slot_t; codeword : codeword_t do
  startstate "watch one entry"
    watch_slot := slot;
    watch_codeword := codeword;
    reset_pass();
  end;
end;

rule "clock"
  deciding = DECODERS & !finished
==>
  clock();
end;

ruleset first : flip_t; second : flip_t do
  rule "decode one codeword"
    deciding < DECODERS & first <= second & !(first = 2 & second = 2)
    & (first = 0 | FLIPS_PER_CODEWORD = 2)
    & flip_allowed(first) & flip_allowed(second)
  ==>
    decide(first, second);
  end;
end;

-- Another entry of a bank just read by issue may belong to the codeword read
ruleset bank : bank_t; entry : entry_t do
  rule "take another entry at issue"
    issue_read[bank] & banks[bank].queue[entry].valid
    & !banks[bank].queue[entry].watched
  ==>
    clear_entry(banks[bank].queue[entry]);
    compact(bank);
  end;
end;

rule "start the next pass"
  finished & deciding = DECODERS
==>
  assert stored = ghost "store differs from the ideal value at pass end";
  reset_pass();
end;

invariant "nothing lost or duplicated"
  stored + pending() = ghost;

invariant "drain bound at a pair boundary"
  drain_held <= DRAIN_BOUND;

invariant "final drain bound"
  final_held <= FINAL_BOUND;

invariant "freeze bound"
  freeze_run <= FREEZE_BOUND;
