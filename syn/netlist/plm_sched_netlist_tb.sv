// Pass scheduler netlist testbench

`timescale 1ns / 1ps

module plm_sched_netlist_tb;

  localparam int Slots = 8;
  localparam int WindowPairs = 5;
  localparam int Groups = 60;
  localparam int Credits = 24;
  localparam int IssueLimit = 425;
  localparam int DecodeLatency = 14;
  localparam int MaxOrder = WindowPairs * Groups;
  localparam int PipeLength = 32;
  localparam int History = 4;

  logic       clk;
  logic       rst_n;
  logic       boundary;
  logic [2:0] forming_pair;
  logic [2:0] passes;
  logic [7:0] pair_marked;
  logic [4:0] credit_return;
  logic [4:0] retire;
  logic [4:0] router_backlog;
  logic       router_cut;
  logic [4:0] dropped;
  logic       summary_taken;
  logic       issue;
  logic [2:0] issue_slot;
  logic [5:0] issue_group;
  logic       loop_empty;
  logic       summary_clear;
  logic [7:0] skipped_inc;
  logic       late_pass;
  logic       pass_busy;

  plm_sched dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .boundary_i      (boundary),
      .forming_pair_i  (forming_pair),
      .passes_i        (passes),
      .pair_marked_i   (pair_marked),
      .credit_return_i (credit_return),
      .retire_i        (retire),
      .router_backlog_i(router_backlog),
      .router_cut_i    (router_cut),
      .dropped_i       (dropped),
      .summary_taken_i (summary_taken),
      .issue_o         (issue),
      .issue_slot_o    (issue_slot),
      .issue_group_o   (issue_group),
      .loop_empty_o    (loop_empty),
      .summary_clear_o (summary_clear),
      .skipped_inc_o   (skipped_inc),
      .late_pass_o     (late_pass),
      .pass_busy_o     (pass_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int random_state;
  int periods;
  int cycle;
  int errors;
  int checks;

  function automatic int draw(input int range);
    return $unsigned($random(random_state)) % range;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 40) $display("MISMATCH cycle %0d %s", cycle, what);
  endtask

  // Router model, with the decoders in front of it
  int pipe_tag     [PipeLength];
  int fifo_count;
  int fifo_tag     [Credits + 1];
  int fifo_extra   [Credits + 1];
  int stage_tag    [2];
  int stage_extra  [2];
  int stage_first;
  int out_count;
  int backlog_next;
  int cut_pass;
  int cut_plan;
  int cut_active;
  int hold_until;
  int hold_percent;
  int burst_count;
  int burst_start  [3];
  int burst_length [3];
  int extra_percent;
  int extra_most;

  // Reference totals since the last reset
  int issued_total;
  int retired_total;
  int returned_total;
  int retired_before;
  int returned_before;
  int issued_history [History];
  int last_slot;

  // Current pass, opened at its boundary
  int pass_id;
  int pass_open;
  int pass_start;
  int pass_forming;
  int order_slot     [MaxOrder];
  int order_group    [MaxOrder];
  int order_length;
  int order_next;
  int pass_late;
  int pass_dropped;
  int pass_skipped;
  int summary_first;
  int clear_seen;
  int cut_first;
  int deadline_now_ok;
  int deadline_older_ok;
  int backlog_before;
  int pass_done_since;

  // Plan of the next boundary and its inputs
  int next_boundary;
  int change_ring_cycle;
  int change_pass_cycle;
  int plan_passes;
  int plan_forming;
  logic [7:0] plan_marked;
  int summary_delay;
  int summary_pending;

  // Statistics
  int passes_checked;
  int late_passes;
  int cut_passes;
  int short_passes;
  int skipped_groups;
  int credit_waits;
  int issues;

  // Cycles printed one a line, for a look at a mismatch
  int trace_from;
  int trace_to;

  // Clear the router and the reference, as a reset of the whole loop does
  task automatic clear_state();
    for (int index = 0; index < PipeLength; index++) pipe_tag[index] = -1;
    fifo_count = 0;
    for (int stage = 0; stage < 2; stage++) begin
      stage_tag[stage]   = -1;
      stage_extra[stage] = 0;
    end
    stage_first = 0;
    out_count = 0;
    backlog_next = 0;
    cut_active = 0;
    cut_pass = -1;
    cut_plan = -1;
    hold_until = -1;
    hold_percent = 0;
    burst_count = 0;
    extra_percent = 0;
    extra_most = 1;
    issued_total = 0;
    retired_total = 0;
    returned_total = 0;
    retired_before = 0;
    returned_before = 0;
    for (int index = 0; index < History; index++) issued_history[index] = 0;
    last_slot = -1;
    pass_open = 0;
    pass_start = -1000;
    order_length = 0;
    order_next = 0;
    pass_late = 0;
    summary_first = -1;
    clear_seen = 0;
    cut_first = -1;
    deadline_now_ok = 1;
    deadline_older_ok = 1;
    backlog_before = 0;
    pass_done_since = -1;
    summary_pending = 0;
  endtask

  // Draw the router behaviour of one pass
  // A hold burst that runs across the boundary is kept, so that a late pass waits for it.
  task automatic plan_router(input int start);
    int mode;
    for (int index = 0; index < burst_count; index++) begin
      if (start >= burst_start[index] && start < burst_start[index] + burst_length[index] &&
          hold_until < burst_start[index] + burst_length[index] - 1) begin
        hold_until = burst_start[index] + burst_length[index] - 1;
      end
    end
    mode = draw(100);
    hold_percent = 0;
    burst_count = 0;
    extra_percent = 5;
    extra_most = 2;
    cut_plan = -1;
    if (mode < 35) begin
      extra_percent = 0;
    end else if (mode < 55) begin
      hold_percent = 15;
      extra_percent = 20;
      extra_most = 4;
    end else if (mode < 70) begin
      burst_count = 2 + draw(2);
      for (int index = 0; index < burst_count; index++) begin
        burst_start[index]  = start + 5 + draw(380);
        burst_length[index] = 12 + draw(30);
      end
    end else if (mode < 80) begin
      cut_plan = start + 20 + draw(380);
    end else if (mode < 92) begin
      burst_count = 1;
      burst_start[0] = start + 395 + draw(30);
      burst_length[0] = 70 + draw(40);
    end else begin
      extra_percent = 100;
      extra_most = 6;
    end
  endtask

  function automatic int holding(input int at);
    if (at <= hold_until) return 1;
    for (int index = 0; index < burst_count; index++) begin
      if (at >= burst_start[index] && at < burst_start[index] + burst_length[index]) return 1;
    end
    return hold_percent != 0 && draw(100) < hold_percent;
  endfunction

  function automatic int draw_extra();
    if (extra_percent != 0 && draw(100) < extra_percent) return 1 + draw(extra_most);
    return 0;
  endfunction

  // Levels of this cycle, in which a group being read is already in flight
  function automatic int expected_empty();
    return issued_total + int'(issue === 1'b1) == retired_total;
  endfunction

  // The draining pair, the departing pair and the pair after them hold back the summaries
  function automatic int expected_clear();
    int step;
    int slot;
    if (expected_empty()) return 1;
    slot = issue === 1'b1 ? int'(issue_slot) : last_slot;
    step = (slot - pass_forming + Slots) % Slots;
    return step < 1 || step > 3;
  endfunction

  // List the groups of a pass, newest pairs from the oldest of them, marked pairs passed over
  task automatic open_pass();
    int slot;
    order_length = 0;
    for (int age = int'(passes); age >= 1; age--) begin
      slot = (int'(forming_pair) - age + Slots) % Slots;
      if (!pair_marked[slot]) begin
        for (int group = 0; group < Groups; group++) begin
          order_slot[order_length]  = slot;
          order_group[order_length] = group;
          order_length++;
        end
      end
    end
    pass_id++;
    pass_open = 1;
    pass_start = cycle;
    pass_forming = int'(forming_pair);
    pass_late = issued_total - retired_total - int'(retire) > 0;
    order_next = 0;
    pass_dropped = 0;
    pass_skipped = 0;
    summary_first = -1;
    clear_seen = 0;
    cut_first = -1;
    deadline_now_ok = 1;
    deadline_older_ok = 1;
    pass_done_since = -1;
    if (pass_late) late_passes++;
  endtask

  // Compare the skipped groups of a pass with those it did not apply
  task automatic close_pass();
    int expected;
    if (!pass_open) return;
    expected = order_length - order_next + pass_dropped;
    passes_checked++;
    skipped_groups += pass_skipped;
    if (expected != 0) short_passes++;
    if (pass_skipped != expected) begin
      fail($sformatf("pass from cycle %0d: skipped %0d groups, expected %0d (%0d of %0d issued, %0d dropped)",
                     pass_start, pass_skipped, expected, order_next, order_length, pass_dropped));
    end
    pass_open = 0;
  endtask

  // Drive the pass inputs and the router outputs of this cycle
  task automatic drive_cycle();
    int arrival;
    int arrival_tag;
    int hold;
    int cut_now;
    int popped;
    int retired_now;
    int credited;
    int dropped_now;

    // Start of a period, inputs change up to six cycles ahead as at a block start
    boundary = cycle == next_boundary;
    if (cycle == change_ring_cycle) begin
      forming_pair = 3'(plan_forming);
      pair_marked  = plan_marked;
    end
    if (cycle == change_pass_cycle) passes = 3'(plan_passes);

    // Hold the router across a boundary that finds groups in flight, so that no group retires
    // in the boundary cycle and the next pass plainly waits for the rest. The specification
    // leaves open whether a pass is late when the last group retires in the boundary cycle and
    // the first read waits for the summaries only.
    retired_now = out_count;
    if (cycle == next_boundary - 1 && issued_total - retired_total - retired_now > 0 &&
        hold_until < cycle + 9) begin
      hold_until = cycle + 9;
    end

    // Summary taken from the cycle after a boundary until the store has the summaries
    if (cycle == pass_start + 1) summary_taken = 1'b0;
    if (summary_pending && cycle >= pass_start + summary_delay && clear_seen) begin
      summary_taken = 1'b1;
      summary_pending = 0;
    end

    // Group leaving the decoders
    arrival_tag = pipe_tag[cycle%PipeLength];
    pipe_tag[cycle%PipeLength] = -1;
    arrival = arrival_tag >= 0;
    hold = holding(cycle);
    cut_now = cut_plan >= 0 && cycle >= cut_plan && !cut_active && !boundary && stage_first &&
        stage_tag[1] == pass_id;
    popped = 0;
    credited = 0;
    dropped_now = 0;
    out_count = 0;

    if (cut_now) begin
      // Drop every group held and the one arriving, and refuse the rest of the pass
      dropped_now = fifo_count + (stage_tag[0] >= 0) + (stage_tag[1] >= 0) + arrival;
      credited = fifo_count + arrival;
      fifo_count = 0;
      stage_tag[0] = -1;
      stage_tag[1] = -1;
      stage_first = 0;
      cut_active = 1;
      cut_pass = pass_id;
      cut_plan = -1;
      cut_passes++;
      arrival = 0;
    end else begin
      if (arrival && cut_active && arrival_tag == cut_pass) begin
        dropped_now = 1;
        credited = 1;
        arrival = 0;
      end

      // Scatter, then stage B, then a pop into stage B, unless the router holds
      if (!hold) begin
        stage_first = 0;
        if (stage_tag[1] >= 0) begin
          if (stage_extra[1] > 0) begin
            stage_extra[1]--;
          end else begin
            out_count = 1;
            stage_tag[1] = -1;
          end
        end
        if (stage_tag[1] < 0 && stage_tag[0] >= 0) begin
          stage_tag[1] = stage_tag[0];
          stage_extra[1] = stage_extra[0];
          stage_tag[0] = -1;
          stage_first = 1;
        end
        if (stage_tag[0] < 0 && fifo_count > 0) begin
          stage_tag[0] = fifo_tag[0];
          stage_extra[0] = fifo_extra[0];
          for (int index = 1; index < fifo_count; index++) begin
            fifo_tag[index-1]   = fifo_tag[index];
            fifo_extra[index-1] = fifo_extra[index];
          end
          fifo_count--;
          popped = 1;
        end
      end
    end
    if (arrival) begin
      if (fifo_count >= Credits) begin
        fail("router input FIFO overflow, a group was issued without a credit");
      end else begin
        fifo_tag[fifo_count]   = arrival_tag;
        fifo_extra[fifo_count] = draw_extra();
        fifo_count++;
      end
    end

    credit_return  = 5'(credited + popped);
    retire         = 5'(retired_now + dropped_now);
    dropped        = 5'(dropped_now);
    router_backlog = 5'(backlog_next);
    router_cut     = 1'(cut_active && !cut_now);
    backlog_next   = fifo_count + (stage_tag[0] >= 0) + (stage_tag[1] >= 0);
    if (boundary) cut_active = 0;
  endtask

  // Check one cycle against the reference, then account for it
  task automatic check_cycle();
    int relative;
    int may;
    int must;
    int first_of_pair;
    int credit_may;
    int credit_must;
    int ended;
    int running;
    int deadline_may;
    int deadline_must;
    int empty_now;
    int clear_now;

    checks++;
    if (cycle >= trace_from && cycle <= trace_to) begin
      $display("trace %0d r%0d bnd %b issue %b %0d/%0d empty %b clear %b busy %b late %b skip %0d | credit %0d retire %0d drop %0d backlog %0d cut %b taken %b | issued %0d retired %0d",
               cycle, cycle - pass_start, boundary, issue, issue_slot, issue_group, loop_empty,
               summary_clear, pass_busy, late_pass, skipped_inc, credit_return, retire, dropped,
               router_backlog, router_cut, summary_taken, issued_total, retired_total);
    end
    if (^{issue, loop_empty, summary_clear, skipped_inc, late_pass, pass_busy} === 1'bx ||
        (issue && ^{issue_slot, issue_group} === 1'bx)) begin
      fail("unknown output");
    end

    // Loop and summary levels
    empty_now = expected_empty();
    clear_now = expected_clear();
    if (loop_empty !== 1'(empty_now)) begin
      fail($sformatf("loop_empty_o %b, expected %0d (%0d issued, %0d retired)", loop_empty,
                     empty_now, issued_total + int'(issue === 1'b1), retired_total));
    end
    if (pass_open && cycle >= pass_start + 2 && cycle < change_ring_cycle &&
        summary_clear !== 1'(clear_now)) begin
      fail($sformatf("summary_clear_o %b, expected %0d (pair in flight %0d, forming %0d)",
                     summary_clear, clear_now, issue === 1'b1 ? int'(issue_slot) : last_slot,
                     pass_forming));
    end

    // Busy while groups are in flight or left to issue, idle once the pass has ended
    deadline_may = deadline_now_ok || deadline_older_ok;
    deadline_must = deadline_now_ok && deadline_older_ok;
    ended = !pass_open || order_next >= order_length || !deadline_may || cut_first >= 0;
    running = pass_open && order_next > 0 && order_next < order_length && deadline_must &&
        cut_first < 0;
    if (issued_history[(cycle-2+History)%History] > retired_total && pass_busy !== 1'b1) begin
      fail("pass_busy_o low with groups in flight");
    end
    if (running && pass_busy !== 1'b1) fail("pass_busy_o low with groups left to issue");
    if (ended && empty_now && (!pass_open || summary_first >= 0)) begin
      if (pass_done_since < 0) pass_done_since = cycle;
    end else begin
      pass_done_since = -1;
    end
    if (pass_done_since >= 0 && cycle >= pass_done_since + 3 && pass_busy !== 1'b0)
      fail("pass_busy_o high after the pass ended");

    // Skipped groups count for the pass that a boundary ends
    if (boundary) begin
      pass_skipped += int'(skipped_inc);
      close_pass();
      open_pass();
    end else if (pass_open) begin
      pass_skipped += int'(skipped_inc);
    end else if (skipped_inc != 0) begin
      fail($sformatf("skipped_inc_o %0d outside a pass", skipped_inc));
    end

    // Issue window: may issue by the rules, must issue by the documented timing
    // The decision for cycle c is taken in cycle c - 1 against the backlog port of that cycle or
    // of the cycle before, which the documents leave open, so either one allows an issue and
    // both, with the backlog of cycle c itself, require it.
    relative = cycle - pass_start;
    may = 0;
    must = 0;
    if (pass_open && relative > 0 && order_next < order_length) begin
      first_of_pair = order_group[order_next] == 0;
      credit_may = issued_total + 1 - returned_total - int'(credit_return) <= Credits;
      credit_must = issued_total + 1 - returned_before <= Credits;
      may = credit_may && deadline_may && (cut_first < 0 || cut_first > cycle - 2) &&
          (!first_of_pair || issued_total == retired_total) &&
          (order_next > 0 || (summary_first >= 0 && summary_first <= cycle - 1));
      must = relative >= 2 && credit_must && deadline_must &&
          relative + int'(router_backlog) <= IssueLimit && cut_first < 0 && !router_cut &&
          (!first_of_pair || issued_total == retired_before) &&
          (order_next > 0 || (summary_first >= 0 && summary_first <= cycle - 2));
      if (!credit_must && deadline_must && cut_first < 0) credit_waits++;
    end
    if (issue === 1'b1) begin
      issues++;
      if (!pass_open || order_next >= order_length) begin
        fail($sformatf("issue of pair %0d group %0d outside a pass", issue_slot, issue_group));
      end else begin
        if (int'(issue_slot) != order_slot[order_next] ||
            int'(issue_group) != order_group[order_next]) begin
          fail($sformatf("issue of pair %0d group %0d, expected pair %0d group %0d", issue_slot,
                         issue_group, order_slot[order_next], order_group[order_next]));
        end
        if (!may) begin
          fail($sformatf("issue of pair %0d group %0d at pass cycle %0d breaks a rule (%0d issued, %0d retired, %0d credits back, backlog %0d, summary at %0d, cut at %0d)",
                         issue_slot, issue_group, relative, issued_total, retired_total,
                         returned_total + int'(credit_return), router_backlog, summary_first,
                         cut_first));
        end
        if (late_pass !== 1'(order_next == 0 && pass_late)) begin
          fail($sformatf("late_pass_o %b with read %0d of a pass, expected %0d", late_pass,
                         order_next, order_next == 0 && pass_late));
        end
        order_next++;
      end
      last_slot = int'(issue_slot);
      pipe_tag[(cycle+DecodeLatency)%PipeLength] = pass_id;
    end else begin
      if (must) begin
        fail($sformatf("no issue of pair %0d group %0d at pass cycle %0d (%0d issued, %0d retired, %0d credits back, backlog %0d, summary at %0d)",
                       order_slot[order_next], order_group[order_next], relative, issued_total,
                       retired_total, returned_total, router_backlog, summary_first));
      end
      if (late_pass !== 1'b0) fail("late_pass_o without a read");
    end

    // Account for this cycle
    retired_before = retired_total;
    returned_before = returned_total;
    issued_total += int'(issue === 1'b1);
    retired_total += int'(retire);
    returned_total += int'(credit_return);
    issued_history[cycle%History] = issued_total;
    if (pass_open) begin
      pass_dropped += int'(dropped);
      if (relative >= 1 && summary_taken && summary_first < 0) summary_first = cycle;
      if (relative >= 1 && router_cut && cut_first < 0) cut_first = cycle;
      if (relative + int'(router_backlog) > IssueLimit) deadline_now_ok = 0;
      if (relative + backlog_before > IssueLimit) deadline_older_ok = 0;
      if (relative >= 1 && clear_now) clear_seen = 1;
    end
    backlog_before = int'(router_backlog);
  endtask

  // Plan the next boundary and its inputs
  task automatic plan_period(input int from);
    int choice;
    int ahead;
    choice = draw(100);
    if (choice < 15) next_boundary = from + 449;
    else if (choice < 75) next_boundary = from + 450;
    else next_boundary = from + 451 + draw(250);
    ahead = draw(7);
    change_ring_cycle = next_boundary - ahead;
    change_pass_cycle = next_boundary - draw(ahead + 1);
    plan_forming = (int'(forming_pair) + 1) % Slots;
    plan_passes = draw(100) < 55 ? WindowPairs : draw(WindowPairs);
    for (int slot = 0; slot < Slots; slot++) plan_marked[slot] = draw(100) < 12;
  endtask

  // Give a pass that will be late a pair to read, so that its first read shows the flag
  task automatic keep_late_pass_reading();
    if (issued_total == retired_total) return;
    if (plan_passes == 0) plan_passes = 1 + draw(WindowPairs);
    plan_marked[(plan_forming-1+Slots)%Slots] = 1'b0;
  endtask

  task automatic run_cycle();
    @(negedge clk);
    if (cycle == change_ring_cycle) keep_late_pass_reading();
    drive_cycle();
    #1;
    check_cycle();
    if (boundary) begin
      summary_pending = 1;
      summary_delay = pass_late ? 2 + draw(4) : 2 + draw(9);
      plan_router(cycle);
      plan_period(cycle);
    end
    cycle++;
  endtask

  // Reset the loop in mid-pass and start again with a new boundary
  // The pass cut off by the reset is not compared, because its skipped groups are never counted.
  task automatic reset_loop();
    @(negedge clk);
    rst_n = 1'b0;
    boundary = 1'b0;
    credit_return = '0;
    retire = '0;
    router_backlog = '0;
    router_cut = 1'b0;
    dropped = '0;
    summary_taken = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_state();
    $display("netlist: reset at cycle %0d", cycle);
    next_boundary = cycle + 20 + draw(20);
    change_ring_cycle = next_boundary - 5;
    change_pass_cycle = next_boundary - 5;
    plan_forming = draw(Slots);
    plan_passes = WindowPairs;
    plan_marked = '0;
  endtask

  initial begin
    int target;
    if (!$value$plusargs("seed=%d", random_state)) random_state = 1;
    if (!$value$plusargs("periods=%d", periods)) periods = 40;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    errors = 0;
    checks = 0;
    cycle = 0;
    pass_id = 0;
    passes_checked = 0;
    late_passes = 0;
    cut_passes = 0;
    short_passes = 0;
    skipped_groups = 0;
    credit_waits = 0;
    issues = 0;
    clear_state();
    boundary = 1'b0;
    forming_pair = 3'd0;
    passes = 3'd0;
    pair_marked = '0;
    credit_return = '0;
    retire = '0;
    router_backlog = '0;
    router_cut = 1'b0;
    dropped = '0;
    summary_taken = 1'b1;
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    $display("netlist: plm_sched, %0d periods, seed %0d", periods, random_state);
    next_boundary = 30;
    change_ring_cycle = 25;
    change_pass_cycle = 25;
    plan_forming = draw(Slots);
    plan_passes = WindowPairs;
    plan_marked = '0;

    for (int period = 0; period < periods; period++) begin
      target = next_boundary;
      while (cycle <= target) run_cycle();
      if (period == periods / 2) begin
        repeat (100 + draw(250)) run_cycle();
        reset_loop();
      end
      if (period % 5 == 4) begin
        $display("netlist: period %0d at cycle %0d, %0d issues, %0d late passes, %0d cut, %0d skipped groups, %0d errors",
                 period + 1, cycle, issues, late_passes, cut_passes, skipped_groups, errors);
      end
    end

    // Let the last pass finish without another boundary
    next_boundary = -1;
    change_ring_cycle = -1;
    change_pass_cycle = -1;
    repeat (700) run_cycle();
    close_pass();
    $display("netlist: %0d passes, %0d issues, %0d late passes, %0d cut passes, %0d passes with skipped groups, %0d skipped groups, %0d cycles waiting for a credit",
             passes_checked, issues, late_passes, cut_passes, short_passes, skipped_groups,
             credit_waits);
    $display("netlist: compared %0d cycles, %0d mismatches", checks, errors);
    if (late_passes == 0 || cut_passes == 0)
      $display("netlist: the run needs a late pass and a cut pass, take more periods or another seed");
    if (errors == 0 && issues > 0 && late_passes > 0 && cut_passes > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
