-- Receive decode loop and syndrome store

const
  -- Reduced sizes
  BANKS : 2;
  WINDOW : 2;
  DEPARTING : WINDOW + 1;
  DRAINING : WINDOW + 2;
  RING : WINDOW + 3;
  ISSUE_STAGES : 2;
  STORE_STAGES : 2;
  ROUTER_FIFO_DEPTH : 1;
  CREDITS : ROUTER_FIFO_DEPTH;
  ROUTE_K : 1;
  ROUTE_INFLIGHT : 2;
  ROOM_MARK : ROUTE_K * ROUTE_INFLIGHT;
  UPD_FIFO_DEPTH : ROOM_MARK + 1;

  -- Decoder outcomes: uncorrected, corrected without a crossing update, one update to any
  -- target, or one update of each neighbour pair in one bank
  TARGETS : 2 * BANKS;
  OUTCOMES : 2 + TARGETS + BANKS;

type
  age_t : 0..RING-1;
  bank_t : 0..BANKS-1;
  target_t : 0..TARGETS-1;
  choice_t : 0..OUTCOMES-1;
  bit_t : 0..1;
  lane_t : 0..ROUTE_K-1;
  lane_count_t : 0..ROUTE_K;
  issue_stage_t : 0..ISSUE_STAGES-1;
  store_stage_t : 0..STORE_STAGES-1;
  fifo_index_t : 0..UPD_FIFO_DEPTH-1;
  fifo_fill_t : 0..UPD_FIFO_DEPTH;
  router_index_t : 0..ROUTER_FIFO_DEPTH-1;
  router_fill_t : 0..ROUTER_FIFO_DEPTH;
  credit_t : 0..CREDITS;
  outstanding_t : 0..ISSUE_STAGES + ROUTER_FIFO_DEPTH + 3;
  count_t : 0..63;
  slot_count_t : 0..UPD_FIFO_DEPTH + STORE_STAGES;

  -- One codeword group from issue to retire, bank is also the codeword
  -- mismatch_read is the issue value XOR the true value at the read, since_read the parity of
  -- updates made to the group's own entry after the read. Both decide what a plain write leaves.
  group_t : record
    valid : boolean;
    age : age_t;
    bank : bank_t;
    corrected : boolean;
    merged : boolean;
    mismatch_read : boolean;
    since_read : boolean;
    targets : array [target_t] of boolean;
  end;

  op_kind_t : enum { OP_UPDATE, OP_PLAIN, OP_MERGE };

  -- Store bank pipeline operation
  op_t : record
    valid : boolean;
    kind : op_kind_t;
    age : age_t;
    mismatch_read : boolean;
    since_read : boolean;
  end;

  -- Router output write into a bank FIFO
  write_t : record
    valid : boolean;
    age : age_t;
  end;

  bank_state_t : record
    fill : fifo_fill_t;
    fifo : array [fifo_index_t] of age_t;
    pipe : array [store_stage_t] of op_t;
    room : boolean;
  end;

var
  -- Stored entry XOR true entry, one entry per pair age and bank
  mismatch : array [age_t] of array [bank_t] of boolean;
  marked : array [age_t] of boolean;

  -- Scheduler
  pass_active : boolean;
  pass_age : age_t;
  next_bank : bank_t;
  credits : credit_t;
  outstanding : outstanding_t;
  summary_taken : boolean;

  -- Store read, decoders and router
  issue_pipe : array [issue_stage_t] of group_t;
  router_fill : router_fill_t;
  router_fifo : array [router_index_t] of group_t;
  scatter : group_t;
  out_writes : array [bank_t] of array [lane_t] of write_t;
  out_writeback : array [bank_t] of op_t;
  out_retire : boolean;

  -- Store banks, with the count of queued and in-pipeline operations of every slot
  banks : array [bank_t] of bank_state_t;
  slot_count : array [age_t] of array [bank_t] of slot_count_t;

function target_bank(target : target_t) : bank_t;
begin
  return target % BANKS;
end;

-- Low targets are the older pair, high targets the newer pair
function target_age(age : age_t; target : target_t) : age_t;
begin
  if target < BANKS then
    return age + 1;
  endif;
  return age - 1;
end;

function outcome_has(choice : choice_t; target : target_t) : boolean;
begin
  if choice < 2 then
    return false;
  endif;
  if choice < 2 + TARGETS then
    return target = choice - 2;
  endif;
  return target_bank(target) = choice - 2 - TARGETS;
end;

