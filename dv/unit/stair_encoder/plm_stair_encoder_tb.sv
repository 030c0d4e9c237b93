// Staircase encoder testbench

`timescale 1ns / 1ps

module plm_stair_encoder_tb;
  import plm_pkg::*;

  localparam int unsigned RandomBits = 32;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned FlushRows = 8;

  logic clk;
  logic rst_n;
  plm_tx_row_t rows[PLM_TX_ROW_LANES];
  logic line_valid;
  logic [PLM_W-1:0] line_data;

  int unsigned frames;
  int unsigned code_mask;
  int unsigned flip_rate;
  int unsigned reset_frame;
  int unsigned reset_row;
  int unsigned start_delay;
  int unsigned dirty;
  int unsigned seed;

  int trace;
  longint unsigned cycle;
  longint unsigned words_seen;
  longint unsigned flips_sent;
  int unsigned errors;
  logic line_was_valid;

  plm_stair_encoder dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .row_i       (rows),
      .line_valid_o(line_valid),
      .line_data_o (line_data)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Build an idle lane, with junk in every field but valid when asked to
  function automatic plm_tx_row_t idle_lane();
    plm_tx_row_t lane;
    lane = '0;
    if (dirty != 0) begin
      for (int unsigned base = 0; base < PLM_N; base += RandomBits) begin
        lane.bits[base+:RandomBits] = $urandom();
      end
      lane.row = PLM_ROW_W'($urandom());
      lane.first = 1'($urandom());
      lane.flip = 1'($urandom());
      lane.flip_col = PLM_ROW_W'($urandom());
    end
    lane.valid = 1'b0;
    return lane;
  endfunction

  // Build one information row with random bits
  function automatic plm_tx_row_t random_row(int unsigned row, plm_code_e code);
    plm_tx_row_t lane;
    int unsigned info_bits;
    lane = '0;
    lane.valid = 1'b1;
    lane.first = row == 0;
    lane.row = PLM_ROW_W'(row);
    lane.code = code;
    for (int unsigned base = 0; base < PLM_N; base += RandomBits) begin
      lane.bits[base+:RandomBits] = $urandom();
    end
    info_bits = code == PLM_CODE_T3 ? PLM_INFO_T3 : PLM_INFO_T4;
    if (dirty == 0) begin
      for (int unsigned column = info_bits; column < PLM_N; column++) lane.bits[column] = 1'b0;
    end
    if (flip_rate != 0 && $urandom_range(flip_rate - 1) == 0) begin
      lane.flip = 1'b1;
      lane.flip_col = PLM_ROW_W'($urandom_range(PLM_N - 1));
      flips_sent++;
    end else if (dirty != 0) begin
      lane.flip_col = PLM_ROW_W'($urandom());
    end
    return lane;
  endfunction

  // Present one cycle of rows
  task automatic present(plm_tx_row_t lane0, plm_tx_row_t lane1);
    @(negedge clk);
    rows[0] = lane0;
    rows[1] = lane1;
  endtask

  task automatic present_idle(int unsigned count);
    for (int unsigned step = 0; step < count; step++) present(idle_lane(), idle_lane());
  endtask

  // Present one frame on the cadence, stopping early at the reset point
  task automatic present_frame(int unsigned frame, int unsigned stop_row, output logic stopped);
    plm_code_e   code;
    int unsigned row;
    code = plm_code_e'(code_mask[frame]);
    row = 0;
    stopped = 1'b0;
    while (row < PLM_N) begin
      if (row == stop_row) begin
        stopped = 1'b1;
        return;
      end
      if (row % PLM_CADENCE_ROWS == 0) begin
        present(random_row(row, code), random_row(row + 1, code));
        row += 2;
      end else begin
        present(random_row(row, code), idle_lane());
        row += 1;
      end
    end
  endtask

  // Hold the encoder in reset
  task automatic apply_reset();
    @(negedge clk);
    rst_n   = 1'b0;
    rows[0] = idle_lane();
    rows[1] = idle_lane();
    repeat (ResetCycles) @(negedge clk);
    rst_n   = 1'b1;
    rows[0] = idle_lane();
    rows[1] = idle_lane();
  endtask

  // Record inputs and outputs at every edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      $fwrite(trace, "R %0d\n", cycle);
      line_was_valid = 1'b0;
    end else begin
      for (int unsigned lane = 0; lane < PLM_TX_ROW_LANES; lane++) begin
        if (rows[lane].valid) begin
          $fwrite(trace, "L %0d %0d %0d %0d %0d %0d %0d %h\n", cycle, lane, rows[lane].row,
                  rows[lane].first, rows[lane].code, rows[lane].flip, rows[lane].flip_col,
                  rows[lane].bits);
        end
      end
      if (line_valid) begin
        $fwrite(trace, "W %0d %h\n", cycle, line_data);
        words_seen++;
      end else begin
        $fwrite(trace, "I %0d\n", cycle);
        if (line_was_valid) begin
          $display("ERROR: line valid dropped at cycle %0d", cycle);
          errors++;
        end
      end
      line_was_valid = line_valid;
    end
  end

  initial begin
    logic stopped;
    frames = 6;
    code_mask = 'h2C;
    flip_rate = 0;
    reset_frame = '1;
    reset_row = 0;
    start_delay = 12;
    dirty = 0;
    seed = 1;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("code_mask=%h", code_mask));
    void'($value$plusargs("flip_rate=%d", flip_rate));
    void'($value$plusargs("reset_frame=%d", reset_frame));
    void'($value$plusargs("reset_row=%d", reset_row));
    void'($value$plusargs("start_delay=%d", start_delay));
    void'($value$plusargs("dirty=%d", dirty));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    trace = $fopen("trace.txt", "w");
    if (trace == 0) begin
      $display("TEST FAILED: cannot open trace.txt");
      $finish;
    end
    $display("stair encoder: %0d frames, code mask %h, flip rate %0d, dirty %0d, seed %0d", frames,
             code_mask, flip_rate, dirty, seed);

    // Start from reset
    cycle = 0;
    errors = 0;
    words_seen = 0;
    flips_sent = 0;
    line_was_valid = 1'b0;
    rst_n = 1'b0;
    rows[0] = idle_lane();
    rows[1] = idle_lane();
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    present_idle(start_delay);

    // Run the frames, with one reset in mid-stream if asked
    for (int unsigned frame = 0; frame < frames; frame++) begin
      $display("frame %0d code T%0d at cycle %0d", frame, code_mask[frame] ? 4 : 3, cycle);
      present_frame(frame, frame == reset_frame ? reset_row : PLM_N, stopped);
      if (stopped) begin
        $display("reset at row %0d of frame %0d", reset_row, frame);
        apply_reset();
        present_idle(start_delay);
      end
    end

    // Keep the line running until the last full frame has left
    present_frame(frames, FlushRows, stopped);
    @(negedge clk);
    $fclose(trace);

    $display("%0d line words, %0d flips, %0d errors", words_seen, flips_sent, errors);
    if (errors == 0 && words_seen != 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
