// Window memory flip queue

`include "plm_assert.svh"

module plm_wm_flip_queue
  import plm_wm_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic         [               LANES-1:0] lane_valid_i,
    input  plm_wm_flip_t                            lane_flip_i  [LANES],
    output logic         [               LANES-1:0] lane_merged_o,
    output logic                                    head_valid_o,
    output plm_wm_flip_t                            head_o,
    input  logic                                    pop_i,
    output logic         [PLM_WM_QUEUE_COUNT_W-1:0] count_o
);

  localparam int unsigned Depth = PLM_WM_QUEUE_DEPTH;
  localparam int unsigned PtrW = PLM_WM_QUEUE_PTR_W;
  localparam int unsigned CountW = PLM_WM_QUEUE_COUNT_W;
  localparam int unsigned RankW = $clog2(LANES + 1);
  localparam int unsigned LaneW = LANES > 1 ? $clog2(LANES) : 1;

  plm_wm_flip_t entry_q[Depth];
  logic [Depth-1:0] valid_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;

  logic [Depth-1:0] popped;
  logic [Depth-1:0] open;
  logic [LANES-1:0][Depth-1:0] hit;
  logic [LANES-1:0][Depth-1:0] alloc;
  logic [LANES-1:0] fresh;
  logic [RankW-1:0] fresh_count;
  logic [Depth-1:0] taken;

  // Keep the entry being popped out of the merge, because its mask has
  // already gone to the read-modify-write.
  assign popped = pop_i ? (Depth'(1) << head_q) : '0;
  assign open   = valid_q & ~popped;

  // Match lanes against queued addresses
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int entry = 0; entry < Depth; entry++) begin
        hit[lane][entry] = lane_valid_i[lane] && open[entry] &&
            (entry_q[entry].addr == lane_flip_i[lane].addr);
      end
      lane_merged_o[lane] = |hit[lane];
      fresh[lane] = lane_valid_i[lane] && !lane_merged_o[lane];
    end
  end

  // Give unmatched lanes consecutive entries at the tail
  always_comb begin
    logic [RankW-1:0] running;
    logic [ PtrW-1:0] target;
    running = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      target = tail_q + PtrW'(running);
      for (int entry = 0; entry < Depth; entry++) begin
        alloc[lane][entry] = fresh[lane] && (target == PtrW'(entry));
      end
      running = running + RankW'(fresh[lane]);
    end
    fresh_count = running;
  end

  // Pick the one lane that feeds each entry
  logic [Depth-1:0] fed;
  logic [Depth-1:0][LaneW-1:0] feeder;

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      fed[entry] = 1'b0;
      feeder[entry] = '0;
      taken[entry] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (hit[lane][entry] || alloc[lane][entry]) begin
          fed[entry] = 1'b1;
          feeder[entry] = LaneW'(lane);
        end
        taken[entry] = taken[entry] | alloc[lane][entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      valid_q <= open | taken;
      head_q  <= head_q + PtrW'(pop_i);
      tail_q  <= tail_q + PtrW'(fresh_count);
      count_q <= count_q - CountW'(pop_i) + CountW'(fresh_count);
    end
  end

  // Merge into a queued entry or load a new one
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Depth; entry++) begin
      if (taken[entry]) begin
        entry_q[entry].slot <= lane_flip_i[feeder[entry]].slot;
        entry_q[entry].addr <= lane_flip_i[feeder[entry]].addr;
        entry_q[entry].mask <= lane_flip_i[feeder[entry]].mask;
      end else if (fed[entry]) begin
        entry_q[entry].mask <= entry_q[entry].mask ^ lane_flip_i[feeder[entry]].mask;
      end
    end
  end

  assign head_valid_o = valid_q[head_q];
  assign head_o = entry_q[head_q];
  assign count_o = count_q;

`ifndef SYNTHESIS
  // Queue invariants
  logic lanes_distinct;
  logic entries_distinct;
  logic alloc_free;
  logic [CountW:0] count_next;

  always_comb begin
    lanes_distinct = 1'b1;
    entries_distinct = 1'b1;
    alloc_free = ((valid_q & ~popped) & taken) == '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int other = lane + 1; other < LANES; other++) begin
        if (lane_valid_i[lane] && lane_valid_i[other] &&
            lane_flip_i[lane].addr == lane_flip_i[other].addr)
          lanes_distinct = 1'b0;
      end
    end
    for (int entry = 0; entry < Depth; entry++) begin
      for (int other = entry + 1; other < Depth; other++) begin
        if (valid_q[entry] && valid_q[other] && entry_q[entry].addr == entry_q[other].addr)
          entries_distinct = 1'b0;
      end
    end
  end

  assign count_next = (CountW + 1)'(count_q) - (CountW + 1)'(pop_i) + (CountW + 1)'(fresh_count);

  `PLM_ASSERT(PopNeedsHead, clk_i, rst_ni, pop_i |-> head_valid_o)
  `PLM_ASSERT(NoOverflow, clk_i, rst_ni, count_next <= (CountW + 1)'(Depth))
  `PLM_ASSERT(AllocFree, clk_i, rst_ni, alloc_free)
  `PLM_ASSERT(LanesDistinct, clk_i, rst_ni, lanes_distinct)
  `PLM_ASSERT(EntriesDistinct, clk_i, rst_ni, entries_distinct)
  `PLM_ASSERT(CountMatchesValid, clk_i, rst_ni, $countones(valid_q) == 32'(count_q))
`endif

  `PLM_ASSERT_INIT(DepthPowerOfTwo, (1 << PtrW) == Depth)

endmodule