-- Count updates and write-backs of one entry held by a group
function group_hits(group : group_t; age : age_t; bank : bank_t) : count_t;
var
  count : count_t;
begin
  if !group.valid then
    return 0;
  endif;
  count := 0;
  if group.corrected & group.age = age & group.bank = bank then
    count := count + 1;
  endif;
  for target : target_t do
    if group.targets[target] then
      if target_bank(target) = bank & target_age(group.age, target) = age then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

-- Count changes of an entry that have not yet reached its bank
function upstream_count(age : age_t; bank : bank_t) : count_t;
var
  count : count_t;
begin
  count := 0;
  for stage : issue_stage_t do
    count := count + group_hits(issue_pipe[stage], age, bank);
  endfor;
  for index : router_index_t do
    if index < router_fill then
      count := count + group_hits(router_fifo[index], age, bank);
    endif;
  endfor;
  count := count + group_hits(scatter, age, bank);
  for lane : lane_t do
    if out_writes[bank][lane].valid then
      if out_writes[bank][lane].age = age then
        count := count + 1;
      endif;
    endif;
  endfor;
  if out_writeback[bank].valid then
    if out_writeback[bank].age = age then
      count := count + 1;
    endif;
  endif;
  return count;
end;

-- Count changes of an entry queued or in the bank pipeline
function stored_count(age : age_t; bank : bank_t) : count_t;
var
  count : count_t;
begin
  count := 0;
  for index : fifo_index_t do
    if index < banks[bank].fill then
      if banks[bank].fifo[index] = age then
        count := count + 1;
      endif;
    endif;
  endfor;
  for stage : store_stage_t do
    if banks[bank].pipe[stage].valid then
      if banks[bank].pipe[stage].age = age then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

function pending_count(age : age_t; bank : bank_t) : count_t;
begin
  return upstream_count(age, bank) + stored_count(age, bank);
end;

-- Mismatch of the issue read, which takes in every queued and in-pipeline change
function issue_mismatch(age : age_t; bank : bank_t) : boolean;
var
  value : boolean;
  op : op_t;
begin
  value := mismatch[age][bank];
  for offset : store_stage_t do
    op := banks[bank].pipe[STORE_STAGES - 1 - offset];
    if op.valid then
      if op.age = age then
        if op.kind = OP_PLAIN then
          value := op.mismatch_read != op.since_read;
        else
          value := !value;
        endif;
      endif;
    endif;
  endfor;
  for index : fifo_index_t do
    if index < banks[bank].fill then
      if banks[bank].fifo[index] = age then
        value := !value;
      endif;
    endif;
  endfor;
  return value;
end;

-- Recount every slot from the bank FIFOs and pipelines
function counts_consistent() : boolean;
begin
  for age : age_t do
    for bank : bank_t do
      if stored_count(age, bank) != slot_count[age][bank] then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

function loop_idle() : boolean;
begin
  if outstanding != 0 | router_fill != 0 | scatter.valid | out_retire then
    return false;
  endif;
  for bank : bank_t do
    if banks[bank].fill != 0 | out_writeback[bank].valid then
      return false;
    endif;
    for stage : store_stage_t do
      if banks[bank].pipe[stage].valid then
        return false;
      endif;
    endfor;
    for lane : lane_t do
      if out_writes[bank][lane].valid then
        return false;
      endif;
    endfor;
  endfor;
  for stage : issue_stage_t do
    if issue_pipe[stage].valid then
      return false;
    endif;
  endfor;
  return true;
end;

function router_held() : boolean;
begin
  for bank : bank_t do
    if !banks[bank].room then
      return true;
    endif;
  endfor;
  return false;
end;

-- First read of a pair waits until every earlier group has left the router
function issue_allowed() : boolean;
begin
  if !pass_active | credits = 0 then
    return false;
  endif;
  if marked[pass_age] then
    return false;
  endif;
  if next_bank = 0 then
    return outstanding = 0 & summary_taken;
  endif;
  return true;
end;

function capture_allowed() : boolean;
begin
  if summary_taken | outstanding != 0 then
    return false;
  endif;
  for bank : bank_t do
    if slot_count[DEPARTING][bank] != 0 | slot_count[DRAINING][bank] != 0 then
      return false;
    endif;
  endfor;
  return true;
end;

function slip_allowed() : boolean;
begin
  for age : age_t do
    if age >= 1 & age <= WINDOW & !marked[age] then
      return true;
    endif;
  endfor;
  return false;
end;

procedure clear_group(var group : group_t);
begin
  undefine group;
  group.valid := false;
end;

procedure clear_op(var op : op_t);
begin
  undefine op;
  op.valid := false;
