// Deframer netlist testbench

`timescale 1ns / 1ps

module plm_deframer_netlist_tb;

  localparam int Slots = 8;
  localparam int BlockBits = 36;
  localparam int HalfRows = 960;
  localparam int HalfBits = 240;
  localparam int Lanes = 4;
  localparam int RowBits = 480;
  localparam int WordBits = 512;
  localparam int MaxBlocks = 64;
  localparam int MaxBeats = 32768;
  localparam int MaxSteps = 32768;
  localparam int BeatBits = 548;
  localparam int InfoBits = 40;
  localparam int TailSteps = 8;
  localparam int ReadLatency = 3;
  localparam int ArrivalDelay = 6;
  localparam int WritesKept = 64;
  localparam int DrainCycles = 400;

  logic                            clk;
  logic                            rst_n;
  logic                            step;
  logic                            pace;
  logic [                     8:0] index;
  logic [                     2:0] head;
  logic [     Slots*BlockBits-1:0] blocks;
  logic                            summary_valid;
  logic                            draining_nonzero;
  logic                            departing_nonzero;
  logic [               Slots-1:0] settled;
  logic [               Lanes-1:0] read_request;
  logic [             Lanes*3-1:0] read_slot;
  logic [            Lanes*10-1:0] read_halfrow;
  logic [               Lanes-1:0] read_valid;
  logic [      Lanes*HalfBits-1:0] read_data;
  logic                            client_tvalid;
  logic [            WordBits-1:0] client_tdata;
  logic                            client_tuser;
  logic                            client_tlast;
  logic                            bad_block;

  plm_deframer dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .step_i             (step),
      .pace_i             (pace),
      .index_i            (index),
      .head_i             (head),
      .blocks_i           (blocks),
      .summary_valid_i    (summary_valid),
      .draining_nonzero_i (draining_nonzero),
      .departing_nonzero_i(departing_nonzero),
      .settled_i          (settled),
      .read_valid_o       (read_request),
      .read_slot_o        (read_slot),
      .read_halfrow_o     (read_halfrow),
      .read_valid_i       (read_valid),
      .read_data_i        (read_data),
      .client_tvalid_o    (client_tvalid),
      .client_tdata_o     (client_tdata),
      .client_tuser_o     (client_tuser),
      .client_tlast_o     (client_tlast),
      .bad_block_o        (bad_block)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Vectors of the model
  logic [HalfBits-1:0] halfrows   [MaxBlocks*HalfRows];
  logic [InfoBits-1:0] block_info [MaxBlocks];
  logic [BeatBits-1:0] beats      [MaxBeats];
  logic [        47:0] flagged    [MaxBlocks];
  logic [        31:0] sizes      [3];
  int                  block_total;
  int                  beat_total;
  int                  flagged_total;

  // Window memory of the receive core, unknown until arrival writes it
  logic [HalfBits-1:0] window     [Slots*HalfRows];

  // Arrival writes waiting for their edge
  int                  write_edge [WritesKept];
  int                  write_slot [WritesKept];
  int                  write_block[WritesKept];
  int                  write_row  [WritesKept];
  int                  write_head;
  int                  write_tail;

  // Read returns by edge, ReadLatency + 1 deep
  logic [   Lanes-1:0] return_valid[ReadLatency+1];
  logic [HalfBits-1:0] return_data [ReadLatency+1][Lanes];

  // Line words stepped so far and the edge of each
  int                  step_edge  [MaxSteps];
  int                  steps;
  int                  first_step [MaxBlocks];

  int                  random_state;
  int                  gap_percent;
  int                  summary_delay;
  int                  edge_number;
  int                  errors;
  int                  beats_seen;
  int                  pulses_seen;
  int                  latency;
  int                  stamp_base;
  int                  summary_edge;
  int                  summary_block;
  int                  table_block;
  int                  reads_seen;
  int                  shown;

  function automatic int draw(input int range);
    return $unsigned($random(random_state)) % range;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= shown) $display("MISMATCH edge %0d %s", edge_number, what);
  endtask

  function automatic logic info_marked(input int block);
    return block_info[block][25];
  endfunction

  function automatic int info_length(input int block);
    return int'(block_info[block][35:27]);
  endfunction

  function automatic logic info_pace(input int block);
    return block_info[block][36];
  endfunction

  function automatic logic info_flush(input int block);
    return block_info[block][39];
  endfunction

  // Slot of B(m), stepping one further at every block start after reset
  function automatic int slot_of(input int block);
    return (block + 1) % Slots;
  endfunction

  // Take B(m) into its slot as the receive control does, flushing the ring at a slip block
  task automatic take_block(input int block);
    logic [BlockBits-1:0] entry;
    if (info_flush(block)) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (blocks[slot*BlockBits+35]) blocks[slot*BlockBits+34] = 1'b1;
      end
    end
    entry = {1'b1, info_marked(block), block_info[block][26], block_info[block][24:9],
             8'(stamp_base + block), block_info[block][8:0]};
    blocks[slot_of(block)*BlockBits+:BlockBits] = entry;
    head = 3'(slot_of(block));
  endtask

  // Queue the rows that an aligned word completes
  task automatic queue_rows(input int block, input int word);
    for (int row = (word * WordBits) / RowBits - 1; row <= (word * WordBits) / RowBits + 1; row++) begin
      if (row >= 0 && row < RowBits && (row * RowBits + RowBits - 1) / WordBits == word) begin
        write_edge[write_tail % WritesKept] = edge_number + ArrivalDelay;
        write_slot[write_tail % WritesKept] = slot_of(block);
        write_block[write_tail % WritesKept] = block;
        write_row[write_tail % WritesKept] = row;
        write_tail++;
      end
    end
  endtask

  task automatic write_rows();
    while (write_head < write_tail && write_edge[write_head % WritesKept] <= edge_number) begin
      for (int half = 0; half < 2; half++) begin
        window[write_slot[write_head%WritesKept]*HalfRows+2*write_row[write_head%WritesKept]+half] =
            halfrows[write_block[write_head%WritesKept]*HalfRows+2*write_row[write_head%WritesKept]+half];
      end
      write_head++;
    end
  endtask

  // Check one client word against the next beat of the model
  task automatic check_word();
    logic [BeatBits-1:0] beat;
    int block;
    int release_step;
    int edge_after;
    if (beats_seen >= beat_total) begin
      fail($sformatf("client word %0d beyond the %0d of the model", beats_seen, beat_total));
      beats_seen++;
      return;
    end
    beat = beats[beats_seen];
    block = int'(beat[531:516]);
    release_step = int'(beat[547:532]);
    if (client_tdata !== beat[511:0]) begin
      fail($sformatf("B(%0d) word %0d: expected %h, seen %h", block,
                     beats_seen, beat[511:0], client_tdata));
    end
    if (client_tuser !== beat[512] || client_tlast !== beat[513]) begin
      fail($sformatf("B(%0d) word %0d: expected tuser %b tlast %b, seen %b %b", block, beats_seen,
                     beat[512], beat[513], client_tuser, client_tlast));
    end

    // Hold an unmarked block's words to one latency from their release step
    if (beat[514]) begin
      release_step += first_step[block];
      if (release_step >= steps) begin
        fail($sformatf("B(%0d) word %0d left before line word %0d was stepped", block,
                       beats_seen, release_step));
      end else begin
        edge_after = edge_number - step_edge[release_step];
        if (latency < 0) begin
          latency = edge_after;
          $display("netlist: client words leave %0d edges after their release step", latency);
        end else if (edge_after != latency) begin
          fail($sformatf("B(%0d) word %0d left %0d edges after its release step, expected %0d",
                         block, beats_seen, edge_after, latency));
        end
      end
    end

    // No word leaves before B(j+7) starts
    if (block + 7 >= block_total || first_step[block+7] < 0) begin
      fail($sformatf("B(%0d) word %0d left before B(%0d) started", block, beats_seen, block + 7));
    end
    beats_seen++;
  endtask

  // Match a bad-block event with the next flagged block of the model
  task automatic check_pulse();
    int block;
    int first;
    int words;
    if (pulses_seen >= flagged_total) begin
      fail($sformatf("bad-block event %0d beyond the %0d of the model", pulses_seen,
                     flagged_total));
      pulses_seen++;
      return;
    end
    block = int'(flagged[pulses_seen][15:0]);
    first = int'(flagged[pulses_seen][31:16]);
    words = int'(flagged[pulses_seen][47:32]);
    if (beats_seen < first || beats_seen > first + words) begin
      fail($sformatf("bad-block event of B(%0d) after %0d words, its words are %0d to %0d", block,
                     beats_seen, first, first + words - 1));
    end
    pulses_seen++;
  endtask

  // Sample the outputs that the next edge takes
  task automatic observe();
    logic [Lanes-1:0] requests;
    int slot;
    int halfrow;
    requests = read_request;
    if (^requests === 1'bx) begin
      fail($sformatf("unknown read request %b", requests));
      requests = '0;
    end
    return_valid[(edge_number+ReadLatency)%(ReadLatency+1)] = requests;
    for (int lane = 0; lane < Lanes; lane++) begin
      return_data[(edge_number+ReadLatency)%(ReadLatency+1)][lane] = 'x;
      if (requests[lane]) begin
        reads_seen++;
        if (^{read_slot[lane*3+:3], read_halfrow[lane*10+:10]} === 1'bx) begin
          fail($sformatf("lane %0d reads an unknown address", lane));
        end else begin
          slot = int'(read_slot[lane*3+:3]);
          halfrow = int'(read_halfrow[lane*10+:10]);
          if (halfrow >= HalfRows) fail($sformatf("lane %0d reads half-row %0d", lane, halfrow));
          else return_data[(edge_number+ReadLatency)%(ReadLatency+1)][lane] = window[slot*HalfRows+halfrow];
        end
      end
    end

    if (client_tvalid === 1'bx) fail("unknown tvalid");
    else if (client_tvalid) check_word();
    if (bad_block === 1'bx) fail("unknown bad-block event");
    else if (bad_block) check_pulse();
  endtask

  // Drive the read returns due at the next edge
  task automatic drive_returns();
    int entry;
    entry = edge_number % (ReadLatency + 1);
    read_valid = return_valid[entry];
    for (int lane = 0; lane < Lanes; lane++) begin
      read_data[lane*HalfBits+:HalfBits] = return_valid[entry][lane] ? return_data[entry][lane] : 'x;
    end
    return_valid[entry] = '0;
  endtask

  // Drive the summaries of the pass, random while not valid
  task automatic drive_summary();
    if (edge_number == summary_edge) begin
      summary_valid = 1'b1;
      draining_nonzero = block_info[summary_block][37];
      departing_nonzero = block_info[summary_block][38];
    end else begin
      summary_valid = 1'b0;
      draining_nonzero = 1'(draw(2));
      departing_nonzero = 1'(draw(2));
    end
  endtask

  // One cycle: inputs for the next edge, then the outputs it samples
  task automatic cycle(input logic word_step, input logic word_pace, input int block,
                       input int word);
    @(negedge clk);
    edge_number++;
    if (table_block >= 0) begin
      take_block(table_block);
      table_block = -1;
    end
    write_rows();
    drive_returns();
    drive_summary();
    step  = word_step;
    pace  = word_pace;
    index = word_step ? 9'(word) : 9'(draw(512));
    if (word_step || word_pace) begin
      step_edge[steps] = edge_number;
      steps++;
    end
    if (word_step) begin
      if (word == 0) begin
        first_step[block] = steps - 1;
        table_block = block;
      end
      if (word == 1) begin
        summary_edge  = edge_number + 1 + summary_delay;
        summary_block = block;
      end
      queue_rows(block, word);
    end
    #1;
    observe();
  endtask

  // Idle cycles of a gap on the line
  task automatic gap();
    if (draw(100) < gap_percent) begin
      repeat (1 + draw(4)) cycle(1'b0, 1'b0, 0, 0);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", random_state)) random_state = 1;
    if (!$value$plusargs("gap_percent=%d", gap_percent)) gap_percent = 3;
    if (!$value$plusargs("summary_delay=%d", summary_delay)) summary_delay = 6;
    if (!$value$plusargs("shown=%d", shown)) shown = 40;
    $readmemh("halfrows.hex", halfrows);
    $readmemh("blocks.hex", block_info);
    $readmemh("beats.hex", beats);
    $readmemh("flagged.hex", flagged);
    $readmemh("sizes.hex", sizes);
    block_total   = int'(sizes[0]);
    beat_total    = int'(sizes[1]);
    flagged_total = int'(sizes[2]);
    $display("netlist: %0d blocks, %0d client words, %0d flagged blocks, seed %0d, %0d %% gaps",
             block_total, beat_total, flagged_total, random_state, gap_percent);

    errors = 0;
    beats_seen = 0;
    pulses_seen = 0;
    reads_seen = 0;
    latency = -1;
    steps = 0;
    edge_number = 0;
    write_head = 0;
    write_tail = 0;
    summary_edge = -1;
    summary_block = 0;
    table_block = -1;
    stamp_base = draw(256);
    for (int block = 0; block < MaxBlocks; block++) first_step[block] = -1;
    for (int entry = 0; entry <= ReadLatency; entry++) return_valid[entry] = '0;

    rst_n = 1'b0;
    step = 1'b0;
    pace = 1'b0;
    index = '0;
    head = '0;
    blocks = '0;
    summary_valid = 1'b0;
    draining_nonzero = 1'b0;
    departing_nonzero = 1'b0;
    settled = '1;
    read_valid = '0;
    read_data = 'x;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    // Line words of every block, with the pace steps of a late slip and of the final loss
    for (int block = 0; block < block_total; block++) begin
      $display("netlist: B(%0d) starts at edge %0d, %0d words compared, %0d events, %0d errors",
               block, edge_number + 1, beats_seen, pulses_seen, errors);
      if (info_pace(block)) begin
        gap();
        cycle(1'b0, 1'b1, block, 0);
      end
      for (int word = 0; word < info_length(block); word++) begin
        gap();
        cycle(1'b1, 1'b0, block, word);
      end
    end
    $display("netlist: lock lost after B(%0d), %0d pace steps", block_total - 1, TailSteps);
    for (int word = 0; word < TailSteps; word++) begin
      gap();
      cycle(1'b0, 1'b1, 0, 0);
    end
    repeat (DrainCycles) cycle(1'b0, 1'b0, 0, 0);

    if (beats_seen != beat_total) fail($sformatf("%0d of %0d client words", beats_seen, beat_total));
    if (pulses_seen != flagged_total) begin
      fail($sformatf("%0d of %0d bad-block events", pulses_seen, flagged_total));
    end
    $display("netlist: %0d window reads, %0d line words", reads_seen, steps);
    $display("netlist: compared %0d words, %0d bad blocks, %0d mismatches", beats_seen,
             pulses_seen, errors);
    if (errors == 0 && beats_seen > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
