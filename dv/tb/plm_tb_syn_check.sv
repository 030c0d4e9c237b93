// Syndrome store check

module plm_tb_syn_check
  import plm_pkg::*;
  import plm_rx_core_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           boundary_i,
    input logic          [           PLM_RX_PAIR_W-1:0]   forming_pair_i,
    input plm_rx_pair_t  [          PLM_PAIR_SLOTS-1:0]   pairs_i,
    input logic          [         PLM_BLOCK_SLOTS-1:0]   settled_i,
    input logic                                           pass_busy_i,
    input logic                                           freeze_i,
    input logic                                           issue_i,
    input logic          [           PLM_CNT_INC_W-1:0]   skipped_inc_i
);

  // Window memory layout: half-row w of block slot s sits in bank (w + 16 (s mod 2)) mod 32 at
  // address 30 s + w / 32, in the low 240 bits of the word
  localparam int unsigned WmBanks = 32;
  localparam int unsigned WmDepth = 256;
  localparam int unsigned WmWidth = 256;
  localparam int unsigned HalfBits = PLM_N / 2;
  localparam int unsigned SlotWords = 2 * PLM_N / WmBanks;

  // Store layout: codeword c of pair slot s sits in bank c mod 32 at address 15 s + c / 32
  localparam int unsigned StoreBanks = 32;
  localparam int unsigned StoreRows = PLM_N / StoreBanks;
  localparam int unsigned StoreDepth = PLM_PAIR_SLOTS * StoreRows;

  localparam int unsigned SynBits = 4 * PLM_M;
  localparam logic [PLM_M-1:0] FieldPoly = 10'h009;
  localparam int unsigned MaxReported = 8;

  typedef logic [PLM_N-1:0] row_t;
  typedef logic [SynBits-1:0] syn_t;

  // Take the design state at every decode boundary, unless +syn_check_off asks to measure
  // the simulation without the check
  bit enabled;
  logic snapshot;

  initial enabled = !$test$plusargs("syn_check_off");
  assign snapshot = enabled && rst_ni && boundary_i;

  logic [WmWidth-1:0] wm_image[WmBanks][WmDepth];
  syn_t store_image[StoreBanks][StoreDepth];
  logic [PLM_PAIR_SLOTS-1:0][StoreRows-1:0] store_written[StoreBanks];

  for (genvar bank = 0; bank < WmBanks; bank++) begin : g_wm_tap
    always_ff @(posedge clk_i) begin
      if (snapshot) wm_image[bank] <= u_window_mem.gen_bank[bank].u_bank.u_ram.mem_q;
    end
  end

  for (genvar bank = 0; bank < StoreBanks; bank++) begin : g_store_tap
    always_ff @(posedge clk_i) begin
      if (snapshot) begin
        store_image[bank]   <= u_decode.u_store.g_bank[bank].u_bank.u_ram.mem_q;
        store_written[bank] <= u_decode.u_store.g_bank[bank].u_bank.written_q;
      end
    end
  end

  logic check_q;
  plm_rx_pair_t [PLM_PAIR_SLOTS-1:0] pairs_q;
  logic [PLM_RX_PAIR_W-1:0] forming_q;
  logic [PLM_BLOCK_SLOTS-1:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= snapshot;
      if (snapshot) begin
        pairs_q   <= pairs_i;
        forming_q <= forming_pair_i;
        settled_q <= settled_i;
      end
    end
  end

  // Build the weight planes of every codeword position once
  // Bit b of plane column_plane[k] is bit k of the syndromes of a one at position b, and
  // row_plane[k] does the same for position 480 + b.
  row_t column_plane[SynBits];
  row_t row_plane[SynBits];

  function automatic logic [PLM_M-1:0] times_alpha(logic [PLM_M-1:0] value, int unsigned power);
    for (int unsigned step = 0; step < power; step++) begin
      value = {value[PLM_M-2:0], 1'b0} ^ (value[PLM_M-1] ? FieldPoly : '0);
    end
    return value;
  endfunction

  initial begin
    logic [PLM_M-1:0] weight[4];
    syn_t position_syn;
    for (int unsigned index = 0; index < 4; index++) weight[index] = PLM_M'(1);
    for (int position = PLM_CW_LEN - 1; position >= 0; position--) begin
      position_syn = {weight[3], weight[2], weight[1], weight[0]};
      for (int unsigned k = 0; k < SynBits; k++) begin
        if (position < PLM_N) column_plane[k][position] = position_syn[k];
        else row_plane[k][position-PLM_N] = position_syn[k];
      end
      for (int unsigned index = 0; index < 4; index++) begin
        weight[index] = times_alpha(weight[index], 2 * index + 1);
      end
    end
  end

  // Rebuild the rows of one block slot from the memory image
  localparam int unsigned Older = 0;
  localparam int unsigned Newer = 1;

  row_t block_rows[2][PLM_N];

  function automatic void load_block(int unsigned side, int unsigned slot);
    int unsigned halfrow;
    int unsigned bank;
    int unsigned address;
    for (int unsigned row = 0; row < PLM_N; row++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        halfrow = 2 * row + half;
        bank = (halfrow + (WmBanks / 2) * (slot % 2)) % WmBanks;
        address = SlotWords * slot + halfrow / WmBanks;
        block_rows[side][row][half*HalfBits+:HalfBits] = wm_image[bank][address][HalfBits-1:0];
      end
    end
  endfunction

  // Compare one pair slot with its two blocks, return the number of wrong codewords
  int unsigned reported;

  function automatic int unsigned compare_pair(int unsigned pair, int unsigned older,
                                               int unsigned newer);
    row_t column_syn[SynBits];
    syn_t computed;
    syn_t stored;
    int unsigned bank;
    int unsigned row;
    int unsigned wrong;

    load_block(Older, older);
    load_block(Newer, newer);

    // Sum the older block column-wise, one syndrome bit at a time
    for (int unsigned k = 0; k < SynBits; k++) begin
      column_syn[k] = '0;
      for (int unsigned position = 0; position < PLM_N; position++) begin
        if (column_plane[k][position]) column_syn[k] ^= block_rows[Older][position];
      end
    end

    wrong = 0;
    for (int unsigned codeword = 0; codeword < PLM_N; codeword++) begin
      for (int unsigned k = 0; k < SynBits; k++) begin
        computed[k] = column_syn[k][codeword] ^ (^(block_rows[Newer][codeword] & row_plane[k]));
      end
      bank = codeword % StoreBanks;
      row = codeword / StoreBanks;
      stored = store_written[bank][pair][row] ? store_image[bank][StoreRows*pair+row] : '0;
      if (stored !== computed) begin
        wrong++;
        if (reported < MaxReported) begin
          reported++;
          $display("syndrome check: pair slot %0d (blocks %0d, %0d) codeword %0d stores %010h, memory gives %010h",
                   pair, older, newer, codeword, stored, computed);
        end
      end
    end
    return wrong;
  endfunction

  // Check every settled pair that has had a pass
  // The forming slot is cleared at the boundary, and the rows that complete the pair before it
  // are still on their way into both memories, so that pair is checked one boundary later.
  // Pairs with flips still queued in the window memory are left to a later boundary as well.
  int unsigned boundaries = 0;
  int unsigned checked = 0;
  int unsigned deferred = 0;

  always @(posedge clk_i) begin
    int unsigned age;
    int unsigned wrong;
    if (check_q) begin
      boundaries++;
      for (int unsigned pair = 0; pair < PLM_PAIR_SLOTS; pair++) begin
        age = (int'(forming_q) + PLM_PAIR_SLOTS - pair) % PLM_PAIR_SLOTS;
        if (age < 2 || !pairs_q[pair].valid || pairs_q[pair].skip) continue;
        if (!settled_q[pairs_q[pair].older] || !settled_q[pairs_q[pair].newer]) begin
          deferred++;
          $display("syndrome check: pair slot %0d waits for queued flips at boundary %0d", pair,
                   boundaries);
          continue;
        end
        wrong = compare_pair(pair, pairs_q[pair].older, pairs_q[pair].newer);
        checked++;
        if (wrong != 0) begin
          $display("TEST FAILED: %0d stored syndromes of pair slot %0d differ from the window memory at boundary %0d",
                   wrong, pair, boundaries);
          $fatal(1, "syndrome store differs from the window memory");
        end
      end
    end
  end

  // Report every pass
  int unsigned pass_cycle;
  int unsigned pass_freeze;
  int unsigned pass_skipped;
  int unsigned pass_last_issue;
  int unsigned passes = 0;
  logic pass_open;
  logic pass_was_busy;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_open = 1'b0;
      pass_was_busy = 1'b0;
    end else begin
      if (boundary_i) begin
        pass_open = 1'b1;
        pass_cycle = 0;
        pass_freeze = 0;
        pass_skipped = 0;
        pass_last_issue = 0;
      end else begin
        pass_cycle++;
      end
      if (pass_open) begin
        if (pass_busy_i && freeze_i) pass_freeze++;
        if (issue_i) pass_last_issue = pass_cycle;
        pass_skipped += int'(skipped_inc_i);
        if (pass_was_busy && !pass_busy_i) begin
          passes++;
          $display("decode pass %0d: %0d cycles, last issue at cycle %0d, %0d freeze cycles, %0d skipped groups",
                   passes, pass_cycle, pass_last_issue, pass_freeze, pass_skipped);
          pass_open = 1'b0;
        end
      end
      pass_was_busy = pass_busy_i;
    end
  end

  final begin
    $display("syndrome check: %0d boundaries, %0d pairs compared, %0d left for queued flips",
             boundaries, checked, deferred);
  end

endmodule

// Follow every receive core
bind plm_rx_core plm_tb_syn_check u_syn_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .boundary_i    (u_decode.boundary_i),
    .forming_pair_i(u_ctrl.forming_pair_o),
    .pairs_i       (u_ctrl.pairs_o),
    .settled_i     (u_window_mem.settled_o),
    .pass_busy_i   (u_decode.pass_busy_o),
    .freeze_i      (u_decode.freeze_o),
    .issue_i       (u_decode.u_store.issue_i),
    .skipped_inc_i (u_decode.skipped_inc_o)
);
