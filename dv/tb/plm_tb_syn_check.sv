// Syndrome store check

module plm_tb_syn_check
  import plm_pkg::*;
  import plm_rx_core_pkg::*;
  import plm_rx_decode_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   boundary_i,
    input logic           [    PLM_RX_PAIR_W-1:0] forming_pair_i,
    input plm_rx_pair_t   [   PLM_PAIR_SLOTS-1:0] pairs_i,
    input logic           [  PLM_BLOCK_SLOTS-1:0] settled_i,
    input plm_syn_upd_t                           arrive_upd_i   [PLM_RX_ROW_LANES],
    input plm_writeback_t                         writeback_i,
    input plm_bank_op_t                           upd_i          [ PLM_STORE_BANKS][PLM_ROUTE_K],
    input logic                                   issue_i,
    input logic           [PLM_ROUTER_FIFO_W-1:0] retire_i,
    input logic                                   hold_i,
    input logic                                   extra_i,
    input logic           [    PLM_CNT_INC_W-1:0] skipped_inc_i,
    input logic                                   late_pass_i,
    input logic                                   summary_valid_i
);

  // Window memory layout: half-row w of block slot s sits in bank (w + 16 (s mod 2)) mod 32 at
  // address 30 s + w / 32, in the low 240 bits of the word
  localparam int unsigned WmBanks = 32;
  localparam int unsigned WmDepth = 256;
  localparam int unsigned WmWidth = 256;
  localparam int unsigned HalfBits = PLM_N / 2;
  localparam int unsigned SlotWords = 2 * PLM_N / WmBanks;

  localparam int unsigned Slots = PLM_PAIR_SLOTS;
  localparam int unsigned StoreBanks = PLM_STORE_BANKS;
  localparam int unsigned SynBits = 4 * PLM_M;
  localparam logic [PLM_M-1:0] FieldPoly = 10'h009;
  localparam int unsigned MaxReported = 8;

  // A skip reported this soon after a boundary belongs to the pass that the boundary cut short
  localparam int unsigned CutReportCycles = 8;

  typedef logic [PLM_N-1:0] row_t;
  typedef logic [SynBits-1:0] syn_t;

  // Take the design state at every decode boundary, unless +syn_check_off asks to measure
  // the simulation without the check
  bit   enabled;
  logic snapshot;

  initial enabled = !$test$plusargs("syn_check_off");
  assign snapshot = enabled && rst_ni && boundary_i;

  // Keep the store contents from the traffic on its ports
  // Every update is an XOR, a plain write-back replaces the entry, and the arrivals follow the
  // forming slot from the first row 0 after the boundary, as the store does. The window memory
  // RAMs are copied at the same edge.
  syn_t shadow[Slots][PLM_N];
  logic [PLM_RX_PAIR_W-1:0] next_arrival_slot;
  logic [PLM_RX_PAIR_W-1:0] arrival_slot;
  int unsigned inflight;
  logic [WmWidth-1:0] wm_image[WmBanks][WmDepth];
  syn_t store_image[Slots][PLM_N];
  logic check_q;
  logic late_q;
  plm_rx_pair_t [PLM_PAIR_SLOTS-1:0] pairs_q;
  logic [PLM_RX_PAIR_W-1:0] forming_q;
  logic [PLM_BLOCK_SLOTS-1:0] settled_q;

  // Note every fall of the reset for both followers below
  // A pulse between two edges is never sampled low, but it empties the store and the router,
  // so the shadow and the open passes are cleared at the next edge, which then runs as usual.
  bit store_reset_fell = 1'b0;
  bit pass_reset_fell = 1'b0;

  always @(negedge rst_ni) begin
    store_reset_fell = 1'b1;
    pass_reset_fell  = 1'b1;
  end

  always @(posedge clk_i) begin
    int unsigned codeword;
    logic [PLM_RX_PAIR_W-1:0] slot;
    if (!rst_ni || store_reset_fell) begin
      for (int unsigned pair = 0; pair < Slots; pair++) begin
        for (int unsigned index = 0; index < PLM_N; index++) shadow[pair][index] = '0;
      end
      next_arrival_slot = '0;
      arrival_slot = '0;
      inflight = 0;
      check_q <= 1'b0;
      store_reset_fell = 1'b0;
    end
    if (rst_ni) begin
      for (int unsigned lane = 0; lane < PLM_RX_ROW_LANES; lane++) begin
        if (arrive_upd_i[lane].valid) begin
          slot = arrival_slot;
          if (lane == 0 && arrive_upd_i[lane].codeword == '0) begin
            slot = next_arrival_slot;
            arrival_slot = next_arrival_slot;
          end
          shadow[slot][arrive_upd_i[lane].codeword] ^= arrive_upd_i[lane].value;
        end
      end
      if (writeback_i.valid) begin
        for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
          if (writeback_i.lane_valid[lane]) begin
            codeword = PLM_NDEC * 32'(writeback_i.group) + lane;
            if (writeback_i.plain[lane])
              shadow[writeback_i.slot][codeword] = writeback_i.value[lane];
            else shadow[writeback_i.slot][codeword] ^= writeback_i.value[lane];
          end
        end
      end
      for (int unsigned bank = 0; bank < StoreBanks; bank++) begin
        for (int unsigned entry = 0; entry < PLM_ROUTE_K; entry++) begin
          if (upd_i[bank][entry].valid) begin
            codeword = 32'(plm_store_codeword(PLM_BANK_W'(bank), upd_i[bank][entry].key.row));
            shadow[upd_i[bank][entry].key.slot][codeword] ^= upd_i[bank][entry].value;
          end
        end
      end
      inflight = inflight + 32'(issue_i) - 32'(retire_i);

      // Copy the contents at the boundary, then clear the new forming slot
      check_q <= snapshot;
      if (snapshot) begin
        store_image = shadow;
        late_q = inflight != 0;
        pairs_q = pairs_i;
        forming_q = forming_pair_i;
        settled_q = settled_i;
      end
      if (boundary_i) begin
        for (int unsigned index = 0; index < PLM_N; index++) shadow[forming_pair_i][index] = '0;
        next_arrival_slot = forming_pair_i;
      end
    end
  end

  // Copy the window memory word by word in a loop
  // A whole-array copy, and a nonblocking one above all, is unrolled into statements for every
  // word of the 32 banks, which was a quarter of the top-level testbench's C++. The blocking copy
  // reads the words before the edge's writes, as the nonblocking one did, and wm_image is read
  // only at the next edge.
  for (genvar bank = 0; bank < WmBanks; bank++) begin : g_wm_tap
    always @(posedge clk_i) begin
      if (snapshot) begin
        for (int address = 0; address < WmDepth; address++) begin
          wm_image[bank][address] = u_window_mem.gen_bank[bank].u_bank.u_ram.mem_q[address];
        end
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
      if (store_image[pair][codeword] !== computed) begin
        wrong++;
        if (reported < MaxReported) begin
          reported++;
          $display(
              "syndrome check: pair slot %0d (blocks %0d, %0d) codeword %0d stores %010h, memory gives %010h",
              pair, older, newer, codeword, store_image[pair][codeword], computed);
        end
      end
    end
    return wrong;
  endfunction

  // Check every settled pair that has had a pass
  // The forming slot is cleared at the boundary, and the rows that complete the pair before it
  // are still on their way into both memories, so that pair is checked one boundary later.
  // Pairs with flips still queued in the window memory are left to a later boundary as well,
  // and so is every pair while a late pass still has groups in flight. The draining pair has
  // lost its older block and is never valid.
  int unsigned boundaries = 0;
  int unsigned checked = 0;
  int unsigned deferred = 0;
  int unsigned late_boundaries = 0;

  always @(posedge clk_i) begin
    int unsigned age;
    int unsigned wrong;
    if (rst_ni && check_q) begin
      boundaries++;
      if (late_q) begin
        late_boundaries++;
        $display("syndrome check: groups still in flight at boundary %0d, pairs not compared",
                 boundaries);
      end else begin
        for (int unsigned pair = 0; pair < Slots; pair++) begin
          age = (int'(forming_q) + Slots - pair) % Slots;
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
            $display(
                "TEST FAILED: %0d stored syndromes of pair slot %0d differ from the window memory at boundary %0d",
                wrong, pair, boundaries);
            $fatal(1, "syndrome store differs from the window memory");
          end
        end
      end
    end
  end

  // Report every pass once its last group has retired
  // Groups of a pass all retire before the next pass reads, so the oldest open pass owns the
  // groups in flight and the router statistics of the cycle.
  localparam int unsigned MaxOpen = 4;

  typedef struct {
    int unsigned number;
    longint      start;
    longint      end_cycle;
    longint      last_issue;
    int unsigned issued;
    int unsigned groups;
    int unsigned hold;
    int unsigned extra;
    int unsigned skipped;
    int unsigned late;
  } pass_t;

  pass_t open_passes[$];
  longint cycle = 0;
  longint boundary_cycle = 0;
  int unsigned passes = 0;
  int unsigned summary_most = 0;
  int unsigned late_total = 0;

  always @(posedge clk_i) begin
    pass_t pass;
    int unsigned owner;
    int unsigned index;
    if (!rst_ni || pass_reset_fell) begin
      open_passes.delete();
      pass_reset_fell = 1'b0;
    end
    if (rst_ni) begin
      cycle++;
      if (boundary_i) begin
        passes++;
        pass = '{passes, cycle, 0, 0, 0, 0, 0, 0, 0, 0};
        open_passes.push_back(pass);
        boundary_cycle = cycle;
      end

      // Find the pass that owns the groups in the router
      owner = 0;
      foreach (open_passes[index]) begin
        if (open_passes[index].issued == open_passes[index].groups) owner = index + 1;
        else break;
      end
      if (owner >= open_passes.size()) owner = open_passes.size() - 1;

      if (open_passes.size() != 0) begin
        if (issue_i) begin
          open_passes[$].issued++;
          open_passes[$].last_issue = cycle - open_passes[$].start;
        end
        for (int unsigned count = 0; count < 32'(retire_i); count++) begin
          for (int unsigned index = 0; index < open_passes.size(); index++) begin
            if (open_passes[index].groups < open_passes[index].issued) begin
              open_passes[index].groups++;
              open_passes[index].end_cycle = cycle - open_passes[index].start;
              break;
            end
          end
        end
        if (hold_i) open_passes[owner].hold++;
        if (extra_i) open_passes[owner].extra++;
        if (skipped_inc_i != '0) begin
          index = open_passes.size() - 1;
          if (cycle - boundary_cycle < CutReportCycles && index > 0) index--;
          open_passes[index].skipped += int'(skipped_inc_i);
        end
        if (late_pass_i) begin
          open_passes[$].late++;
          late_total++;
        end
      end
      if (summary_valid_i && 32'(cycle - boundary_cycle) > summary_most) begin
        summary_most = 32'(cycle - boundary_cycle);
      end

      // Close the passes that are done and no longer collect skips
      while (open_passes.size() > 1 && open_passes[0].groups == open_passes[0].issued &&
             cycle - open_passes[1].start >= CutReportCycles) begin
        pass = open_passes.pop_front();
        if (pass.issued != 0 || pass.skipped != 0 || pass.late != 0) begin
          $display(
              "decode pass %0d: ends at cycle %0d, last issue at cycle %0d, %0d hold cycles, %0d extra cycles, %0d skipped groups, %0d late",
              pass.number, pass.end_cycle, pass.last_issue, pass.hold, pass.extra, pass.skipped,
              pass.late);
        end
      end
      if (open_passes.size() > MaxOpen) $fatal(1, "TEST FAILED: passes never close");
    end
  end

  final begin
    $display("syndrome check: %0d boundaries, %0d pairs compared, %0d left for queued flips",
             boundaries, checked, deferred);
    $display("late passes: %0d reported, %0d boundaries with groups in flight", late_total,
             late_boundaries);
    $display("pair summaries: at most %0d cycles after the boundary", summary_most);
  end

endmodule

// Follow every receive core
bind plm_rx_core plm_tb_syn_check u_syn_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .boundary_i     (u_decode.boundary_i),
    .forming_pair_i (u_ctrl.forming_pair_o),
    .pairs_i        (u_ctrl.pairs_o),
    .settled_i      (u_window_mem.settled_o),
    .arrive_upd_i   (u_decode.arrive_upd_i),
    .writeback_i    (u_decode.writeback),
    .upd_i          (u_decode.upd),
    .issue_i        (u_decode.issue),
    .retire_i       (u_decode.retire),
    .hold_i         (u_decode.router_hold_o),
    .extra_i        (u_decode.router_extra_o),
    .skipped_inc_i  (u_decode.skipped_inc_o),
    .late_pass_i    (u_decode.late_pass_o),
    .summary_valid_i(u_decode.summary_valid_o)
);
