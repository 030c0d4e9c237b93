// Receive core loopback testbench

`include "plm_assert.svh"

module tb_plm_rx_core;

  import plm_pkg::*;

  localparam int unsigned HALF_PERIOD = 1110;
  localparam int unsigned BLOCK_BITS = PLM_N * PLM_N;
  localparam int unsigned LATENCY_LIMIT = 3375;
  localparam int unsigned RESET_EDGES = 16;
  localparam logic [31:0] CTRL_TX_RESET = 32'h1;
  localparam logic [31:0] CTRL_RX_RESET = 32'h2;
  localparam logic [31:0] CNT_SNAPSHOT = 32'h1;
  localparam int unsigned PREV_WORDS_LSB = 28;

  typedef logic [PLM_W-1:0] word_t;

  // Options
  int unsigned seed = 1;
  int unsigned code = 0;
  int unsigned offset = 0;
  int unsigned gap_percent = 0;
  int unsigned gap_burst = 1;
  int unsigned client_percent = 100;
  int unsigned blocks = 24;
  int unsigned reset_block = 0;
  int unsigned reset_cycles = 100;
  int unsigned passes = 0;
  int unsigned passes_block = 0;
  int unsigned passes_next = 0;
  int unsigned passes_every = 0;
  int unsigned ber_ppm = 0;
  int unsigned error_first = 8;
  int unsigned error_last = 0;
  int unsigned burst_frame = 0;
  int unsigned edit_frame = 0;
  int edit_bits = 0;
  int unsigned edit2_frame = 0;
  int edit2_bits = 0;
  int unsigned blank_frame = 0;
  int unsigned flagged = 0;
  int unsigned slips = 0;
  int unsigned latency_words = 0;
  int unsigned latency_cycles = 0;
  bit verbose = 1'b0;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint edge_count = 0;

  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Device under test
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [PLM_APB_AW-1:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq;
  logic tx_client_tvalid = 1'b0;
  word_t tx_client_tdata = '0;
  logic tx_client_tready;
  logic tx_line_valid;
  word_t tx_line_data;
  logic rx_line_valid = 1'b0;
  word_t rx_line_data = '0;
  logic rx_client_tvalid;
  word_t rx_client_tdata;
  logic rx_client_tuser;
  logic rx_client_tlast;

  plm_fec_top u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .apb_psel_i        (apb_psel),
      .apb_penable_i     (apb_penable),
      .apb_pwrite_i      (apb_pwrite),
      .apb_paddr_i       (apb_paddr),
      .apb_pwdata_i      (apb_pwdata),
      .apb_pstrb_i       (4'hF),
      .apb_pprot_i       (3'h0),
      .apb_pready_o      (apb_pready),
      .apb_prdata_o      (apb_prdata),
      .apb_pslverr_o     (apb_pslverr),
      .irq_o             (irq),
      .tx_client_tvalid_i(tx_client_tvalid),
      .tx_client_tdata_i (tx_client_tdata),
      .tx_client_tready_o(tx_client_tready),
      .tx_line_valid_o   (tx_line_valid),
      .tx_line_data_o    (tx_line_data),
      .rx_line_valid_i   (rx_line_valid),
      .rx_line_data_i    (rx_line_data),
      .rx_client_tvalid_o(rx_client_tvalid),
      .rx_client_tdata_o (rx_client_tdata),
      .rx_client_tuser_o (rx_client_tuser),
      .rx_client_tlast_o (rx_client_tlast)
  );

  // Seeded random numbers
  longint unsigned random_state = 64'h1;

  function automatic logic [31:0] random32();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return 32'((random_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic bit chance(int unsigned percent);
    return (random32() % 100) < percent;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int part = 0; part < PLM_W / 32; part++) word[32*part+:32] = random32();
    return word;
  endfunction

  // Count errors and stop on too many
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at edge %0d: %s", edge_count, message);
    if (errors >= 10) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  // APB access, the read data is taken at the completing edge
  logic [31:0] apb_captured;

  always @(posedge clk) if (apb_psel && apb_penable) apb_captured <= apb_prdata;

  task automatic apb_access(input bit write, input logic [PLM_APB_AW-1:0] address,
                            input logic [31:0] data, output logic [31:0] read_data,
                            output longint done_edge);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = data;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    done_edge = edge_count;
    #1;
    if (!apb_pready) fail("pready low in an access");
    read_data = apb_captured;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_reg(input logic [PLM_APB_AW-1:0] address, input logic [31:0] data);
    logic [31:0] unused_data;
    longint unused_edge;
    apb_access(1'b1, address, data, unused_data, unused_edge);
  endtask

  task automatic read_reg(input logic [PLM_APB_AW-1:0] address, output logic [31:0] data);
    longint unused_edge;
    apb_access(1'b0, address, 32'h0, data, unused_edge);
  endtask

  // Client source, started once the transmitter runs in the chosen code
  bit client_enable = 1'b0;
  word_t sent[$];
  int unsigned sent_index[word_t];

  always @(posedge clk) begin
    if (rst_n && tx_client_tvalid && tx_client_tready) begin
      sent_index[tx_client_tdata] = sent.size();
      sent.push_back(tx_client_tdata);
    end
    if (!rst_n || !client_enable) begin
      tx_client_tvalid <= 1'b0;
    end else if (!tx_client_tvalid || tx_client_tready) begin
      tx_client_tvalid <= chance(client_percent);
      tx_client_tdata  <= random_word();
    end
  end

  // Record the word count of every transmitted frame from copy 1 of the next frame
  longint tx_words = 0;
  int unsigned frame_words[$];
  longint frame_first[$];

  always @(posedge clk) begin
    if (rst_n && tx_line_valid) begin
      if (tx_words % PLM_WORDS == 0 && tx_words != 0) begin
        frame_words.push_back(int'(tx_line_data[PLM_AW_BITS+PREV_WORDS_LSB+:PLM_SLOT_CNT_W]));
        if (verbose) begin
          $display("edge %0d: line word %0d starts a frame, alignment %016h, copy %016h",
                   edge_count, tx_words, tx_line_data[PLM_AW_BITS-1:0],
                   tx_line_data[PLM_AW_BITS+:PLM_FF_BITS]);
        end
        frame_first.push_back(
            (frame_first.size() == 0) ? 0 : frame_first[$] + longint'(frame_words[$-1]));
      end
      tx_words <= tx_words + 1;
    end
  end

  // Add channel errors to the transmitted line
  // Errors go only into frames error_first to error_last, so the lock block
  // and its neighbour stay clean and every corrupted block is decoded and
  // delivered before the run ends. The gap to the next error is geometric.
  longint error_gap = -1;
  longint errors_to_one = 0;
  longint errors_to_zero = 0;

  function automatic longint next_error_gap();
    real uniform;
    uniform = (real'(random32()) + 1.0) / 4294967297.0;
    return longint'($floor($ln(uniform) / $ln(1.0 - real'(ber_ppm) * 1.0e-6)));
  endfunction

  function automatic word_t add_errors(word_t data, longint word_number);
    longint frame_number;
    word_t  mask;
    mask = '0;
    frame_number = word_number / PLM_WORDS;
    if (burst_frame != 0 && frame_number == burst_frame && word_number % PLM_WORDS == PLM_WORDS / 2)
      mask = '1;
    // Blank the alignment words of four frames, which loses lock
    if (blank_frame != 0 && frame_number >= blank_frame && frame_number < blank_frame + 4 &&
        word_number % PLM_WORDS == 0) begin
      mask[15:0] = '1;
      return data ^ mask;
    end
    if (ber_ppm != 0 && frame_number >= error_first && frame_number <= error_last) begin
      if (error_gap < 0) error_gap = next_error_gap();
      while (error_gap < PLM_W) begin
        mask[error_gap] = 1'b1;
        error_gap += next_error_gap() + 1;
      end
      error_gap -= PLM_W;
    end
    for (int unsigned bit_index = 0; bit_index < PLM_W; bit_index++) begin
      if (mask[bit_index]) begin
        if (data[bit_index]) errors_to_zero++;
        else errors_to_one++;
      end
    end
    return data ^ mask;
  endfunction

  // Loop the line back through a bit-offset gearbox and a gap queue
  // Up to two edits drop (positive) or insert (negative) bits in the middle of
  // a frame, which slips the line or, for more than 8 bits, loses lock.
  localparam int unsigned GearBits = 3 * PLM_W;
  bit line_stop = 1'b0;
  word_t line_queue[$];
  logic [GearBits-1:0] gear_bits = '0;
  int gear_count = -1;
  longint rx_words = 0;
  longint rx_word_edge[$];
  longint queued_words = 0;
  longint line_idle = 0;
  int unsigned gap_left = 0;

  function automatic int edit_at(longint word_number);
    if (edit_frame != 0 && word_number == longint'(edit_frame) * PLM_WORDS + PLM_WORDS / 2)
      return edit_bits;
    if (edit2_frame != 0 && word_number == longint'(edit2_frame) * PLM_WORDS + PLM_WORDS / 2)
      return edit2_bits;
    return 0;
  endfunction

  // Receive stream offset of a frame after the edits before it
  function automatic longint frame_offset(int unsigned frame);
    longint shift;
    shift = offset;
    if (edit_frame != 0 && frame > edit_frame) shift -= edit_bits;
    if (edit2_frame != 0 && frame > edit2_frame) shift -= edit2_bits;
    return shift;
  endfunction

  always @(posedge clk) begin
    if (rst_n && tx_line_valid) begin
      word_t corrupted;
      logic [GearBits-1:0] next_bits;
      int next_count;
      int edit;
      corrupted = add_errors(tx_line_data, tx_words);
      next_count = (gear_count < 0) ? int'(offset) : gear_count;
      next_bits = gear_bits | (GearBits'(corrupted) << next_count);
      next_count += PLM_W;
      edit = edit_at(tx_words);
      if (edit > 0) begin
        next_bits = next_bits >> edit;
        next_count -= edit;
      end else if (edit < 0) begin
        next_bits = (next_bits << -edit) | (GearBits'(random_word()) & ((GearBits'(1) << -edit) - 1));
        next_count += -edit;
      end
      while (next_count >= PLM_W) begin
        line_queue.push_back(next_bits[PLM_W-1:0]);
        queued_words++;
        next_bits = next_bits >> PLM_W;
        next_count -= PLM_W;
      end
      gear_bits <= next_bits;
      gear_count <= next_count;
    end
    if (rx_line_valid) begin
      rx_word_edge.push_back(edge_count);
      rx_words <= rx_words + 1;
    end
    // Count idle cycles once the line has started, which include the word that a long drop removes
    if (!rx_line_valid && rx_words != 0 && !line_stop) line_idle++;
    // A gap lasts 1 to gap_burst cycles
    if (gap_left == 0 && chance(gap_percent)) begin
      gap_left = (gap_burst > 1) ? 1 + random32() % gap_burst : 1;
    end
    if (line_queue.size() != 0 && !line_stop && gap_left == 0) begin
      rx_line_valid <= 1'b1;
      rx_line_data  <= line_queue.pop_front();
    end else begin
      rx_line_valid <= 1'b0;
      if (gap_left != 0) gap_left--;
    end
  end

  // Line word of the receive stream that carries the last bit of a client word
  function automatic longint last_bit_word(int unsigned frame, int unsigned slot);
    int unsigned row_bits;
    longint position;
    longint row;
    longint column;
    row_bits = (code == 1) ? PLM_INFO_T4 : PLM_INFO_T3;
    position = PLM_OH_BITS + PLM_W * slot + PLM_W - 1;
    row = position / row_bits;
    column = position % row_bits;
    return (longint'(frame) * BLOCK_BITS + row * PLM_N + column + frame_offset(frame)) / PLM_W;
  endfunction

  // Check the received client stream
  int unsigned slots;
  bit synced = 1'b0;
  int unsigned expect_index = 0;
  int unsigned frame = 0;
  int unsigned block_words = 0;
  bit block_bad = 1'b0;
  int unsigned good_blocks = 0;
  int unsigned good_words = 0;
  int unsigned bad_blocks = 0;
  int unsigned bad_after_sync = 0;
  bit block_marked = 1'b0;
  int unsigned block_first = 0;
  int unsigned block_bits = 0;
  int unsigned block_wrong_words = 0;
  int unsigned failed_blocks = 0;
  longint failed_bits = 0;
  string failed_list = "";
  longint latency_min = 64'h7FFF_FFFF_FFFF;
  longint latency_max = 0;
  bit in_reset = 1'b0;
  bit resync = 1'b0;
  int last_frame = -1;
  string block_list = "";
  longint timed_word[$];
  longint timed_edge[$];

  function automatic bit find_frame(int unsigned index, inout int unsigned found);
    for (int unsigned candidate = 0; candidate < frame_first.size(); candidate++) begin
      if (frame_first[candidate] == index && frame_words[candidate] != 0) begin
        found = candidate;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Time a word of an unmarked block by its slot
  function automatic void time_word(int unsigned slot);
    longint latency;
    latency = edge_count - rx_word_edge[last_bit_word(frame, slot)];
    timed_word.push_back(last_bit_word(frame, slot));
    timed_edge.push_back(edge_count);
    if (verbose) begin
      $display("edge %0d: frame %0d slot %0d from line word %0d, latency %0d", edge_count, frame,
               slot, last_bit_word(frame, slot), latency);
    end
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
  endfunction

  // Place a block that is delivered as it stands in the sent stream
  function automatic void start_frame();
    if (!find_frame(expect_index, frame)) begin
      fail($sformatf("block starting with word %0d does not start a frame", expect_index));
    end
    if (int'(frame) <= last_frame) fail($sformatf("frame %0d delivered again", frame));
    last_frame = int'(frame);
    block_first = expect_index;
  endfunction

  function automatic void check_word(word_t data, bit user, bit last);
    int unsigned slot;
    if (block_words == 0) begin
      block_bad = user;
      // Blocks flagged before the stream is found, or on a line that slips or loses lock, are
      // taken as marked. Any other flagged block is delivered as it stands.
      block_marked = user && (!synced || resync);
      block_bits = 0;
      block_wrong_words = 0;
      if (user) begin
        bad_blocks++;
        if (synced) bad_after_sync++;
      end
      if (user && !block_marked) start_frame();
    end else if (user != block_bad) begin
      fail("tuser changes within a block");
    end

    if (block_marked) begin
      if (data != '0) fail("word of a marked block is not zero");
    end else if (user) begin
      // Count the differing bits of the payload slots, and pass over fill slots of a block
      // whose count was not trusted
      slot = block_words;
      if (slot < frame_words[frame]) begin
        if (expect_index >= sent.size()) begin
          fail($sformatf("word %0d was never sent", expect_index));
        end else if (data != sent[expect_index]) begin
          block_bits += $countones(data ^ sent[expect_index]);
          block_wrong_words++;
        end
        expect_index++;
      end
      time_word(slot);
    end else begin
      if (!synced) begin
        if (!sent_index.exists(data)) begin
          fail("received word was never sent");
          return;
        end
        expect_index = sent_index[data];
        synced = 1'b1;
        $display("edge %0d: first good word is client word %0d", edge_count, expect_index);
      end
      if (block_words == 0) start_frame();
      if (expect_index >= sent.size() || data != sent[expect_index]) begin
        fail($sformatf("word %0d differs from the sent word", expect_index));
      end
      slot = expect_index - int'(frame_first[frame]);
      time_word(slot);
      expect_index++;
      good_words++;
    end

    block_words++;
    if (last) begin
      if (block_marked && block_words != slots) begin
        fail($sformatf("marked block has %0d words, expected %0d", block_words, slots));
      end
      if (user && !block_marked) begin
        // A block without a trustworthy count is delivered with all its slots
        if (block_words != frame_words[frame] && block_words != slots) begin
          fail($sformatf("flagged block of frame %0d has %0d words, expected %0d or %0d", frame,
                         block_words, frame_words[frame], slots));
        end
        expect_index = block_first + frame_words[frame];
        failed_blocks++;
        failed_bits += block_bits;
        failed_list = {failed_list, $sformatf(" %0d", frame)};
        $display("edge %0d: frame %0d flagged after start-up, %0d words of %0d, %0d bits differ in %0d words",
                 edge_count, frame, block_words, frame_words[frame], block_bits,
                 block_wrong_words);
      end
      if (!user && block_words != frame_words[frame]) begin
        fail(
            $sformatf(
            "block of frame %0d has %0d words, expected %0d", frame, block_words, frame_words[frame]
            ));
      end
      if (!user) good_blocks++;
      block_list = {block_list, block_marked ? " x" : user ? $sformatf(" x%0d", frame) :
                                                           $sformatf(" %0d", frame)};
      // Marked blocks after a slip or loss stand for frames whose words are lost
      if (block_marked && resync) synced = 1'b0;
      block_words = 0;
    end
  endfunction

  // Find N and C such that every timed word leaves C cycles after the valid
  // line word N words after the one carrying its last payload bit
  function automatic void fit_latency();
    int unsigned fits = 0;
    longint first_cycles = 0;
    for (longint words = 3000; words <= 3375; words++) begin
      bit fit;
      longint cycles;
      fit = timed_word.size() != 0;
      cycles = 0;
      for (int unsigned index = 0; index < timed_word.size() && fit; index++) begin
        if (timed_word[index] + words >= rx_word_edge.size()) begin
          fit = 1'b0;
        end else if (index == 0) begin
          cycles = timed_edge[0] - rx_word_edge[timed_word[0]+words];
        end else if (timed_edge[index] - rx_word_edge[timed_word[index]+words] != cycles) begin
          fit = 1'b0;
        end
      end
      if (fit) begin
        if (fits == 0 || verbose) $display("latency fits N = %0d words, C = %0d cycles", words, cycles);
        if (words + cycles > LATENCY_LIMIT)
          fail($sformatf("latency fits N = %0d, C = %0d, above %0d cycles", words, cycles,
                         LATENCY_LIMIT));
        if (fits == 0) first_cycles = cycles;
        fits++;
        if (latency_words != 0 && (words != latency_words || cycles != latency_cycles))
          fail($sformatf("latency fits N = %0d, C = %0d, expected N = %0d, C = %0d", words, cycles,
                         latency_words, latency_cycles));
      end
    end
    $display("latency form fits %0d values of N", fits);
    if (fits == 0) fail("no N and C fit the latency of every timed word");
    if (latency_words != 0 && fits == 0) fail("expected latency form not met");
  endfunction

  always @(posedge clk) begin
    if (rst_n && rx_client_tvalid) begin
      if (in_reset) fail("client word during receive reset");
      check_word(rx_client_tdata, rx_client_tuser, rx_client_tlast);
    end
  end

  // Follow the decode passes
  longint pass_start = 0;
  longint pass_cycles = 0;
  longint pass_hold = 0;
  longint pass_extra = 0;
  longint longest_pass = 0;
  longint most_hold = 0;
  longint most_extra = 0;
  longint skipped_groups = 0;
  longint late_passes = 0;
  bit pass_was_busy = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_rx_core.u_decode.boundary_i) begin
        pass_start = edge_count;
        pass_hold  = 0;
        pass_extra = 0;
      end
      if (u_dut.u_rx_core.u_decode.router_hold_o) pass_hold++;
      if (u_dut.u_rx_core.u_decode.router_extra_o) pass_extra++;
      if (pass_was_busy && !u_dut.u_rx_core.u_decode.pass_busy_o) begin
        pass_cycles = edge_count - pass_start;
        if (pass_cycles > longest_pass) longest_pass = pass_cycles;
        if (pass_hold > most_hold) most_hold = pass_hold;
        if (pass_extra > most_extra) most_extra = pass_extra;
      end
      pass_was_busy = u_dut.u_rx_core.u_decode.pass_busy_o;
      skipped_groups += longint'(u_dut.u_rx_core.u_decode.skipped_inc_o);
      late_passes += longint'(u_dut.u_rx_core.u_decode.late_pass_o);
    end
  end

`ifdef PLM_TB_LOOP_PROBES
  // Follow the bank FIFOs and the store read ports of the newest pair
  // The probes read inside the banks, so only the long runs, which build the core flat, define them.
  localparam int unsigned ProbeBanks = 32;
  localparam int unsigned ProbeMacros = 2;

  logic [ProbeBanks-1:0][7:0] probe_store_fill;
  logic [ProbeBanks-1:0][7:0] probe_flip_fill;
  logic [ProbeBanks-1:0][ProbeMacros-1:0] probe_read;

  for (genvar bank = 0; bank < ProbeBanks; bank++) begin : g_probe
    assign probe_store_fill[bank] = 8'(u_dut.u_rx_core.u_decode.u_store.g_bank[bank].u_bank.fill_q);
    assign probe_flip_fill[bank] =
        8'(u_dut.u_rx_core.u_window_mem.gen_bank[bank].u_bank.u_queue.count_q);
    assign probe_read[bank] = u_dut.u_rx_core.u_decode.u_store.g_bank[bank].u_bank.read_en;
  end

  int unsigned deepest_store_fill = 0;
  int unsigned deepest_flip_fill = 0;
  longint newest_cycles = 0;
  longint newest_reads[ProbeBanks][ProbeMacros];
  longint pending_cycles = 0;
  longint pending_reads[ProbeBanks][ProbeMacros];
  logic [2:0] probe_forming = '0;
  bit newest_started = 1'b0;

  // Count the read cycles of each macro while the newest pair issues
  // The window of a pass runs from the newest pair's first issue to its last one, so the
  // cycles after its last issue are dropped at the next boundary.
  always @(posedge clk) begin
    if (rst_n) begin
      bit newest_issue;
      for (int unsigned bank = 0; bank < ProbeBanks; bank++) begin
        if (probe_store_fill[bank] > deepest_store_fill) deepest_store_fill = probe_store_fill[bank];
        if (probe_flip_fill[bank] > deepest_flip_fill) deepest_flip_fill = probe_flip_fill[bank];
      end
      if (u_dut.u_rx_core.u_decode.boundary_i) begin
        probe_forming = 3'(u_dut.u_rx_core.u_decode.forming_pair_i);
        newest_started = 1'b0;
        pending_cycles = 0;
        foreach (pending_reads[bank, macro]) pending_reads[bank][macro] = 0;
      end
      newest_issue = u_dut.u_rx_core.u_decode.issue &&
          3'(u_dut.u_rx_core.u_decode.issue_slot) == probe_forming - 3'd1;
      if (newest_issue) newest_started = 1'b1;
      if (newest_started) begin
        pending_cycles++;
        foreach (pending_reads[bank, macro]) begin
          pending_reads[bank][macro] += longint'(probe_read[bank][macro]);
        end
      end
      if (newest_issue) begin
        newest_cycles += pending_cycles;
        pending_cycles = 0;
        foreach (pending_reads[bank, macro]) begin
          newest_reads[bank][macro] += pending_reads[bank][macro];
          pending_reads[bank][macro] = 0;
        end
      end
    end
  end

  // Report the deepest FIFOs and the read-port load
  function automatic void report_loop_probes();
    real busiest;
    real total;
    busiest = 0.0;
    total = 0.0;
    for (int unsigned bank = 0; bank < ProbeBanks; bank++) begin
      for (int unsigned macro = 0; macro < ProbeMacros; macro++) begin
        real load;
        load = newest_cycles == 0 ? 0.0 : 100.0 * real'(newest_reads[bank][macro]) / real'(newest_cycles);
        total += load;
        if (load > busiest) busiest = load;
      end
    end
    $display("loop probes: deepest store bank FIFO %0d of %0d, flip FIFO %0d of %0d",
             deepest_store_fill, plm_rx_decode_pkg::PLM_UPD_FIFO_DEPTH, deepest_flip_fill,
             plm_rx_decode_pkg::PLM_FLIP_FIFO_DEPTH);
    $display("loop probes: store read ports busy while the newest pair issues, mean %.1f %%, busiest macro %.1f %%, over %0d cycles",
             total / real'(ProbeBanks * ProbeMacros), busiest, newest_cycles);
    if (newest_cycles == 0) fail("loop probes saw no issue of the newest pair");
  endfunction
`endif

  // Receive soft reset in mid-traffic
  task automatic receive_reset();
    logic [31:0] data;
    longint done_edge;
    longint end_edge;
    $display("edge %0d: receive soft reset", edge_count);
    write_reg(PLM_REG_CTRL, CTRL_RX_RESET);
    in_reset = 1'b1;
    repeat (reset_cycles) @(posedge clk);

    // The reset ends at the edge after the clearing write
    apb_access(1'b1, PLM_REG_CTRL, 32'h0, data, done_edge);
    end_edge = done_edge + 1;
    apb_access(1'b0, PLM_REG_RX_STATUS, 32'h0, data, done_edge);
    if (done_edge != end_edge + 1) fail("status read did not complete in the first cycle");
    if (!rx_line_valid) fail("no line word after the reset");
    if (data != '0) fail($sformatf("RX_STATUS %08h right after the reset", data));
    in_reset = 1'b0;

    // Words of the old window are gone, so look for the stream again
    synced = 1'b0;
    block_words = 0;
    $display("edge %0d: receive reset ended at edge %0d", edge_count, end_edge);
  endtask

  logic [31:0] corr_ones;
  logic [31:0] corr_zeros;

  initial begin
    logic [31:0] data;
    longint line_target;
    bit decoding;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("code=%d", code));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("gap_percent=%d", gap_percent));
    void'($value$plusargs("gap_burst=%d", gap_burst));
    void'($value$plusargs("client_percent=%d", client_percent));
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("reset_block=%d", reset_block));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("passes=%d", passes));
    void'($value$plusargs("passes_block=%d", passes_block));
    void'($value$plusargs("passes_next=%d", passes_next));
    void'($value$plusargs("passes_every=%d", passes_every));
    void'($value$plusargs("ber_ppm=%d", ber_ppm));
    void'($value$plusargs("error_first=%d", error_first));
    void'($value$plusargs("burst_frame=%d", burst_frame));
    void'($value$plusargs("edit_frame=%d", edit_frame));
    void'($value$plusargs("edit_bits=%d", edit_bits));
    void'($value$plusargs("edit2_frame=%d", edit2_frame));
    void'($value$plusargs("edit2_bits=%d", edit2_bits));
    void'($value$plusargs("blank_frame=%d", blank_frame));
    void'($value$plusargs("slips=%d", slips));
    void'($value$plusargs("latency_words=%d", latency_words));
    void'($value$plusargs("latency_cycles=%d", latency_cycles));
    resync = edit_frame != 0 || blank_frame != 0;
    flagged = (reset_block != 0) ? 2 : 1;
    void'($value$plusargs("flagged=%d", flagged));
    error_last = (blocks > 12) ? blocks - 12 : 0;
    void'($value$plusargs("error_last=%d", error_last));
    verbose = $test$plusargs("verbose");
    random_state = 64'h9E37_79B9_7F4A_7C15 * longint'(seed + 1);
    if ($test$plusargs("random_offset")) offset = 1 + random32() % (PLM_W - 1);
    slots = (code == 1) ? PLM_SLOTS_T4 : PLM_SLOTS_T3;
    $display("code T%0d, offset %0d, gaps %0d%%, client rate %0d%%, %0d blocks, seed %0d",
             (code == 1) ? 4 : 3, offset, gap_percent, client_percent, blocks, seed);
    $display("passes %0d, bit error rate %0d ppm in frames %0d to %0d, burst in frame %0d", passes,
             ber_ppm, error_first, error_last, burst_frame);
    $display("edits of %0d bits in frame %0d and %0d bits in frame %0d, blanked frame %0d",
             edit_bits, edit_frame, edit2_bits, edit2_frame, blank_frame);

    // Assert the reset with an edge before the first clock, so every flop and RAM
    // enable is cleared before the macros sample their ports
    // It falls twice because the soft-reset nets inside the block start from random values,
    // and a net that is already low at the first fall gives the asynchronous reset no event.
    #1 rst_n = 1'b0;
    #1 rst_n = 1'b1;
    #1 rst_n = 1'b0;

    // Hold the reset long enough that assertions looking back never see the power-up state
    repeat (RESET_EDGES) @(posedge clk);
    #1 rst_n = 1'b1;

    // Start the transmitter in the chosen code
    write_reg(PLM_REG_CTRL, CTRL_TX_RESET);
    write_reg(PLM_REG_TX_CODE_NEXT, 32'(code));
    write_reg(PLM_REG_RX_PASSES, 32'(passes));
    write_reg(PLM_REG_CTRL, 32'h0);
    client_enable = 1'b1;
    decoding = passes != 0;

    for (int unsigned block = 1; block <= blocks; block++) begin
      repeat (PLM_WORDS) @(posedge clk);
      if (block == reset_block) receive_reset();
      // Step RX_PASSES through 0 to 5, or change it once
      if (passes_every != 0 && block % passes_every == 0) begin
        passes_block = block;
        passes_next  = (passes + 1) % (PLM_WIN_PAIRS + 1);
      end
      if (block == passes_block) begin
        $display("edge %0d: RX_PASSES %0d", edge_count, passes_next);
        write_reg(PLM_REG_RX_PASSES, 32'(passes_next));
        passes = passes_next;
        if (passes != 0) decoding = 1'b1;
      end
      if (block % 4 == 0) begin
        $display("edge %0d: block %0d, %0d good blocks, %0d flagged blocks, %0d good words",
                 edge_count, block, good_blocks, bad_blocks, good_words);
      end
    end

    // Wait for the line words of every frame sent so far
    // Long gaps let the receive line fall many blocks behind the transmitter,
    // and the flag and counter checks need those frames received.
    line_target = queued_words;
    $display("edge %0d: %0d line words queued, %0d received, %0d idle cycles", edge_count,
             line_target, rx_words, line_idle);
    wait (rx_words >= line_target);
    $display("edge %0d: line words of every frame received", edge_count);

    // Compare the hardware counters and status
    read_reg(PLM_REG_RX_STATUS, data);
    if (data[0] != 1'b1) fail("receiver not locked at the end");
    if (data[1] != code[0]) fail("RX_STATUS code differs from the sent code");
    if (data[6:4] != 3'(passes)) fail($sformatf("RX_STATUS passes in effect %0d", data[6:4]));

    // Stop the line and let the last flips land
    client_enable = 1'b0;
    line_stop = 1'b1;
    repeat (2 * PLM_WORDS) @(posedge clk);
    write_reg(PLM_REG_CNT_CTRL, CNT_SNAPSHOT);
    read_reg(PLM_REG_CNT_CORR_ONES, corr_ones);
    read_reg(PLM_REG_CNT_CORR_ZEROS, corr_zeros);
    read_reg(PLM_REG_CNT_FAILED_CW, data);
    $display(
        "decode: longest pass %0d cycles, most router hold and extra cycles in a pass %0d and %0d, %0d skipped groups, %0d late passes",
        longest_pass, most_hold, most_extra, skipped_groups, late_passes);
`ifdef PLM_TB_LOOP_PROBES
    report_loop_probes();
`endif
    $display(
        "channel: %0d errors to one, %0d to zero; RX_CNT_CORR_ONES %0d, RX_CNT_CORR_ZEROS %0d, RX_CNT_FAILED_CW %0d",
        errors_to_one, errors_to_zero, corr_ones, corr_zeros, data);
    if (data != 0) fail("failed codewords counted");
    read_reg(PLM_REG_CNT_SKIPPED, data);
    if (data != skipped_groups)
      fail($sformatf("RX_CNT_SKIPPED %0d, decoder reported %0d", data, skipped_groups));
    if (skipped_groups != 0) fail("groups skipped");
    read_reg(PLM_REG_CNT_LATE_PASSES, data);
    if (data != late_passes)
      fail($sformatf("RX_CNT_LATE_PASSES %0d, decoder reported %0d", data, late_passes));
    if (late_passes != 0) fail("late passes");
    // A bit that is flipped back later counts once in each counter, so only the
    // difference and the lower bounds are exact
    // Blocks taken across a slip or loss are decoded before they are flushed,
    // so the counters match the channel on lines that keep lock only. Without
    // any pass nothing is flipped at all.
    if (!decoding) begin
      if (corr_ones != 0 || corr_zeros != 0) fail("bits corrected while RX_PASSES was 0");
    end else if (resync) begin
      $display("corrected-bit counters not compared, the line slips or loses lock");
    end else if (longint'(corr_ones) < errors_to_one || longint'(corr_zeros) < errors_to_zero ||
        longint'(corr_ones) - longint'(corr_zeros) != errors_to_one - errors_to_zero) begin
      fail("corrected-bit counters do not match the channel errors");
    end
    read_reg(PLM_REG_CNT_BAD_BLOCKS, data);
    if (data != bad_blocks)
      fail($sformatf("RX_CNT_BAD_BLOCKS %0d, testbench saw %0d", data, bad_blocks));
    read_reg(PLM_REG_CNT_SLIPS, data);
    if (data != slips) fail($sformatf("RX_CNT_SLIPS %0d, expected %0d", data, slips));

    $display("%0d good blocks, %0d flagged blocks (%0d after the first good word), %0d good words",
             good_blocks, bad_blocks, bad_after_sync, good_words);
    $display("delivered blocks (x marked, x and frame flagged as it stands):%s", block_list);
    $display("latency %0d to %0d cycles from the line word with the last payload bit", latency_min,
             latency_max);
    $display("failed blocks after start-up: %0d, frames%s, %0d payload bits differ in them",
             failed_blocks, (failed_blocks == 0) ? " none" : failed_list, failed_bits);
    if (good_blocks < 3) fail("fewer than 3 good blocks delivered");
    if (bad_blocks - failed_blocks != flagged)
      fail($sformatf("%0d marked blocks, expected %0d", bad_blocks - failed_blocks, flagged));
    if (failed_blocks != 0) begin
      fail($sformatf("%0d blocks failed after start-up, where the residual-error target allows none in 400 consecutive blocks",
                     failed_blocks));
    end
    fit_latency();
    // Gaps stretch the latency in cycles, so it is constant on a continuous line only
    if (line_idle == 0 && latency_max > LATENCY_LIMIT) fail("latency above 3375 cycles");
    if (line_idle == 0 && latency_min != latency_max) begin
      fail("latency not constant on a continuous line");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