end;

procedure clear_write(var write : write_t);
begin
  undefine write;
  write.valid := false;
end;

procedure flip_group(var group : group_t; age : age_t; bank : bank_t);
begin
  if group.valid then
    if group.corrected & group.age = age & group.bank = bank then
      group.since_read := !group.since_read;
    endif;
  endif;
end;

procedure flip_op(var op : op_t; age : age_t);
begin
  if op.valid then
    if op.kind = OP_PLAIN & op.age = age then
      op.since_read := !op.since_read;
    endif;
  endif;
end;

-- Change the true value of an entry and tell every write-back of it still in flight
procedure make_change(age : age_t; bank : bank_t);
begin
  mismatch[age][bank] := !mismatch[age][bank];
  for stage : issue_stage_t do
    flip_group(issue_pipe[stage], age, bank);
  endfor;
  for index : router_index_t do
    if index < router_fill then
      flip_group(router_fifo[index], age, bank);
    endif;
  endfor;
  flip_group(scatter, age, bank);
  flip_op(out_writeback[bank], age);
  for stage : store_stage_t do
    flip_op(banks[bank].pipe[stage], age);
  endfor;
end;

-- Apply the operation in the write stage
procedure land(bank : bank_t);
var
  op : op_t;
begin
  op := banks[bank].pipe[STORE_STAGES - 1];
  if op.valid then
    if op.kind = OP_PLAIN then
      mismatch[op.age][bank] := op.mismatch_read != op.since_read;
    else
      mismatch[op.age][bank] := !mismatch[op.age][bank];
    endif;
    slot_count[op.age][bank] := slot_count[op.age][bank] - 1;
  endif;
end;

-- Move every live record one age up at a block boundary
procedure age_group(var group : group_t);
begin
  if group.valid then
    group.age := group.age + 1;
  endif;
end;

procedure age_op(var op : op_t);
begin
  if op.valid then
    op.age := op.age + 1;
  endif;
end;

procedure boundary_step();
begin
  -- Reuse the draining slot as the forming slot
  for bank : bank_t do
    assert pending_count(DRAINING, bank) = 0 "update to a reused slot";
  endfor;
  for offset : age_t do
    if offset < RING - 1 then
      mismatch[RING - 1 - offset] := mismatch[RING - 2 - offset];
      marked[RING - 1 - offset] := marked[RING - 2 - offset];
      slot_count[RING - 1 - offset] := slot_count[RING - 2 - offset];
    endif;
  endfor;
  for bank : bank_t do
    mismatch[0][bank] := false;
    slot_count[0][bank] := 0;
  endfor;
  marked[0] := false;

  -- Shift the records in flight
  for stage : issue_stage_t do
    age_group(issue_pipe[stage]);
  endfor;
  for index : router_index_t do
    age_group(router_fifo[index]);
  endfor;
  age_group(scatter);
  for bank : bank_t do
    for lane : lane_t do
      if out_writes[bank][lane].valid then
        out_writes[bank][lane].age := out_writes[bank][lane].age + 1;
      endif;
    endfor;
    age_op(out_writeback[bank]);
    for index : fifo_index_t do
      if index < banks[bank].fill then
        banks[bank].fifo[index] := banks[bank].fifo[index] + 1;
      endif;
    endfor;
    for stage : store_stage_t do
      age_op(banks[bank].pipe[stage]);
    endfor;
  endfor;

  -- Start the pass over the window, oldest pair first
  pass_active := true;
  pass_age := WINDOW;
  next_bank := 0;
  summary_taken := false;
end;

procedure next_pair();
begin
  next_bank := 0;
  if pass_age = 1 then
    pass_active := false;
    undefine pass_age;
    undefine next_bank;
  else
    pass_age := pass_age - 1;
  endif;
end;

-- One clock cycle of the whole loop
procedure clock(choice : choice_t; arrival : bit_t; boundary : bit_t; slip : bit_t);
var
  issuing : boolean;
  skipping : boolean;
  capturing : boolean;
  held : boolean;
  credit_return : boolean;
  retiring : boolean;
  issued : group_t;
  popped : boolean;
  fill : 0..UPD_FIFO_DEPTH + TARGETS;
  lanes : lane_count_t;
  remaining : boolean;
  new_writes : array [bank_t] of array [lane_t] of write_t;
  new_writeback : array [bank_t] of op_t;
  new_retire : boolean;
