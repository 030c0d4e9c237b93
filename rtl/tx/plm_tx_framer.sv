// Transmit framer

`include "plm_assert.svh"

module plm_tx_framer
  import plm_pkg::*;
  import plm_gf_pkg::*;
#(
    // Proofs shorten the frame and the count, the slot and row timing needs PLM_WORDS
    parameter int unsigned FRAME_WORDS   = PLM_WORDS,
    parameter int unsigned FRAME_COUNT_W = 16,
    parameter int unsigned SWITCH_MIN    = PLM_SWITCH_MIN,
    parameter int unsigned SWITCH_MAX    = PLM_SWITCH_MAX
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     client_tvalid_i,
    input  logic         [PLM_W-1:0] client_tdata_i,
    output logic                     client_tready_o,
    input  plm_tx_req_t              req_i,
    input  plm_code_e                code_init_i,
    output plm_tx_stat_t             stat_o,
    output plm_tx_row_t              row_o          [PLM_TX_ROW_LANES]
);

  localparam int unsigned PackerStages = 3;
  localparam int unsigned PhaseW = PLM_WORD_IDX_W;
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(FRAME_WORDS - 1);
  localparam logic [PhaseW-1:0] CommitPhase = '0;
  localparam logic [PhaseW-1:0] SlotLoadPhase = PhaseW'(PLM_TX_COMMIT_LEAD - PLM_TX_SLOT_LEAD - 1);
  localparam logic [PhaseW-1:0] RowLoadPhase =
      PhaseW'(PLM_TX_COMMIT_LEAD - PLM_TX_ENC_LATENCY - PackerStages - 1);

  // TX_INJECT fields
  localparam int unsigned InjectRowLsb = 0;
  localparam int unsigned InjectColLsb = 9;
  localparam int unsigned InjectArmBit = 31;
  localparam logic [PLM_ROW_W-1:0] MaxRow = PLM_ROW_W'(PLM_N - 1);

  localparam int unsigned FrameCountW = FRAME_COUNT_W;
  localparam int unsigned FramesToGoW = 11;

  // Words of a frame in which a slot starts
  function automatic logic [PLM_WORDS-1:0] slot_start_mask(int unsigned info_bits);
    logic [PLM_WORDS-1:0] mask;
    int unsigned slots;
    int unsigned position;
    int unsigned stream;
    mask  = '0;
    slots = (PLM_N * info_bits - PLM_OH_BITS) / PLM_W;
    for (int unsigned slot = 0; slot < slots; slot++) begin
      position = PLM_OH_BITS + slot * PLM_W;
      stream = (position / info_bits) * PLM_N + position % info_bits;
      mask[stream/PLM_W] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [PLM_WORDS-1:0] SlotStartT3 = slot_start_mask(PLM_INFO_T3);
  localparam logic [PLM_WORDS-1:0] SlotStartT4 = slot_start_mask(PLM_INFO_T4);


  // Count the frame phase
  logic [PhaseW-1:0] phase_q;
  logic              started_q;
  logic              commit;

  assign commit = phase_q == CommitPhase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= CommitPhase;
      started_q <= 1'b0;
    end else begin
      phase_q   <= (phase_q == LastPhase) ? '0 : phase_q + 1'b1;
      started_q <= 1'b1;
    end
  end

  // Judge register requests
  logic      [FrameCountW-1:0] next_frame_q;
  logic      [FrameCountW-1:0] frame_after_next_q;
  logic      [FrameCountW-1:0] frame_count_q;
  plm_code_e                   code_q;
  logic                        pending_q;
  logic      [FrameCountW-1:0] switch_at_q;
  plm_code_e                   new_code_q;
  logic                        switch_due;
  logic                        pending_after;
  logic      [FrameCountW-1:0] committing_frame;
  logic      [FrameCountW-1:0] switch_target;
  logic      [FrameCountW-1:0] switch_distance;
  logic                        switch_accept;
  logic                        switch_refuse;

  assign switch_due = pending_q && (next_frame_q == switch_at_q);

  // Leave the request out of pending_after, because the register file refuses TX_CODE_NEXT
  // with it and would otherwise see a loop through its own request decode.
  assign pending_after = pending_q && !(commit && switch_due);

  // Take a write in a commit cycle as ordered after the commit. Its committing frame is then the
  // one after the frame that commits in that cycle.
  assign committing_frame = commit ? frame_after_next_q : next_frame_q;
  assign switch_target = req_i.wdata[FrameCountW-1:0];
  assign switch_distance = switch_target - committing_frame;
  assign switch_accept = req_i.switch_at_wr && !pending_after &&
      switch_distance >= FrameCountW'(SWITCH_MIN) &&
      switch_distance <= FrameCountW'(SWITCH_MAX);
  assign switch_refuse = req_i.switch_at_wr && !switch_accept;

  logic [PLM_ROW_W-1:0] inject_row;
  logic [PLM_ROW_W-1:0] inject_col;
  logic                 inject_accept;
  logic                 inject_refuse;

  assign inject_row = req_i.wdata[InjectRowLsb+:PLM_ROW_W];
  assign inject_col = req_i.wdata[InjectColLsb+:PLM_ROW_W];
  assign inject_accept = req_i.inject_wr && inject_row <= MaxRow && inject_col <= MaxRow;
  assign inject_refuse = req_i.inject_wr && !inject_accept;

  // Commit the code schedule
  plm_code_e                   frame_code;
  logic                        announce;
  logic      [FrameCountW-1:0] frames_left;
  plm_ff_t                     frame_field_q;

  assign frame_code = !started_q ? code_init_i : (switch_due ? new_code_q : code_q);
  assign announce = pending_q && !switch_due;
  assign frames_left = switch_at_q - next_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_frame_q       <= '0;
      frame_after_next_q <= FrameCountW'(1);
      frame_count_q      <= '0;
      code_q             <= PLM_CODE_T3;
      frame_field_q      <= '0;
    end else if (commit) begin
      next_frame_q              <= frame_after_next_q;
      frame_after_next_q        <= frame_after_next_q + 1'b1;
      frame_count_q             <= next_frame_q;
      code_q                    <= frame_code;
      frame_field_q             <= '0;
      frame_field_q.frame_count <= next_frame_q;
      frame_field_q.code        <= frame_code;
      frame_field_q.next_code   <= announce ? new_code_q : frame_code;
      frame_field_q.countdown   <= announce ? PLM_COUNTDOWN_W'(frames_left) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      switch_at_q <= '0;
      new_code_q  <= PLM_CODE_T3;
    end else if (switch_accept) begin
      pending_q   <= 1'b1;
      switch_at_q <= switch_target;
      new_code_q  <= req_i.code_next;
    end else if (commit && switch_due) begin
      pending_q <= 1'b0;
    end
  end

  // Commit the injection
  logic                 inject_armed_q;
  logic [PLM_ROW_W-1:0] inject_row_q;
  logic [PLM_ROW_W-1:0] inject_col_q;
  logic                 frame_flip_q;
  logic [PLM_ROW_W-1:0] frame_flip_row_q;
  logic [PLM_ROW_W-1:0] frame_flip_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q   <= 1'b0;
      inject_row_q     <= '0;
      inject_col_q     <= '0;
      frame_flip_q     <= 1'b0;
      frame_flip_row_q <= '0;
      frame_flip_col_q <= '0;
    end else begin
      if (commit) begin
        frame_flip_q     <= inject_armed_q;
        frame_flip_row_q <= inject_row_q;
        frame_flip_col_q <= inject_col_q;
      end
      if (inject_accept) begin
        inject_armed_q <= req_i.wdata[InjectArmBit];
        inject_row_q   <= inject_row;
        inject_col_q   <= inject_col;
      end else if (commit) begin
        inject_armed_q <= 1'b0;
      end
    end
  end

  // Buffer the client words
  logic             fifo_not_empty;
  logic             take_word;
  logic [PLM_W-1:0] fifo_data;

  plm_tx_fifo u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(client_tvalid_i),
      .push_data_i (client_tdata_i),
      .push_ready_o(client_tready_o),
      .not_empty_o (fifo_not_empty),
      .pop_i       (take_word),
      .pop_data_o  (fifo_data)
  );

  // Decide the slots
  logic                           slots_on_q;
  logic      [        PhaseW-1:0] slot_word_q;
  plm_code_e                      slot_code_q;
  logic                           slot_start_q;
  logic                           filled_q;
  logic      [PLM_SLOT_CNT_W-1:0] data_count_q;
  logic      [PLM_SLOT_CNT_W-1:0] prev_words_q;
  logic                           slot_load;
  logic                           first_slot;
  logic      [     PLM_WORDS-1:0] slot_mask;
  logic                           slot_write_q;
  logic                           slot_fill_q;

  assign slot_load  = phase_q == SlotLoadPhase;
  assign first_slot = slot_word_q == '0;
  assign slot_mask  = (slot_code_q == PLM_CODE_T4) ? SlotStartT4 : SlotStartT3;
  assign take_word  = slot_start_q && fifo_not_empty && (first_slot || !filled_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_on_q   <= 1'b0;
      slot_word_q  <= '0;
      slot_code_q  <= PLM_CODE_T3;
      slot_start_q <= 1'b0;
      filled_q     <= 1'b0;
      data_count_q <= '0;
      prev_words_q <= '0;
      slot_write_q <= 1'b0;
      slot_fill_q  <= 1'b0;
    end else begin
      if (slot_load) begin
        slots_on_q   <= 1'b1;
        slot_word_q  <= '0;
        slot_code_q  <= code_q;
        slot_start_q <= 1'b1;
        prev_words_q <= data_count_q;
      end else begin
        slot_word_q  <= slot_word_q + 1'b1;
        slot_start_q <= slots_on_q && slot_mask[slot_word_q+1'b1];
      end
      if (slot_start_q) begin
        filled_q     <= !take_word;
        data_count_q <= (first_slot ? '0 : data_count_q) + PLM_SLOT_CNT_W'(take_word);
      end
      slot_write_q <= slot_start_q;
      slot_fill_q  <= !take_word;
    end
  end

  // Build the overhead
  logic                      row_load;
  plm_ff_t                   frame_copy;
  logic    [PLM_OH_BITS-1:0] overhead;

  assign row_load = phase_q == RowLoadPhase;

  // Reduce each mask separately so every check bit is a balanced XOR tree
  always_comb begin
    frame_copy = frame_field_q;
    frame_copy.prev_words = prev_words_q;
    for (int check_bit = 0; check_bit < PLM_CRC_W; check_bit++) begin
      frame_copy.crc[check_bit] =
          PLM_CRC_OF_ZERO[check_bit] ^ (^(frame_copy[PLM_CRC_DATA_BITS-1:0] & PLM_CRC_MASKS[check_bit]));
    end
  end

  assign overhead = {frame_copy, frame_copy, frame_copy, PLM_ALIGN_WORD};

  // Pack the rows
  plm_tx_packer u_packer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slot_write_i    (slot_write_q),
      .slot_fill_i     (slot_fill_q),
      .slot_data_i     (fifo_data),
      .frame_load_i    (row_load),
      .frame_code_i    (code_q),
      .frame_overhead_i(overhead),
      .frame_flip_i    (frame_flip_q),
      .frame_flip_row_i(frame_flip_row_q),
      .frame_flip_col_i(frame_flip_col_q),
      .row_o           (row_o)
  );

  // Report the status
  // The reset phase is the commit phase of frame 0, so commit also reads high while the
  // transmitter is held in reset.
  assign stat_o.pending = pending_q;
  assign stat_o.pending_after = pending_after;
  assign stat_o.inject_armed = inject_armed_q;
  assign stat_o.switch_at = switch_at_q;
  assign stat_o.code = code_q;
  assign stat_o.next_code = pending_q ? new_code_q : code_q;
  assign stat_o.frames_to_go = pending_q ?
      FramesToGoW'(FrameCountW'(switch_at_q - frame_count_q)) : '0;
  assign stat_o.frame_count = frame_count_q;
  assign stat_o.commit = commit;
  assign stat_o.switched = commit && switch_due;
  assign stat_o.refused = switch_refuse || inject_refuse;

  logic unused_bits;
  assign unused_bits = ^{req_i.code_next_wr, req_i.wdata, frames_left};

  // Cover the schedule and the injection
  `PLM_COVER(tx_commit_t3, clk_i, rst_ni, commit && frame_code == PLM_CODE_T3)
  `PLM_COVER(tx_commit_t4, clk_i, rst_ni, commit && frame_code == PLM_CODE_T4)
  `PLM_COVER(tx_switch_t3_to_t4, clk_i, rst_ni,
             commit && switch_due && code_q == PLM_CODE_T3 && new_code_q == PLM_CODE_T4)
  `PLM_COVER(tx_switch_t4_to_t3, clk_i, rst_ni,
             commit && switch_due && code_q == PLM_CODE_T4 && new_code_q == PLM_CODE_T3)
  `PLM_COVER(tx_switch_lead_min, clk_i, rst_ni,
             switch_accept && switch_distance == FrameCountW'(PLM_SWITCH_MIN))
  `PLM_COVER(tx_switch_lead_max, clk_i, rst_ni,
             switch_accept && switch_distance == FrameCountW'(PLM_SWITCH_MAX))
  `PLM_COVER(tx_switch_across_wrap, clk_i, rst_ni, switch_accept && switch_target < committing_frame)
  `PLM_COVER(tx_switch_at_in_commit_cycle, clk_i, rst_ni, switch_accept && commit)
  `PLM_COVER(tx_switch_at_refused_pending, clk_i, rst_ni, req_i.switch_at_wr && pending_after)
  `PLM_COVER(tx_switch_at_refused_short, clk_i, rst_ni, req_i.switch_at_wr && !pending_after &&
             switch_distance < FrameCountW'(PLM_SWITCH_MIN))
  `PLM_COVER(tx_switch_at_refused_far, clk_i, rst_ni, req_i.switch_at_wr && !pending_after &&
             switch_distance > FrameCountW'(PLM_SWITCH_MAX))
  `PLM_COVER(tx_inject_row_first, clk_i, rst_ni, commit && inject_armed_q && inject_row_q == '0)
  `PLM_COVER(tx_inject_row_last, clk_i, rst_ni, commit && inject_armed_q && inject_row_q == MaxRow)
  `PLM_COVER(tx_inject_col_first, clk_i, rst_ni, commit && inject_armed_q && inject_col_q == '0)
  `PLM_COVER(tx_inject_col_last, clk_i, rst_ni, commit && inject_armed_q && inject_col_q == MaxRow)
  `PLM_COVER(tx_inject_parity_col, clk_i, rst_ni, commit && inject_armed_q &&
             inject_col_q >= (frame_code == PLM_CODE_T4 ? PLM_ROW_W'(PLM_INFO_T4) :
                                                          PLM_ROW_W'(PLM_INFO_T3)))
  `PLM_COVER(tx_inject_refused_range, clk_i, rst_ni, inject_refuse)
  `PLM_COVER(tx_inject_cancelled, clk_i, rst_ni,
             inject_accept && !req_i.wdata[InjectArmBit] && inject_armed_q)

  // Check the invariants
  `PLM_ASSERT(OneRequest, clk_i, rst_ni, $onehot0({req_i.code_next_wr, req_i.switch_at_wr,
                                                   req_i.inject_wr}))
  `PLM_ASSERT(PendingAhead, clk_i, rst_ni, pending_q |-> frames_left <= FrameCountW'(SWITCH_MAX))
  `PLM_ASSERT(CountdownInRange, clk_i, rst_ni, (commit && announce) |-> frames_left != '0)
  `PLM_ASSERT(SlotsInFrame, clk_i, rst_ni, slot_start_q |-> slots_on_q)
  `PLM_ASSERT(DataCountBounded, clk_i, rst_ni, data_count_q <= PLM_SLOT_CNT_W'(PLM_SLOTS_T3))
  `PLM_ASSERT(FillStaysFill, clk_i, rst_ni,
              (slot_start_q && !first_slot && filled_q) |-> !take_word)
  `PLM_ASSERT_INIT(SlotCountT3, $countones(SlotStartT3) == PLM_SLOTS_T3)
  `PLM_ASSERT_INIT(SlotCountT4, $countones(SlotStartT4) == PLM_SLOTS_T4)
  `PLM_ASSERT_INIT(FirstSlotAtWordZero, SlotStartT3[0] && SlotStartT4[0])

`ifndef SYNTHESIS
  // Keep the frame counts in step
  `PLM_PROVE(PhaseInFrame, clk_i, rst_ni, phase_q <= LastPhase)
  `PLM_PROVE(
      FirstCycleCommits, clk_i, rst_ni,
      started_q || (commit && frame_count_q == '0 && next_frame_q == '0 && frame_after_next_q == FrameCountW'(1)))
  `PLM_PROVE(
      CountsInStep, clk_i, rst_ni,
      !started_q || (next_frame_q == frame_count_q + FrameCountW'(1) && frame_after_next_q == frame_count_q + FrameCountW'(2)))

  // Follow a switch by counting commits down to the switch frame
  // The reference takes the distance once, at the write, and never compares frame counts
  // afterwards, so a wrong compare across the count wrap shows as a mismatch.
  logic      [FrameCountW-1:0] ref_committing;
  logic      [FrameCountW-1:0] ref_distance;
  logic                        ref_pending_after;
  logic                        ref_accept;
  logic                        ref_switch;
  logic                        ref_pending_q;
  logic      [FrameCountW-1:0] ref_left_q;
  logic      [FrameCountW-1:0] ref_target_q;
  plm_code_e                   ref_new_code_q;
  plm_code_e                   ref_code_q;

  assign ref_committing = !started_q ? FrameCountW'(1) :
      frame_count_q + (commit ? FrameCountW'(2) : FrameCountW'(1));
  assign ref_distance = switch_target - ref_committing;
  assign ref_switch = commit && ref_pending_q && ref_left_q == '0;
  assign ref_pending_after = ref_pending_q && !ref_switch;
  assign ref_accept = req_i.switch_at_wr && !ref_pending_after &&
      ref_distance >= FrameCountW'(SWITCH_MIN) && ref_distance <= FrameCountW'(SWITCH_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pending_q  <= 1'b0;
      ref_left_q     <= '0;
      ref_target_q   <= '0;
      ref_new_code_q <= PLM_CODE_T3;
    end else if (ref_accept) begin
      ref_pending_q  <= 1'b1;
      ref_left_q     <= ref_distance;
      ref_target_q   <= switch_target;
      ref_new_code_q <= req_i.code_next;
    end else if (ref_switch) begin
      ref_pending_q <= 1'b0;
    end else if (commit && ref_pending_q) begin
      ref_left_q <= ref_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ref_code_q <= PLM_CODE_T3;
    else if (commit)
      ref_code_q <= !started_q ? code_init_i : (ref_switch ? ref_new_code_q : ref_code_q);
  end

  `PLM_PROVE(
      ReferenceLeftInRange, clk_i, rst_ni,
      !ref_pending_q || (started_q && ref_left_q == ref_target_q - frame_count_q - FrameCountW'(1) && ref_left_q <= FrameCountW'(SWITCH_MAX)))
  `PLM_PROVE(SwitchAcceptRule, clk_i, rst_ni, switch_accept == ref_accept)
  `PLM_PROVE(PendingAsReference, clk_i, rst_ni, pending_q == ref_pending_q)
  `PLM_PROVE(PendingAfterAsReference, clk_i, rst_ni, pending_after == ref_pending_after)
  `PLM_PROVE(SwitchHeld, clk_i, rst_ni,
             !ref_pending_q || (switch_at_q == ref_target_q && new_code_q == ref_new_code_q))
  `PLM_PROVE(SwitchFrameAsReference, clk_i, rst_ni, (commit && switch_due) == ref_switch)
  `PLM_PROVE(CodeAsReference, clk_i, rst_ni, !started_q || code_q == ref_code_q)
  `PLM_PROVE(FramesToGoAsReference, clk_i, rst_ni,
             !ref_pending_q || stat_o.frames_to_go == FramesToGoW'(ref_left_q + FrameCountW'(1)))

  // Check the frame field of every commit against the reference
  logic                            ref_field_due_q;
  plm_code_e                       ref_field_code_q;
  plm_code_e                       ref_field_next_q;
  logic      [PLM_COUNTDOWN_W-1:0] ref_field_countdown_q;
  logic      [    FrameCountW-1:0] ref_field_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_field_due_q       <= 1'b0;
      ref_field_code_q      <= PLM_CODE_T3;
      ref_field_next_q      <= PLM_CODE_T3;
      ref_field_countdown_q <= '0;
      ref_field_count_q     <= '0;
    end else begin
      ref_field_due_q <= commit;
      if (commit) begin
        ref_field_count_q <= !started_q ? '0 : frame_count_q + FrameCountW'(1);
        if (!started_q) begin
          ref_field_code_q      <= code_init_i;
          ref_field_next_q      <= code_init_i;
          ref_field_countdown_q <= '0;
        end else if (ref_switch) begin
          ref_field_code_q      <= ref_new_code_q;
          ref_field_next_q      <= ref_new_code_q;
          ref_field_countdown_q <= '0;
        end else begin
          ref_field_code_q      <= ref_code_q;
          ref_field_next_q      <= ref_pending_q ? ref_new_code_q : ref_code_q;
          ref_field_countdown_q <= ref_pending_q ? PLM_COUNTDOWN_W'(ref_left_q) : '0;
        end
      end
    end
  end

  `PLM_PROVE(
      FrameFieldAsReference, clk_i, rst_ni,
      !ref_field_due_q || (frame_field_q.frame_count == 16'(ref_field_count_q) && frame_field_q.code == ref_field_code_q && frame_field_q.next_code == ref_field_next_q && frame_field_q.countdown == ref_field_countdown_q))
  `PLM_PROVE(
      CountdownBeforeSwitch, clk_i, rst_ni,
      !(ref_field_due_q && ref_field_next_q != ref_field_code_q) || ref_field_countdown_q != '0)

  // Change committed state only at a commit, and nothing after a refused request
  logic                        past_commit_q;
  logic                        past_switch_refuse_q;
  logic                        past_inject_refuse_q;
  logic                        past_switched_q;
  plm_code_e                   past_code_q;
  plm_ff_t                     past_field_q;
  logic                        past_flip_q;
  logic      [  PLM_ROW_W-1:0] past_flip_row_q;
  logic      [  PLM_ROW_W-1:0] past_flip_col_q;
  logic                        past_pending_q;
  logic      [FrameCountW-1:0] past_switch_at_q;
  plm_code_e                   past_new_code_q;
  logic                        past_armed_q;
  logic      [  PLM_ROW_W-1:0] past_inject_row_q;
  logic      [  PLM_ROW_W-1:0] past_inject_col_q;

  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  always_ff @(posedge clk_i) begin
    past_commit_q        <= commit;
    past_switch_refuse_q <= switch_refuse;
    past_inject_refuse_q <= inject_refuse;
    past_switched_q      <= commit && switch_due;
    past_code_q          <= code_q;
    past_field_q         <= frame_field_q;
    past_flip_q          <= frame_flip_q;
    past_flip_row_q      <= frame_flip_row_q;
    past_flip_col_q      <= frame_flip_col_q;
    past_pending_q       <= pending_q;
    past_switch_at_q     <= switch_at_q;
    past_new_code_q      <= new_code_q;
    past_armed_q         <= inject_armed_q;
    past_inject_row_q    <= inject_row_q;
    past_inject_col_q    <= inject_col_q;
  end

  `PLM_PROVE(
      CommitOnlyAtBoundary, clk_i, rst_ni, !`PLM_RESET_HELD(reset_age_q, 1)
      || past_commit_q || (code_q == past_code_q && frame_field_q == past_field_q && frame_flip_q == past_flip_q && frame_flip_row_q == past_flip_row_q && frame_flip_col_q == past_flip_col_q))
  `PLM_PROVE(
      RefusedSwitchChangesNothing, clk_i, rst_ni, !`PLM_RESET_HELD(reset_age_q, 1)
      || !past_switch_refuse_q || (pending_q == (past_pending_q && !past_switched_q) && switch_at_q == past_switch_at_q && new_code_q == past_new_code_q))
  `PLM_PROVE(
      RefusedInjectChangesNothing, clk_i, rst_ni, !`PLM_RESET_HELD(reset_age_q, 1)
      || !past_inject_refuse_q || (inject_armed_q == (past_armed_q && !past_commit_q) && inject_row_q == past_inject_row_q && inject_col_q == past_inject_col_q))
  `PLM_PROVE(
      InjectRangeRule, clk_i, rst_ni,
      inject_refuse == (req_i.inject_wr && (32'(inject_row) >= PLM_N || 32'(inject_col) >= PLM_N)))
  `PLM_PROVE(RefusedFlagged, clk_i, rst_ni, stat_o.refused == (switch_refuse || inject_refuse))
`endif

endmodule
