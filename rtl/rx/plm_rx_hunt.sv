// Receive hunt run tracker

`include "plm_assert.svh"

module plm_rx_hunt
  import plm_pkg::*;
  import plm_rx_framer_pkg::*;
#(
    parameter int unsigned FRAME_WORDS = PLM_WORDS
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            step_i,
    input  plm_rx_lane_t [PLM_RX_LANES-1:0] lanes_i,
    input  logic                            hunting_i,
    output logic         [PLM_RX_LANES-1:0] lock_lanes_o
);

  localparam int unsigned Depth = FRAME_WORDS;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned EntryW = $bits(plm_rx_run_t) * PLM_RX_LANES;
  localparam int unsigned RunMax = (1 << PLM_RX_RUN_W) - 1;

  typedef plm_rx_run_t [PLM_RX_LANES-1:0] run_entries_t;

  // Step the address one line word at a time
  logic [AddrW-1:0] read_addr_q;
  logic [AddrW-1:0] run_addr_q;
  logic [AddrW-1:0] write_addr_q;
  logic filled_q;
  logic read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
      run_addr_q <= '0;
      write_addr_q <= '0;
      filled_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else if (step_i) begin
      read_addr_q  <= (read_addr_q == AddrW'(Depth - 1)) ? '0 : read_addr_q + 1'b1;
      run_addr_q   <= read_addr_q;
      write_addr_q <= run_addr_q;
      read_valid_q <= filled_q;
      if (read_addr_q == AddrW'(Depth - 1)) filled_q <= 1'b1;
    end
  end

  // Keep one frame of lane results
  run_entries_t read_entries;
  run_entries_t write_entries;
  logic [EntryW-1:0] read_data;

  plm_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(EntryW)
  ) u_runs (
      .clk_i       (clk_i),
      .write_en_i  (step_i),
      .write_addr_i(write_addr_q),
      .write_data_i(EntryW'(write_entries)),
      .read_en_i   (step_i),
      .read_addr_i (read_addr_q),
      .read_data_o (read_data)
  );

  // Hold the read word across line gaps
  // The macro output is only defined in the cycle after a read, and the next step may come
  // several cycles later, so the word is kept in a register of its own.
  logic read_done_q;
  logic [EntryW-1:0] read_hold_q;
  logic [EntryW-1:0] read_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_done_q <= 1'b0;
    else read_done_q <= step_i;
  end

  always_ff @(posedge clk_i) begin
    if (read_done_q) read_hold_q <= read_data;
  end

  assign read_word = read_done_q ? read_data : read_hold_q;
  assign read_entries = run_entries_t'(read_word);

  // Extend each run by the same offset one frame later
  run_entries_t runs_d;
  run_entries_t runs_q;
  logic [PLM_RX_LANES-1:0] lock_lanes_d;
  logic [PLM_RX_LANES-1:0] lock_lanes_q;

  always_comb begin
    for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
      plm_rx_run_t stored;
      logic [PLM_RX_LANE_POS_W-1:0] position;
      logic candidate;
      logic chained;

      stored = read_entries[lane];
      position = PLM_RX_LANE_POS_W'(lanes_i[lane].offset - PLM_RX_OFS_W'(lane * PLM_RX_LANE_SPAN));
      candidate = lanes_i[lane].hit && lanes_i[lane].good;
      chained = read_valid_q && stored.valid && (stored.position == position) &&
          (lanes_i[lane].copy.frame_count == stored.frame_count + 16'd1);

      runs_d[lane].valid = candidate;
      runs_d[lane].position = position;
      runs_d[lane].frame_count = lanes_i[lane].copy.frame_count;
      if (!chained) runs_d[lane].run = PLM_RX_RUN_W'(1);
      else if (stored.run == PLM_RX_RUN_W'(RunMax)) runs_d[lane].run = stored.run;
      else runs_d[lane].run = stored.run + 1'b1;

      // Lock only on an agreed frame, and let the run go on past one that is not
      lock_lanes_d[lane] = candidate && chained && lanes_i[lane].agreed &&
          (stored.run >= PLM_RX_RUN_W'(PLM_RX_LOCK_FRAMES - 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      runs_q <= '0;
      lock_lanes_q <= '0;
    end else if (step_i) begin
      runs_q <= runs_d;
      lock_lanes_q <= lock_lanes_d;
    end
  end

  // Record nothing while locked, so a new hunt starts from scratch
  logic [PLM_RX_LANES-1:0] run_valid;

  always_comb begin
    write_entries = runs_q;
    for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
      run_valid[lane] = runs_q[lane].valid;
      write_entries[lane].valid = runs_q[lane].valid && hunting_i;
    end
  end

  assign lock_lanes_o = lock_lanes_q;

  `PLM_ASSERT(LockOnlyOnCandidate, clk_i, rst_ni, (lock_lanes_q & ~run_valid) == '0)
  `PLM_ASSERT(AddressInRange, clk_i, rst_ni, 32'(read_addr_q) < Depth)
  `PLM_ASSERT(ReadAfterFill, clk_i, rst_ni, read_valid_q |-> filled_q)

  // Keep a read of an entry apart from its write two steps later
  `PLM_ASSERT_INIT(DepthCoversPipeline, Depth > 2)

`ifndef SYNTHESIS
  // Chain runs again from a plain history of written entries
  // The history is a ring of the last 2 * Depth - 1 writes. At a step it holds the entries of
  // the results two to 2 * Depth steps back, so a lock needs a link to the result Depth back and
  // from there to the one 2 * Depth back.
  localparam int unsigned HistoryDepth = 2 * Depth - 1;
  localparam int unsigned HistoryW = $clog2(HistoryDepth + 1);

  typedef struct packed {
    logic                    valid;
    logic [PLM_RX_OFS_W-1:0] offset;
    logic [15:0]             frame_count;
  } ref_entry_t;

  typedef ref_entry_t [PLM_RX_LANES-1:0] ref_entries_t;

  ref_entries_t                    ref_new_q;
  ref_entries_t                    ref_written;
  ref_entries_t                    ref_history_q[HistoryDepth];
  logic         [    HistoryW-1:0] ref_head_q;
  logic         [    HistoryW-1:0] ref_pushes_q;
  logic         [PLM_RX_LANES-1:0] ref_lock;

  function automatic logic [HistoryW-1:0] ref_slot(logic [HistoryW-1:0] head, int unsigned back);
    return (32'(head) >= back) ? HistoryW'(32'(head) - back) :
        HistoryW'(32'(head) + HistoryDepth - back);
  endfunction

  function automatic logic ref_link(ref_entry_t later, ref_entry_t earlier);
    return later.valid && earlier.valid && later.offset == earlier.offset &&
        later.frame_count == earlier.frame_count + 16'd1;
  endfunction

  always_comb begin
    ref_entries_t one_frame_back;
    ref_entries_t two_frames_back;
    one_frame_back  = ref_history_q[ref_slot(ref_head_q, Depth-1)];
    two_frames_back = ref_history_q[ref_slot(ref_head_q, 2*Depth-1)];
    for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
      ref_entry_t result;
      result.valid = lanes_i[lane].hit && lanes_i[lane].good;
      result.offset = lanes_i[lane].offset;
      result.frame_count = lanes_i[lane].copy.frame_count;
      one_frame_back[lane].valid = one_frame_back[lane].valid && 32'(ref_pushes_q) >= Depth - 1;
      two_frames_back[lane].valid = two_frames_back[lane].valid &&
          32'(ref_pushes_q) >= 2 * Depth - 1;
      ref_lock[lane] = result.valid && lanes_i[lane].agreed && ref_link(
          result, one_frame_back[lane]) && ref_link(one_frame_back[lane], two_frames_back[lane]);
      ref_written[lane] = ref_new_q[lane];
      ref_written[lane].valid = ref_new_q[lane].valid && hunting_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_new_q    <= '0;
      ref_head_q   <= '0;
      ref_pushes_q <= '0;
    end else if (step_i) begin
      for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
        ref_new_q[lane].valid <= lanes_i[lane].hit && lanes_i[lane].good;
        ref_new_q[lane].offset <= lanes_i[lane].offset;
        ref_new_q[lane].frame_count <= lanes_i[lane].copy.frame_count;
      end
      ref_head_q <= (ref_head_q == HistoryW'(HistoryDepth - 1)) ? '0 : ref_head_q + 1'b1;
      if (ref_pushes_q != HistoryW'(HistoryDepth)) ref_pushes_q <= ref_pushes_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) ref_history_q[ref_head_q] <= ref_written;
  end

  `PLM_PROVE(LockOnThirdGoodFrame, clk_i, rst_ni, !step_i || lock_lanes_d == ref_lock)

  // Hold every register between steps, so a line gap cannot change a run
  logic                            past_step_q;
  logic         [       AddrW-1:0] past_read_addr_q;
  logic         [       AddrW-1:0] past_run_addr_q;
  logic         [       AddrW-1:0] past_write_addr_q;
  logic                            past_filled_q;
  logic                            past_read_valid_q;
  logic         [      EntryW-1:0] past_read_data_q;
  run_entries_t                    past_runs_q;
  logic         [PLM_RX_LANES-1:0] past_lock_lanes_q;

  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  always_ff @(posedge clk_i) begin
    past_step_q       <= step_i;
    past_read_addr_q  <= read_addr_q;
    past_run_addr_q   <= run_addr_q;
    past_write_addr_q <= write_addr_q;
    past_filled_q     <= filled_q;
    past_read_valid_q <= read_valid_q;
    past_read_data_q  <= read_word;
    past_runs_q       <= runs_q;
    past_lock_lanes_q <= lock_lanes_q;
  end

  `PLM_PROVE(
      HoldBetweenSteps, clk_i, rst_ni, !`PLM_RESET_HELD(reset_age_q, 1)
      || past_step_q || (read_addr_q == past_read_addr_q && run_addr_q == past_run_addr_q && write_addr_q == past_write_addr_q && filled_q == past_filled_q && read_valid_q == past_read_valid_q && read_word == past_read_data_q && runs_q == past_runs_q && lock_lanes_q == past_lock_lanes_q))
`endif

endmodule