begin
  -- Sample the registered controls
  issuing := issue_allowed();
  skipping := false;
  if pass_active & !issuing then
    skipping := marked[pass_age];
  endif;
  capturing := capture_allowed();
  held := router_held();
  credit_return := false;
  retiring := out_retire;

  -- Capture the summaries
  if capturing then
    for bank : bank_t do
      assert pending_count(DEPARTING, bank) = 0 & !mismatch[DEPARTING][bank]
        "departing summary misses an update";
      assert pending_count(DRAINING, bank) = 0 & !mismatch[DRAINING][bank]
        "draining flag misses an update";
    endfor;
    summary_taken := true;
  endif;

  -- Read one group, taking in queued and in-pipeline changes without removing them
  clear_group(issued);
  if issuing then
    assert upstream_count(pass_age, next_bank) = 0 "issue read misses an update";
    issued.valid := true;
    issued.age := pass_age;
    issued.bank := next_bank;
    issued.mismatch_read := issue_mismatch(pass_age, next_bank);
    assert !issued.mismatch_read "issue read differs from the true value";
    issued.merged := stored_count(pass_age, next_bank) != 0;
    issued.since_read := false;
    issued.corrected := choice != 0;
    for target : target_t do
      issued.targets[target] := outcome_has(choice, target);
    endfor;
  endif;

  -- Make the decoder's changes to the true values
  if issuing then
    for target : target_t do
      if issued.targets[target] then
        make_change(target_age(pass_age, target), target_bank(target));
      endif;
    endfor;
    if issued.corrected then
      make_change(pass_age, next_bank);
    endif;
  endif;
  if arrival = 1 then
    make_change(0, 0);
  endif;

  -- Write and advance the store bank pipelines, the FIFO head goes last
  for bank : bank_t do
    land(bank);
    banks[bank].pipe[1] := banks[bank].pipe[0];
    popped := false;
    if out_writeback[bank].valid then
      banks[bank].pipe[0] := out_writeback[bank];
      slot_count[out_writeback[bank].age][bank] := slot_count[out_writeback[bank].age][bank] + 1;
    elsif arrival = 1 & bank = 0 then
      clear_op(banks[bank].pipe[0]);
      banks[bank].pipe[0].valid := true;
      banks[bank].pipe[0].kind := OP_UPDATE;
      banks[bank].pipe[0].age := 0;
      slot_count[0][bank] := slot_count[0][bank] + 1;
    elsif banks[bank].fill != 0 then
      popped := true;
      clear_op(banks[bank].pipe[0]);
      banks[bank].pipe[0].valid := true;
      banks[bank].pipe[0].kind := OP_UPDATE;
      banks[bank].pipe[0].age := banks[bank].fifo[0];
    else
      clear_op(banks[bank].pipe[0]);
    endif;

    -- Pop the head and push the router writes
    fill := banks[bank].fill;
    if popped then
      for index : fifo_index_t do
        if index + 1 < fill then
          banks[bank].fifo[index] := banks[bank].fifo[index + 1];
        endif;
      endfor;
      fill := fill - 1;
    endif;
    for lane : lane_t do
      if out_writes[bank][lane].valid then
        assert fill < UPD_FIFO_DEPTH "store bank FIFO overflow";
        banks[bank].fifo[fill] := out_writes[bank][lane].age;
        fill := fill + 1;
        slot_count[out_writes[bank][lane].age][bank] := slot_count[out_writes[bank][lane].age][bank] + 1;
      endif;
    endfor;
    banks[bank].fill := fill;
    for index : fifo_index_t do
      if index >= fill then
        undefine banks[bank].fifo[index];
      endif;
    endfor;

    -- Register the room flag
    banks[bank].room := UPD_FIFO_DEPTH - fill >= ROOM_MARK;
  endfor;

  -- Scatter the group at the router output, K writes a bank a cycle
  for bank : bank_t do
    clear_op(new_writeback[bank]);
    for lane : lane_t do
      clear_write(new_writes[bank][lane]);
    endfor;
  endfor;
  new_retire := false;
  if !held then
    if scatter.valid then
      for bank : bank_t do
        lanes := 0;
        for target : target_t do
          if scatter.targets[target] & target_bank(target) = bank & lanes < ROUTE_K then
            new_writes[bank][lanes].valid := true;
            new_writes[bank][lanes].age := target_age(scatter.age, target);
            scatter.targets[target] := false;
            lanes := lanes + 1;
          endif;
        endfor;
      endfor;
      remaining := false;
      for target : target_t do
        if scatter.targets[target] then
          remaining := true;
        endif;
      endfor;

      -- Retire with the write-back once the last writes are out
      if !remaining then
        new_retire := true;
        if scatter.corrected then
          new_writeback[scatter.bank].valid := true;
          if scatter.merged then
            new_writeback[scatter.bank].kind := OP_MERGE;
          else
            new_writeback[scatter.bank].kind := OP_PLAIN;
          endif;
          new_writeback[scatter.bank].age := scatter.age;
          new_writeback[scatter.bank].mismatch_read := scatter.mismatch_read;
          new_writeback[scatter.bank].since_read := scatter.since_read;
        endif;
        clear_group(scatter);
      endif;
    endif;

    -- Take the next group out of the router FIFO
    if !scatter.valid & router_fill != 0 then
      scatter := router_fifo[0];
      for index : router_index_t do
        if index < ROUTER_FIFO_DEPTH - 1 then
          router_fifo[index] := router_fifo[index + 1];
        endif;
      endfor;
      router_fill := router_fill - 1;
      clear_group(router_fifo[router_fill]);
      credit_return := true;
    endif;
  endif;
  out_writes := new_writes;
  out_writeback := new_writeback;
  out_retire := new_retire;

  -- Push decoded groups into the router FIFO, which never refuses
  if issue_pipe[ISSUE_STAGES - 1].valid then
    assert router_fill < ROUTER_FIFO_DEPTH "router FIFO overflow";
    router_fifo[router_fill] := issue_pipe[ISSUE_STAGES - 1];
    router_fill := router_fill + 1;
  endif;
  for offset : issue_stage_t do
    if offset < ISSUE_STAGES - 1 then
      issue_pipe[ISSUE_STAGES - 1 - offset] := issue_pipe[ISSUE_STAGES - 2 - offset];
    endif;
  endfor;
  issue_pipe[0] := issued;

  -- Count credits and groups in flight
  if issuing then
    credits := credits - 1;
    outstanding := outstanding + 1;
  endif;
  if credit_return then
    credits := credits + 1;
  endif;
  if retiring then
    outstanding := outstanding - 1;
  endif;

  -- Step the scheduler, passing over marked pairs
  if issuing then
    if next_bank = BANKS - 1 then
      next_pair();
    else
      next_bank := next_bank + 1;
    endif;
  elsif skipping then
    next_pair();
  endif;

  -- Flush the window on a slip, groups in flight still land
  if slip = 1 then
    for age : age_t do
      if age >= 1 & age <= WINDOW then
        marked[age] := true;
      endif;
    endfor;
  endif;

  if boundary = 1 then
    boundary_step();
  endif;
