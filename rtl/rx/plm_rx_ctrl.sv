// Receive block period control

`include "plm_assert.svh"

module plm_rx_ctrl
  import plm_pkg::*;
  import plm_rx_core_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  plm_rx_info_t                        info_i,
    input  logic                                locked_i,
    input  logic                                switch_seen_i,
    input  logic                                lock_change_i,
    input  logic                                slip_i,
    input  logic                                disagree_i,
    input  logic                                bad_block_i,
    output logic          [  PLM_RX_SLOT_W-1:0] head_o,
    output plm_rx_block_t [PLM_BLOCK_SLOTS-1:0] blocks_o,
    output logic          [  PLM_RX_PAIR_W-1:0] forming_pair_o,
    output plm_rx_pair_t  [ PLM_PAIR_SLOTS-1:0] pairs_o,
    output plm_rx_stat_t                        stat_o
);

  typedef logic [PLM_RX_SLOT_W-1:0] slot_t;
  typedef logic [PLM_RX_PAIR_W-1:0] pair_t;

  localparam pair_t LastPair = pair_t'(PLM_PAIR_SLOTS - 1);
  localparam pair_t DrainingAge = pair_t'(PLM_PAIR_SLOTS - 1);

  logic start;
  logic loss;

  assign start = info_i.valid;
  assign loss  = lock_change_i && !locked_i;

  // Advance the block and pair rings at every boundary
  slot_t head_q;
  slot_t head_d;
  pair_t forming_q;
  pair_t forming_d;
  logic [PLM_RX_STAMP_W-1:0] sequence_q;
  plm_rx_block_t [PLM_BLOCK_SLOTS-1:0] blocks_q;
  plm_rx_block_t [PLM_BLOCK_SLOTS-1:0] blocks_d;
  plm_rx_pair_t [PLM_PAIR_SLOTS-1:0] pairs_q;
  plm_rx_pair_t [PLM_PAIR_SLOTS-1:0] pairs_d;

  assign head_d = start ? head_q + 1'b1 : head_q;
  assign forming_d = !start ? forming_q : (forming_q == LastPair) ? '0 : forming_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      forming_q <= '0;
      sequence_q <= '0;
    end else begin
      head_q <= head_d;
      forming_q <= forming_d;
      if (start) sequence_q <= sequence_q + 1'b1;
    end
  end

  // Flush the window at the block start after a slip or a loss of lock
  // The marks wait for that start, so the pass then running and the verdict
  // of the block being delivered see the window as it was.
  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_q <= 1'b0;
    else if (start) flush_q <= 1'b0;
    else if (slip_i || loss) flush_q <= 1'b1;
  end

  // Record the arriving block
  always_comb begin
    blocks_d = blocks_q;
    if (start) begin
      for (int slot = 0; slot < PLM_BLOCK_SLOTS; slot++) begin
        if (flush_q && blocks_q[slot].valid) blocks_d[slot].marked = 1'b1;
      end
      blocks_d[head_q+1'b1].valid = 1'b1;
      blocks_d[head_q+1'b1].marked = info_i.marked;
      blocks_d[head_q+1'b1].code = info_i.code;
      blocks_d[head_q+1'b1].frame_count = info_i.frame_count;
      blocks_d[head_q+1'b1].stamp = sequence_q;
      blocks_d[head_q+1'b1].bit_offset = info_i.bit_offset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) blocks_q <= '0;
    else blocks_q <= blocks_d;
  end

  // Map every pair slot to its two blocks
  // The older block of the draining pair has left the block ring, and its slot holds the
  // arriving block, so that pair is reported invalid and skipped.
  function automatic plm_rx_pair_t [PLM_PAIR_SLOTS-1:0] pair_table(
      input pair_t forming, input slot_t head, input plm_rx_block_t [PLM_BLOCK_SLOTS-1:0] blocks);
    pair_t age;
    slot_t newer;
    slot_t older;
    logic  draining;
    for (int pair = 0; pair < PLM_PAIR_SLOTS; pair++) begin
      age = (forming >= pair_t'(pair)) ? forming - pair_t'(pair) :
          forming + pair_t'(PLM_PAIR_SLOTS) - pair_t'(pair);
      draining = age == DrainingAge;
      newer = head - slot_t'(age);
      older = newer - 1'b1;
      pair_table[pair].valid = blocks[newer].valid && !draining;
      pair_table[pair].skip = !blocks[older].valid || blocks[older].marked ||
          blocks[newer].marked || draining;
      pair_table[pair].code = blocks[newer].code;
      pair_table[pair].older = older;
      pair_table[pair].newer = newer;
    end
  endfunction

  // Register the pair table from the next ring state
  // The table then reaches the decode loop from flops in the cycle the rings step, as it
  // would if formed from the rings, and its ring search stays out of the scheduler's paths.
  assign pairs_d = pair_table(forming_d, head_d, blocks_d);
  localparam plm_rx_pair_t [PLM_PAIR_SLOTS-1:0] PairsReset = pair_table('0, '0, '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pairs_q <= PairsReset;
    else pairs_q <= pairs_d;
  end

  assign head_o = head_q;
  assign blocks_o = blocks_q;
  assign forming_pair_o = forming_q;
  assign pairs_o = pairs_q;

  // Report status and events to the register file
  plm_rx_stat_t stat_q;
  logic switch_seen_q;
  logic disagree_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_seen_q <= 1'b0;
      disagree_seen_q <= 1'b0;
      stat_q <= '0;
    end else begin
      switch_seen_q <= switch_seen_i;
      if (disagree_i) disagree_seen_q <= 1'b1;

      // Raise locked with the lock block's code and count, and drop it at the loss
      if (!locked_i) stat_q.locked <= 1'b0;
      else if (start) stat_q.locked <= 1'b1;
      stat_q.switch_seen <= switch_seen_i;
      stat_q.code_disagree <= disagree_seen_q || disagree_i;
      // Load the code with the count, so that no read pairs the code and count of two blocks
      if (start) begin
        stat_q.code <= info_i.code;
        stat_q.frame_count <= info_i.frame_count;
      end
      stat_q.block_start <= start;
      stat_q.lock_change <= stat_q.locked ? !locked_i : start;
      stat_q.slip <= slip_i;
      stat_q.switch_event <= switch_seen_i && !switch_seen_q;
      stat_q.disagree_event <= disagree_i;
      stat_q.bad_block <= bad_block_i;
    end
  end

  assign stat_o = stat_q;

  // The deframer judges the copies itself
  logic unused_info;
  assign unused_info = info_i.copies_disagree;

  `PLM_ASSERT(StartWhileLocked, clk_i, rst_ni, start |-> locked_i)
  `PLM_ASSERT(SlipWhileLocked, clk_i, rst_ni, slip_i |-> locked_i)
  `PLM_ASSERT(NoStartAtLoss, clk_i, rst_ni, !(start && loss))
  `PLM_ASSERT(NoStartAtSlip, clk_i, rst_ni, !(start && slip_i))
  `PLM_ASSERT(PairTableFollowsRings, clk_i, rst_ni, pairs_q == pair_table(forming_q, head_q,
                                                                          blocks_q))
  `PLM_ASSERT_INIT(RingsMatchWindow,
                   PLM_BLOCK_SLOTS == PLM_WIN_PAIRS + 3 && PLM_PAIR_SLOTS == PLM_WIN_PAIRS + 3)

  // Check that the block fields of the status change only at a block start
  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_ASSERT(BlockStatusAtStart, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1)
                                                 && !stat_q.block_start |-> $stable(stat_q.code)
                                                 && $stable(stat_q.frame_count))

endmodule
