// Window memory bank netlist testbench

`timescale 1ns / 1ps

module plm_wm_bank_netlist_tb;

  localparam int unsigned Slots = 8;
  localparam int unsigned SlotWords = 30;
  localparam int unsigned Words = Slots * SlotWords;
  localparam int unsigned HalfBits = 240;
  localparam int unsigned Bytes = HalfBits / 8;
  localparam int unsigned Ports = 4;
  localparam int unsigned EntryBits = 27;
  localparam int unsigned HalfRows = 960;
  localparam int unsigned DrainLimit = 2000;

  logic                       clk;
  logic                       rst_n;
  logic                       arrive_write;
  logic [                7:0] arrive_addr;
  logic [       HalfBits-1:0] arrive_data;
  logic                       read;
  logic [                7:0] read_addr;
  logic [       HalfBits-1:0] read_data;
  logic [Ports*EntryBits-1:0] flips;
  logic                       room;
  logic [          Slots-1:0] pending;
  logic [                7:0] corr_ones;
  logic [                7:0] corr_zeros;

  plm_wm_bank dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .arrive_write_i(arrive_write),
      .arrive_addr_i (arrive_addr),
      .arrive_data_i (arrive_data),
      .read_i        (read),
      .read_addr_i   (read_addr),
      .read_data_o   (read_data),
      .flip_i        (flips),
      .room_o        (room),
      .pending_o     (pending),
      .corr_ones_o   (corr_ones),
      .corr_zeros_o  (corr_zeros)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference of the bank contents and of the corrected-bit counts
  logic        [HalfBits-1:0] reference      [Words];
  int unsigned                expected_ones;
  int unsigned                expected_zeros;
  int unsigned                seen_ones;
  int unsigned                seen_zeros;
  int unsigned                errors;
  int unsigned                reads_checked;
  int unsigned                flips_sent;
  int unsigned                cycle;
  int                         random_state;
  int unsigned                rounds;

  // Read data is checked in the one cycle after its read
  logic                       check_pending;
  logic        [         7:0] check_addr;
  logic        [HalfBits-1:0] check_word;

  function automatic int unsigned draw(input int unsigned range);
    return $unsigned($random(random_state)) % range;
  endfunction

  function automatic logic [HalfBits-1:0] random_word();
    logic [HalfBits-1:0] word;
    for (int unsigned part = 0; part < HalfBits / 16; part++) begin
      word[part*16+:16] = 16'($random(random_state));
    end
    return word;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("MISMATCH cycle %0d %s", cycle, what);
  endtask

  // Check the read of the previous cycle and sum the counts, at each falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      if (check_pending) begin
        reads_checked++;
        if (read_data !== check_word) begin
          fail($sformatf(
               "read of address %0d: expected %h, seen %h", check_addr, check_word, read_data));
        end
      end
      if (^{corr_ones, corr_zeros} === 1'bx) begin
        fail("unknown corrected-bit count");
      end else begin
        seen_ones += corr_ones;
        seen_zeros += corr_zeros;
      end
      if (^{room, pending} === 1'bx) fail("unknown room or pending flag");
    end
  end

  // Drive one cycle: an arrival write or a read, and flips to the slots in flip_slots
  task automatic step(input logic do_write, input logic [7:0] write_addr, input logic do_read,
                      input logic [7:0] read_word, input logic [Slots-1:0] flip_slots,
                      input int unsigned flip_percent);
    logic [EntryBits-1:0] entry;
    int unsigned slot;
    int unsigned halfrow;
    int unsigned byte_index;
    logic [7:0] mask;
    int unsigned address;
    logic [HalfBits-1:0] word;
    arrive_write = do_write;
    arrive_addr = write_addr;
    arrive_data = random_word();
    read = do_read;
    read_addr = read_word;
    flips = '0;
    if (do_write) reference[write_addr] = arrive_data;

    // Fill the ports only while the bank has room
    if (room === 1'b1 && flip_slots != '0 && draw(100) < flip_percent) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (draw(4) != 0) begin
          do slot = draw(Slots); while (!flip_slots[slot]);
          halfrow = draw(HalfRows);
          byte_index = draw(Bytes);
          mask = 8'(draw(255) + 1);
          entry = {1'b1, 3'(slot), 10'(halfrow), 5'(byte_index), mask};
          flips[(Ports-1-port)*EntryBits+:EntryBits] = entry;
          address = slot * SlotWords + halfrow / 32;
          word = reference[address];
          for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
            if (mask[bit_index]) begin
              if (word[byte_index*8+bit_index]) expected_ones++;
              else expected_zeros++;
            end
          end
          word = word ^ (HalfBits'(mask) << (byte_index * 8));
          reference[address] = word;
          flips_sent++;
        end
      end
    end
    @(posedge clk);
    check_pending = do_read;
    check_addr = read_word;
    check_word = reference[read_word];
    @(negedge clk);
    cycle++;
  endtask

  task automatic idle_step();
    step(1'b0, 8'd0, 1'b0, 8'd0, '0, 0);
  endtask

  // Wait until the flips of the given slots are written back
  task automatic drain(input logic [Slots-1:0] slots);
    int unsigned waited;
    waited = 0;
    while ((pending & slots) != '0 && waited < DrainLimit) begin
      idle_step();
      waited++;
    end
    if ((pending & slots) != '0) fail($sformatf("flips of slots %b still pending", slots));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", random_state)) random_state = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
    errors = 0;
    reads_checked = 0;
    flips_sent = 0;
    expected_ones = 0;
    expected_zeros = 0;
    seen_ones = 0;
    seen_zeros = 0;
    cycle = 0;
    check_pending = 1'b0;
    arrive_write = 1'b0;
    arrive_addr = '0;
    arrive_data = '0;
    read = 1'b0;
    read_addr = '0;
    flips = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Fill every slot
    $display("netlist: filling %0d words", Words);
    for (int unsigned word = 0; word < Words; word++) step(1'b1, 8'(word), 1'b0, 8'd0, '0, 0);

    // Arrive into one slot and deliver another while the other six take flips
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned arriving;
      int unsigned delivering;
      int unsigned written;
      int unsigned delivered;
      logic [Slots-1:0] flip_slots;
      arriving   = round % Slots;
      delivering = (round + 1) % Slots;
      flip_slots = ~((Slots'(1) << arriving) | (Slots'(1) << delivering));
      drain((Slots'(1) << arriving) | (Slots'(1) << delivering));
      written   = 0;
      delivered = 0;
      while (written < SlotWords || delivered < SlotWords) begin
        int unsigned choice;
        choice = draw(3);
        if (choice == 0 && written < SlotWords) begin
          step(1'b1, 8'(arriving * SlotWords + written), 1'b0, 8'd0, flip_slots, 70);
          written++;
        end else if (choice == 1 && delivered < SlotWords) begin
          step(1'b0, 8'd0, 1'b1, 8'(delivering * SlotWords + delivered), flip_slots, 70);
          delivered++;
        end else begin
          step(1'b0, 8'd0, 1'b0, 8'd0, flip_slots, 70);
        end
      end
      $display("netlist: round %0d, %0d flips, %0d reads checked, %0d errors", round, flips_sent,
               reads_checked, errors);
    end

    // Drain and read back every word
    drain('1);
    repeat (8) idle_step();
    for (int unsigned word = 0; word < Words; word++) step(1'b0, 8'd0, 1'b1, 8'(word), '0, 0);
    repeat (2) idle_step();
    if (seen_ones != expected_ones || seen_zeros != expected_zeros) begin
      fail($sformatf(
           "corrected ones %0d zeros %0d, expected %0d and %0d",
           seen_ones,
           seen_zeros,
           expected_ones,
           expected_zeros
           ));
    end
    $display("netlist: corrected ones %0d zeros %0d, expected %0d and %0d", seen_ones, seen_zeros,
             expected_ones, expected_zeros);
    $display("netlist: compared %0d reads, %0d flips, %0d mismatches", reads_checked, flips_sent,
             errors);
    if (errors == 0 && reads_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