end;

startstate "empty loop"
  for age : age_t do
    for bank : bank_t do
      mismatch[age][bank] := false;
    endfor;
    marked[age] := false;
  endfor;
  pass_active := false;
  undefine pass_age;
  undefine next_bank;
  credits := CREDITS;
  outstanding := 0;
  summary_taken := true;
  for stage : issue_stage_t do
    clear_group(issue_pipe[stage]);
  endfor;
  router_fill := 0;
  for index : router_index_t do
    clear_group(router_fifo[index]);
  endfor;
  clear_group(scatter);
  for bank : bank_t do
    for lane : lane_t do
      clear_write(out_writes[bank][lane]);
    endfor;
    clear_op(out_writeback[bank]);
    banks[bank].fill := 0;
    undefine banks[bank].fifo;
    for stage : store_stage_t do
      clear_op(banks[bank].pipe[stage]);
    endfor;
    banks[bank].room := true;
  endfor;
  for age : age_t do
    for bank : bank_t do
      slot_count[age][bank] := 0;
    endfor;
  endfor;
  out_retire := false;
end;

-- A boundary needs the previous summary, a slip never comes with a boundary
-- Arrivals reach bank 0 only, in a cycle without a write-back to it.
ruleset choice : choice_t; arrival : bit_t; boundary : bit_t; slip : bit_t do
  rule "clock"
    (choice = 0 | issue_allowed())
    & (arrival = 0 | !out_writeback[0].valid)
    & (boundary = 0 | summary_taken)
    & (slip = 0 | (boundary = 0 & slip_allowed()))
  ==>
    clock(choice, arrival, boundary, slip);
  end;
end;

invariant "store equals the true value with pending changes"
  forall age : age_t do
    forall bank : bank_t do
      mismatch[age][bank] = (pending_count(age, bank) % 2 = 1)
    endforall
  endforall;

invariant "slot count equals the queued and in-pipeline operations"
  counts_consistent();

liveness "every pass ends and the loop empties"
  !pass_active & summary_taken & loop_idle();
