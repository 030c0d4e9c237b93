// Receive link tests: switches, slips, loss and relock, line gaps

localparam longint LINK_FRAME_BITS = longint'(PLM_N) * longint'(PLM_N);
localparam int unsigned LINK_CODE_BIT = 16;
localparam int unsigned LINK_CRC_LSB = PLM_CRC_DATA_BITS;
localparam int unsigned LINK_JUMP_BITS = 20;
localparam int unsigned LINK_GRID = 5;

// RX_STATUS and TX_STATUS fields
localparam int unsigned LINK_RX_CODE = 1;
localparam int unsigned LINK_RX_SWITCH_SEEN = 2;
localparam int unsigned LINK_RX_DISAGREE = 3;
localparam int unsigned LINK_TX_CODE = 2;
localparam int unsigned LINK_TX_NEXT_CODE = 3;
localparam int unsigned LINK_TX_TO_GO_LSB = 4;
localparam int unsigned LINK_TX_TO_GO_BITS = 11;

// Output stream shift of the transmitted frames, the channel offset plus the net slips so far
longint link_shift = 0;
int unsigned link_slips = 0;
int unsigned link_start_offset = 0;
int unsigned link_unlocked_reads = 0;
bit link_seen_lock = 1'b0;

// Output stream bit that carries a bit of a transmitted frame
function automatic longint link_bit(longint frame, longint in_frame);
  return frame * LINK_FRAME_BITS + in_frame + link_shift;
endfunction

function automatic longint link_word(longint frame, longint in_frame);
  return link_bit(frame, in_frame) / PLM_W;
endfunction

// Schedule single-bit slips at output stream bits
function automatic void link_drop(longint position);
  u_channel.drop_bit(position);
  link_shift--;
  link_slips++;
  $display("[%0d] slip: bit %0d (word %0d, bit %0d) dropped", edge_count, position,
           position / PLM_W, position % PLM_W);
endfunction

function automatic void link_insert(longint position);
  u_channel.insert_bit(position);
  link_shift++;
  link_slips++;
  $display("[%0d] slip: bit inserted at %0d (word %0d, bit %0d)", edge_count, position,
           position / PLM_W, position % PLM_W);
endfunction

// Slip at a random place inside a transmitted frame
function automatic void link_random_slip(longint frame);
  longint position = link_bit(frame, longint'(random_below(random_state, 32'(LINK_FRAME_BITS))));
  if (random_below(random_state, 2) == 0) link_drop(position);
  else link_insert(position);
endfunction

// Build a frame-field copy with a valid CRC
function automatic logic [15:0] link_crc(logic [PLM_CRC_DATA_BITS-1:0] data, logic [15:0] init);
  logic [15:0] crc = init;
  logic        feedback;
  for (int i = 0; i < PLM_CRC_DATA_BITS; i++) begin
    feedback = crc[15] ^ data[i];
    crc = crc << 1;
    if (feedback) crc ^= PLM_CRC_POLY;
  end
  return crc;
endfunction

function automatic plm_ff_t link_copy(longint count, plm_code_e code, plm_code_e next_code,
                                      int unsigned countdown);
  plm_ff_t copy = '0;
  copy.frame_count = 16'(count);
  copy.code = code;
  copy.next_code = next_code;
  copy.countdown = PLM_COUNTDOWN_W'(countdown);
  copy.crc = link_crc(copy[PLM_CRC_DATA_BITS-1:0], PLM_CRC_INIT);
  return copy;
endfunction

// Write an alignment word and three agreeing copies over a transmitted frame from an offset
function automatic void link_false_frame(longint frame, longint first, plm_ff_t copy);
  u_channel.set_run(frame, first, PLM_ALIGN_WORD, PLM_AW_BITS);
  for (int i = 0; i < PLM_FF_COPIES; i++) begin
    u_channel.set_run(frame, first + PLM_AW_BITS + i * PLM_FF_BITS, copy, PLM_FF_BITS);
  end
endfunction

// Turn one copy into another CRC-valid copy naming the other code, keeping every codeword valid
function automatic void link_own_code(longint frame, int unsigned copy_index);
  logic [PLM_CRC_DATA_BITS-1:0] change = '0;
  logic [                 15:0] crc_change;
  int unsigned                  base = PLM_AW_BITS + copy_index * PLM_FF_BITS;
  change[LINK_CODE_BIT] = 1'b1;
  crc_change = link_crc(change, 16'h0);
  u_channel.coded_flip(frame, 0, base + LINK_CODE_BIT);
  for (int i = 0; i < 16; i++) begin
    if (crc_change[i]) u_channel.coded_flip(frame, 0, base + LINK_CRC_LSB + i);
  end
  $display("[%0d] copy %0d of frame %0d names the other code, %0d bits changed", edge_count,
           copy_index + 1, frame, 1 + $countones(crc_change));
endfunction

// Break the CRC of all three copies of a frame, keeping every codeword valid
function automatic void link_break_copies(longint frame);
  for (int i = 0; i < PLM_FF_COPIES; i++) begin
    u_channel.coded_flip(frame, 0, PLM_AW_BITS + i * PLM_FF_BITS);
  end
endfunction

// Flip a grid of line bits that no pass can correct, over the copies of a frame
function automatic void link_grid(longint frame);
  int unsigned rows[LINK_GRID] = '{0, 101, 203, 307, 409};
  int unsigned cols[LINK_GRID] = '{70, 100, 140, 200, 230};
  foreach (rows[i]) foreach (cols[j]) u_channel.flip(frame, rows[i], cols[j]);
endfunction

// Read RX_STATUS at random points, optionally requiring lock once it was seen
task automatic link_run(longint end_edge, bit stay_locked);
  logic   [31:0] status;
  longint        next;
  forever begin
    next = longint'(edge_count) + random_offset(60, 400);
    if (next >= end_edge) break;
    wait_edge(next - 2);
    read_reg(PLM_REG_RX_STATUS, status);
    if (status[RX_STATUS_LOCKED]) begin
      if (!link_seen_lock) $display("[%0d] receiver locked", last_done);
      link_seen_lock = 1'b1;
    end else if (link_seen_lock) begin
      if (stay_locked) fail("RX_STATUS.locked fell");
      if (link_unlocked_reads == 0) $display("[%0d] receiver out of lock", last_done);
      link_unlocked_reads++;
    end
  end
  wait_edge(end_edge);
endtask

// Compare TX_STATUS pending, refused and codes
task automatic link_check_tx_status(string what, bit pending, bit refused, plm_code_e code,
                                    plm_code_e next_code);
  logic [31:0] data;
  logic [ 3:0] expected;
  read_reg(PLM_REG_TX_STATUS, data);
  expected = {next_code, code, refused, pending};
  check_value($sformatf("TX_STATUS %s", what), 32'(data[3:0]), 32'(expected));
endtask

task automatic link_check_read(string what, logic [PLM_APB_AW-1:0] address, logic [31:0] mask,
                               logic [31:0] expected);
  logic [31:0] data;
  read_reg(address, data);
  check_value(what, data & mask, expected);
endtask

// Snapshot the counters and compare the slip count
task automatic link_check_slips(int unsigned expected);
  write_reg(PLM_REG_CNT_CTRL, 32'h1);
  link_check_read("RX_CNT_SLIPS", PLM_REG_CNT_SLIPS, 32'hFFFF_FFFF, 32'(expected));
  $display("[%0d] %0d slips counted", last_done, expected);
  rx_check_loop_counters();
endtask

task automatic link_clear_irq();
  write_reg(PLM_REG_IRQ_STATUS, 32'hFF);
endtask

function automatic logic [31:0] link_irq(plm_irq_e source);
  return 32'(1) << source;
endfunction

// Start the link with the code plan of the channel
task automatic link_start(plm_code_e code, int unsigned offset, real ber, bit clean);
  u_channel.set_code(0, code);
  rx_start(code, 5, offset, ber, 0);
  u_trace.metadata("rx_clean_after_startup", clean ? "1" : "0");
endtask

// Arm a switch and name the new code to the channel
task automatic link_arm(plm_code_e code, longint frames_ahead, output longint target);
  arm_switch(code, frames_ahead, target);
  u_channel.set_code(target, code);
endtask

// Change the error rate when a transmitted frame starts on the line
task automatic link_rate_at(longint frame, real ber, bit stay_locked);
  link_run(commit_edge(frame) + COMMIT_LEAD + 2, stay_locked);
  u_channel.set_bit_error_rate(ber);
endtask

function automatic void link_limit(longint last_frame, longint extra_edges);
  max_edges = tx_start + longint'(last_frame + 6) * FRAME_EDGES + extra_edges;
endfunction

// Switch under random errors at the rate of each code, the lower one across the switch
task automatic test_link_switch(plm_code_e from_code, plm_code_e to_code);
  real    from_ber = from_code == PLM_CODE_T4 ? 3.0e-3 : 2.0e-3;
  real    to_ber = to_code == PLM_CODE_T4 ? 3.0e-3 : 2.0e-3;
  longint last_frame = 40;
  longint target;
  link_limit(last_frame, 0);
  link_start(from_code, 0, from_ber, 1'b1);
  link_run(commit_edge(4) + random_offset(0, FRAME_EDGES - 40), 1'b0);
  link_arm(to_code, SWITCH_MIN + random_offset(0, 3), target);

  // Lower the rate from the first block of a pair coded in T3
  if (to_code == PLM_CODE_T4) begin
    link_rate_at(target, to_ber, 1'b1);
  end else begin
    link_rate_at(target - 1, to_ber, 1'b1);
  end
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_read("RX_STATUS code after the switch", PLM_REG_RX_STATUS,
                  32'(1) << LINK_RX_CODE, 32'(to_code) << LINK_RX_CODE);
  $display("[%0d] channel flipped %0d bits", edge_count, u_channel.flipped_bits);
  rx_check_loop_counters();
endtask

// Switch T4 to T3 with the lock block inside the countdown, then back to T4
task automatic test_link_switch_back();
  longint last_frame = 44;
  longint first_target;
  longint second_target;
  link_limit(last_frame, 0);
  link_start(PLM_CODE_T4, 0, 3.0e-3, 1'b1);
  link_run(commit_edge(1) + random_offset(0, 300), 1'b0);
  link_arm(PLM_CODE_T3, SWITCH_MIN, first_target);
  link_rate_at(first_target - 1, 2.0e-3, 1'b0);
  link_run(commit_edge(first_target) + random_offset(2, 40), 1'b1);
  link_arm(PLM_CODE_T4, SWITCH_MIN, second_target);
  link_rate_at(second_target, 3.0e-3, 1'b1);
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_read("RX_STATUS code after both switches", PLM_REG_RX_STATUS,
                  32'(1) << LINK_RX_CODE, 32'(PLM_CODE_T4) << LINK_RX_CODE);
endtask

// Refuse writes while a switch is pending, at both ends of the countdown
task automatic test_link_switch_refused();
  longint      last_frame = 44;
  longint      target;
  longint      second_target;
  longint      committing;
  logic [31:0] data;
  link_limit(last_frame, 0);
  link_start(PLM_CODE_T3, 0, 1.0e-3, 1'b1);
  link_run(commit_edge(3) + 200, 1'b0);
  link_clear_irq();

  // Arm late in frame 3, then write TX_CODE_NEXT in the commit cycle that takes the switch
  write_at(commit_edge(4) - 12, PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T4));
  committing = frame_at(commit_edge(4) - 6) + 1;
  target = committing + SWITCH_MIN;
  write_at(commit_edge(4) - 6, PLM_REG_TX_SWITCH_AT, 32'(target));
  u_channel.set_code(target, PLM_CODE_T4);
  $display("[%0d] switch to T4 armed, committing frame %0d, target frame %0d", last_done,
           committing, target);
  link_check_tx_status("after arming", 1'b1, 1'b0, PLM_CODE_T3, PLM_CODE_T4);
  write_at(commit_edge(4), PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T3));
  link_check_tx_status("after a commit-cycle TX_CODE_NEXT", 1'b1, 1'b1, PLM_CODE_T3, PLM_CODE_T4);
  link_check_read("TX_CODE_NEXT after a refused write", PLM_REG_TX_CODE_NEXT, 32'h1,
                  32'(PLM_CODE_T4));
  link_check_read("IRQ_STATUS.TX_REFUSED", PLM_REG_IRQ_STATUS, link_irq(PLM_IRQ_TX_REFUSED),
                  link_irq(PLM_IRQ_TX_REFUSED));
  write_reg(PLM_REG_IRQ_STATUS, link_irq(PLM_IRQ_TX_REFUSED));
  link_check_tx_status("after clearing TX_REFUSED", 1'b1, 1'b0, PLM_CODE_T3, PLM_CODE_T4);

  // Refuse both switch registers in mid-countdown
  link_run(commit_edge(10) + 100, 1'b0);
  write_reg(PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T3));
  link_check_tx_status("after a mid-countdown TX_CODE_NEXT", 1'b1, 1'b1, PLM_CODE_T3, PLM_CODE_T4);
  link_check_read("TX_CODE_NEXT in mid-countdown", PLM_REG_TX_CODE_NEXT, 32'h1, 32'(PLM_CODE_T4));
  write_reg(PLM_REG_IRQ_STATUS, link_irq(PLM_IRQ_TX_REFUSED));
  write_reg(PLM_REG_TX_SWITCH_AT, 32'(target + 5));
  link_check_read("TX_SWITCH_AT after a refused write", PLM_REG_TX_SWITCH_AT, 32'hFFFF,
                  32'(target));
  link_check_read("TX_STATUS.frames_to_go in mid-countdown", PLM_REG_TX_STATUS,
                  32'(((1 << LINK_TX_TO_GO_BITS) - 1) << LINK_TX_TO_GO_LSB) | 32'h3,
                  (32'(target - frame_at(last_done + 1)) << LINK_TX_TO_GO_LSB) | 32'h3);
  write_reg(PLM_REG_IRQ_STATUS, link_irq(PLM_IRQ_TX_REFUSED));

  // Refuse a write in the last pending cycle, one edge before the switch frame commits
  link_run(commit_edge(target) - 40, 1'b0);
  write_at(commit_edge(target) - 1, PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T3));
  link_check_tx_status("at the switch frame", 1'b0, 1'b1, PLM_CODE_T4, PLM_CODE_T4);
  link_check_read("TX_CODE_NEXT after the last pending cycle", PLM_REG_TX_CODE_NEXT, 32'h1,
                  32'(PLM_CODE_T4));
  link_check_read("IRQ_STATUS at the switch frame", PLM_REG_IRQ_STATUS,
                  link_irq(PLM_IRQ_TX_REFUSED) | link_irq(PLM_IRQ_TX_SWITCHED),
                  link_irq(PLM_IRQ_TX_REFUSED) | link_irq(PLM_IRQ_TX_SWITCHED));
  link_clear_irq();

  // Arm a switch back to T3, then write in the commit cycle of its switch frame
  link_run(commit_edge(target) + 200, 1'b1);
  link_arm(PLM_CODE_T3, SWITCH_MIN, second_target);
  link_run(commit_edge(second_target) - 40, 1'b1);
  write_at(commit_edge(second_target), PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T4));
  link_check_tx_status("after a write in the switch frame commit cycle", 1'b0, 1'b0, PLM_CODE_T3,
                       PLM_CODE_T3);
  link_check_read("TX_CODE_NEXT after the switch frame commit cycle", PLM_REG_TX_CODE_NEXT, 32'h1,
                  32'(PLM_CODE_T4));
  read_reg(PLM_REG_IRQ_STATUS, data);
  if (data[PLM_IRQ_TX_REFUSED]) fail("a write in the switch frame commit cycle was refused");
  link_run(frame_end_edge(last_frame), 1'b1);
endtask

// Two slips of one kind, far apart, at the target rate of the code
task automatic test_link_slip(plm_code_e code, bit drop);
  longint last_frame = 28;
  longint position;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  for (int i = 0; i < 2; i++) begin
    position = link_bit(8 + 9 * i, longint'(random_below(random_state, 32'(LINK_FRAME_BITS))));
    if (drop) link_drop(position);
    else link_insert(position);
  end
  link_start(code, link_start_offset, code == PLM_CODE_T4 ? 3.0e-3 : 2.0e-3, 1'b0);
  link_finish_slips(last_frame);
endtask

// Check lock, slip count and the slip interrupt at the end of a slip test
task automatic link_finish_slips(longint last_frame);
  link_run(commit_edge(6), 1'b0);
  link_clear_irq();
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_slips(link_slips);
  link_check_read("IRQ_STATUS after the slips", PLM_REG_IRQ_STATUS,
                  link_irq(PLM_IRQ_RX_SLIP) | link_irq(PLM_IRQ_RX_LOCK_CHANGE),
                  link_slips != 0 ? link_irq(PLM_IRQ_RX_SLIP) : 32'h0);
endtask

// Slip across word boundaries in both codes, at bits 0 and 511 of a word
task automatic test_link_slip_word_edge();
  longint last_frame = 40;
  longint target;
  link_limit(last_frame, 0);
  link_shift = 0;

  // Drop the first bit of frame 5, then insert at the first bit of frame 9, now at bit 511
  link_drop(link_bit(5, 0));
  link_insert(link_bit(9, 0));

  // In T4, drop at bit 511 and insert at bit 0 of words inside frames 28 and 32
  link_drop(link_word(28, 100 * PLM_W) * PLM_W + PLM_W - 1);
  link_insert(link_word(32, 300 * PLM_W) * PLM_W);
  link_start(PLM_CODE_T3, 0, 1.0e-3, 1'b0);
  link_run(commit_edge(9) + 100, 1'b0);
  link_arm(PLM_CODE_T4, SWITCH_MIN, target);
  if (target >= 28) fail($sformatf("switch target %0d is too late for the T4 slips", target));
  link_finish_slips(last_frame);
endtask

// Slips of random kind at random places, several frames apart
task automatic test_link_slip_random();
  longint last_frame = 34;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  for (int i = 0; i < 4; i++) link_random_slip(6 + 6 * i + random_offset(0, 2));
  link_start(PLM_CODE_T4, link_start_offset, 3.0e-3, 1'b0);
  link_finish_slips(last_frame);
endtask

// Slip during a switch countdown, once with the switch frame as the slip block
task automatic test_link_slip_pending();
  longint last_frame = 32;
  longint switch_frame = 5 + SWITCH_MIN;
  longint target;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  link_drop(link_bit(10, longint'(random_below(random_state, 32'(LINK_FRAME_BITS)))));
  link_insert(link_bit(switch_frame, -1));
  link_start(PLM_CODE_T3, link_start_offset, 1.0e-3, 1'b0);
  link_run(commit_edge(4) + 100, 1'b0);
  link_arm(PLM_CODE_T4, SWITCH_MIN, target);
  if (target != switch_frame) fail($sformatf("switch target %0d, wanted %0d", target, switch_frame));
  link_finish_slips(last_frame);
  link_check_read("RX_STATUS after the switch", PLM_REG_RX_STATUS,
                  (32'(1) << LINK_RX_CODE) | (32'(1) << LINK_RX_SWITCH_SEEN) | 32'h1,
                  (32'(PLM_CODE_T4) << LINK_RX_CODE) | 32'h1);
endtask

// Transmitted frame that the receiver takes as its lock block on a loopback from power-up
localparam longint LINK_LOCK_FRAME = 2;

// Drop or insert a run of bits at a line stream bit, and follow it in the frame shift
function automatic void link_apply_slip(longint position, bit drop, int unsigned length);
  if (drop) begin
    u_channel.drop_bits(position, length);
    link_shift -= longint'(length);
  end else begin
    u_channel.insert_bits(position, length);
    link_shift += longint'(length);
  end
  link_slips++;
endfunction

// Drop or insert a run of up to 8 bits inside the frame of block B(k), so the slip is declared at B(k+1)
function automatic void link_slip_in_block(longint block, bit drop, int unsigned length);
  longint frame = LINK_LOCK_FRAME + block;
  longint in_frame = longint'(PLM_OH_BITS) +
      longint'(random_below(random_state, 32'(LINK_FRAME_BITS - PLM_OH_BITS - PLM_W)));
  longint position = link_bit(frame, in_frame);
  link_apply_slip(position, drop, length);
  $display("[%0d] slip: %0d bits %s at bit %0d of B(%0d), B(%0d) starts at bit %0d of line word %0d",
           edge_count, length, drop ? "dropped" : "inserted", in_frame, block, block + 1,
           link_bit(frame + 1, 0) % PLM_W, link_word(frame + 1, 0));
endfunction

// Slips that pull the next block into the last line word of a period while a marked block is
// delivered: the lock block, then a slip block and a flushed block, each with its own drop
task automatic test_link_slip_marked(plm_code_e code);
  localparam int unsigned Rounds = 3;
  longint drop_blocks[Rounds] = '{7, 19, 29};
  longint insert_blocks[Rounds] = '{0, 11, 23};
  longint last_frame = LINK_LOCK_FRAME + 29 + 14;
  int unsigned drops[Rounds];
  int unsigned pool[$];
  int unsigned index;
  int unsigned insert;
  longint first_word;
  link_limit(last_frame, 0);

  // Draw distinct drop lengths and a start offset below the first
  for (int unsigned length = 1; length <= 8; length++) pool.push_back(length);
  for (int unsigned round = 0; round < Rounds; round++) begin
    index = random_below(random_state, pool.size());
    drops[round] = pool[index];
    pool.delete(index);
  end
  link_shift = longint'(random_below(random_state, drops[0]));
  link_start_offset = int'(link_shift);
  $display("[%0d] drops of %0d, %0d and %0d bits, line offset %0d", edge_count, drops[0], drops[1],
           drops[2], link_start_offset);

  // Bring the frame back to the first line word of its own with an insert before each later drop
  for (int unsigned round = 0; round < Rounds; round++) begin
    if (round != 0) begin
      insert = -int'(link_shift) +
          random_below(random_state, int'(drops[round]) - int'(link_shift) > 8 ?
                       9 + int'(link_shift) : drops[round]);
      link_slip_in_block(insert_blocks[round], 1'b0, insert);
    end
    first_word = link_word(LINK_LOCK_FRAME + drop_blocks[round], 0);
    link_slip_in_block(drop_blocks[round], 1'b1, drops[round]);
    if (link_word(LINK_LOCK_FRAME + drop_blocks[round] + 1, 0) != first_word + PLM_WORDS - 1) begin
      fail($sformatf("B(%0d) does not start in the last line word of the period of B(%0d)",
                     drop_blocks[round] + 1, drop_blocks[round]));
    end
  end
  link_start(code, link_start_offset, 0.0, 1'b1);
  link_finish_slips(last_frame);
endtask

// Random slip sweep
localparam int unsigned SLIP_SWEEP_MAX_BITS = 8;
localparam int unsigned SLIP_SWEEP_MAX_GAP = 12;
localparam int unsigned SLIP_SWEEP_SAFE_GAP = 3;
localparam longint SLIP_SWEEP_LOCK_DELIVERY = 7;
localparam longint SLIP_SWEEP_TAIL = 14;

typedef enum int unsigned {
  SLIP_SWEEP_DATA,
  SLIP_SWEEP_LAST_WORD,
  SLIP_SWEEP_WORD_START,
  SLIP_SWEEP_WORD_END,
  SLIP_SWEEP_HEADER,
  SLIP_SWEEP_FRAME_END
} slip_sweep_place_e;

typedef enum int unsigned {
  SLIP_SWEEP_MIXED,
  SLIP_SWEEP_DROPS,
  SLIP_SWEEP_INSERTS
} slip_sweep_kinds_e;

// Bit offset of every frame start within its line word
function automatic int unsigned slip_sweep_word_offset();
  return int'(((link_shift % PLM_W) + PLM_W) % PLM_W);
endfunction

// Start offset near either word edge or anywhere
function automatic int unsigned slip_sweep_start_offset();
  case (random_below(random_state, 3))
    0: return random_below(random_state, SLIP_SWEEP_MAX_BITS);
    1: return PLM_W - 1 - random_below(random_state, SLIP_SWEEP_MAX_BITS);
    default: return random_below(random_state, PLM_W);
  endcase
endfunction

// Pick a place in the frame, the risky ones only when no slip lies within SLIP_SWEEP_SAFE_GAP blocks
// A slip in the header or across the next frame start can turn that frame into a bad frame, and a
// bad frame next to another slip can leave a net move above 8 bits, which is a loss of lock.
function automatic slip_sweep_place_e slip_sweep_pick_place(bit drop, bit risky_allowed);
  int unsigned draw = random_below(random_state, 100);
  if (draw < 30) return SLIP_SWEEP_DATA;
  if (draw < 50) return SLIP_SWEEP_LAST_WORD;
  if (draw < 62) return SLIP_SWEEP_WORD_START;
  if (draw < 74) return SLIP_SWEEP_WORD_END;
  if (!drop && draw >= 87) return SLIP_SWEEP_FRAME_END;
  if (!risky_allowed) return random_below(random_state, 2) == 0 ? SLIP_SWEEP_DATA : SLIP_SWEEP_LAST_WORD;
  return draw < 87 ? SLIP_SWEEP_HEADER : SLIP_SWEEP_FRAME_END;
endfunction

// Output stream bit of a slip of the given length at a place in a transmitted frame
function automatic longint slip_sweep_position(longint frame, slip_sweep_place_e place, bit drop,
                                               int unsigned length);
  longint first = link_bit(frame, 0);
  longint next = link_bit(frame + 1, 0);
  longint low = first + longint'(PLM_OH_BITS);
  longint high = next - longint'(length);
  longint low_word = (low + PLM_W - 1) / PLM_W;
  longint high_word = high / PLM_W - 1;
  longint word = low_word + longint'(random_below(random_state, 32'(high_word - low_word + 1)));
  case (place)
    SLIP_SWEEP_LAST_WORD: return high - longint'(random_below(random_state, PLM_W - length + 1));
    SLIP_SWEEP_WORD_START: return word * PLM_W;
    SLIP_SWEEP_WORD_END: begin
      if (random_below(random_state, 2) == 0) return word * PLM_W + PLM_W - 1;
      return word * PLM_W + PLM_W - longint'(length);
    end
    SLIP_SWEEP_HEADER: return first + longint'(random_below(random_state, PLM_OH_BITS));
    SLIP_SWEEP_FRAME_END: begin
      if (drop) return next - longint'(random_below(random_state, length));
      return next - longint'(random_below(random_state, 2));
    end
    default: return low + longint'(random_below(random_state, 32'(high - low + 1)));
  endcase
endfunction

// Drop or insert a run of bits as one slip
function automatic void slip_sweep_slip(longint block, slip_sweep_place_e place, bit drop,
                                        int unsigned length);
  longint frame = LINK_LOCK_FRAME + block;
  longint position = slip_sweep_position(frame, place, drop, length);
  longint in_frame = position - link_bit(frame, 0);
  int unsigned start_offset = slip_sweep_word_offset();
  string moved = "";
  link_apply_slip(position, drop, length);
  if (drop ? slip_sweep_word_offset() > start_offset : slip_sweep_word_offset() < start_offset)
    moved = ", next frame in another line word";
  $display("[%0d] slip %0d: %0d bits %s at bit %0d of B(%0d) (%s, word %0d, bit %0d), frame offset %0d to %0d%s",
           edge_count, link_slips, length, drop ? "dropped" : "inserted", in_frame, block, place.name(), position / PLM_W,
           position % PLM_W, start_offset, slip_sweep_word_offset(), moved);
endfunction

// Several slips of 1 to 8 bits at random blocks, spacing, places and frame offsets
task automatic slip_sweep_test(plm_code_e code);
  longint            blocks   [$];
  int unsigned       gaps     [$];
  slip_sweep_kinds_e kinds;
  int unsigned       count;
  bit                noisy;
  real               ber;
  longint            block;
  longint            last_frame;
  int unsigned       gap;
  int unsigned       offset;
  int unsigned       length;
  bit                drop;
  bit                risky;
  slip_sweep_place_e place;

  // Draw the slip kinds, their count and the line noise
  case (random_below(random_state, 4))
    0: kinds = SLIP_SWEEP_DROPS;
    1: kinds = SLIP_SWEEP_INSERTS;
    default: kinds = SLIP_SWEEP_MIXED;
  endcase
  count = 3 + random_below(random_state, 4);
  noisy = random_below(random_state, 2) == 1;
  ber = !noisy ? 0.0 : code == PLM_CODE_T4 ? 3.0e-3 : 2.0e-3;

  // Draw the slip blocks, starting at the lock block delivery now and then
  block = random_below(random_state, 3) == 0 ? SLIP_SWEEP_LOCK_DELIVERY
                                              : longint'(random_below(random_state, 9));
  for (int unsigned i = 0; i < count; i++) begin
    blocks.push_back(block);
    gap = 1 + random_below(random_state, SLIP_SWEEP_MAX_GAP);

    // Keep a good frame after every second slip in a row
    if (i != 0 && gaps[i-1] == 1 && gap == 1) gap = 2;
    gaps.push_back(gap);
    block += longint'(gap);
  end
  last_frame = LINK_LOCK_FRAME + blocks[count-1] + SLIP_SWEEP_TAIL;
  link_limit(last_frame, 0);

  link_shift = longint'(slip_sweep_start_offset());
  link_start_offset = int'(link_shift);
  $display("[%0d] slip sweep: %0d slips, %s, line offset %0d, BER %0.1e", edge_count, count,
           kinds.name(), link_start_offset, ber);

  // Draw kind, length and place of each slip, mostly crossing a word edge when the offset allows
  // Mixed kinds then swing the frame start back and forth across the edge.
  for (int unsigned i = 0; i < count; i++) begin
    offset = slip_sweep_word_offset();
    case (kinds)
      SLIP_SWEEP_DROPS: drop = 1'b1;
      SLIP_SWEEP_INSERTS: drop = 1'b0;
      default: drop = random_below(random_state, 2) == 0;
    endcase
    length = 1 + random_below(random_state, SLIP_SWEEP_MAX_BITS);
    if (random_below(random_state, 4) != 0) begin
      if (kinds != SLIP_SWEEP_INSERTS && offset < SLIP_SWEEP_MAX_BITS) begin
        drop = 1'b1;
        length = offset + 1 + random_below(random_state, SLIP_SWEEP_MAX_BITS - offset);
      end else if (kinds != SLIP_SWEEP_DROPS && offset > PLM_W - 1 - SLIP_SWEEP_MAX_BITS) begin
        drop = 1'b0;
        length = PLM_W - offset + random_below(random_state, SLIP_SWEEP_MAX_BITS - (PLM_W - offset) + 1);
      end
    end
    risky = blocks[i] >= SLIP_SWEEP_SAFE_GAP && (i == 0 || gaps[i-1] >= SLIP_SWEEP_SAFE_GAP) &&
        gaps[i] >= SLIP_SWEEP_SAFE_GAP;
    place = slip_sweep_pick_place(drop, risky);
    slip_sweep_slip(blocks[i], place, drop, length);
  end

  link_start(code, link_start_offset, ber, !noisy);
  link_finish_slips(last_frame);
endtask

// Count the losses of lock seen by link_run
int unsigned link_losses = 0;
bit link_was_locked = 1'b0;

task automatic link_run_losses(longint end_edge);
  logic   [31:0] status;
  longint        next;
  forever begin
    next = longint'(edge_count) + random_offset(60, 300);
    if (next >= end_edge) break;
    wait_edge(next - 2);
    read_reg(PLM_REG_RX_STATUS, status);
    if (link_was_locked && !status[RX_STATUS_LOCKED]) begin
      link_losses++;
      $display("[%0d] receiver out of lock", last_done);
    end else if (!link_was_locked && status[RX_STATUS_LOCKED]) begin
      $display("[%0d] receiver locked", last_done);
    end
    link_was_locked = status[RX_STATUS_LOCKED];
  end
  wait_edge(end_edge);
endtask

task automatic link_finish_losses(int unsigned expected);
  if (link_losses != expected) begin
    fail($sformatf("receiver lost lock %0d times, expected %0d", link_losses, expected));
  end
  link_check_read("RX_STATUS.locked at the end", PLM_REG_RX_STATUS, 32'h1, 32'h1);
  link_check_slips(0);
endtask

// Invert the line from some bits before a frame until a later frame starts
function automatic void link_garbage(longint first_frame, longint end_frame);
  longint first = link_bit(first_frame, -1000);
  u_channel.set_burst(first, int'(link_bit(end_frame, 0) - first));
  $display("[%0d] line inverted from bit %0d, frames %0d to %0d", edge_count, first, first_frame,
           end_frame - 1);
endfunction

// Lose lock to a jump and to a stretch of inverted line, and relock both times
task automatic test_link_loss_relock();
  longint last_frame = 36;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  u_channel.jump(link_bit(6, longint'(random_below(random_state, 32'(LINK_FRAME_BITS)))),
                 LINK_JUMP_BITS);
  link_shift -= LINK_JUMP_BITS;
  link_garbage(20, 24);
  link_start(PLM_CODE_T3, link_start_offset, 1.0e-3, 1'b0);
  link_run_losses(frame_end_edge(last_frame));
  link_finish_losses(2);
endtask

// Take a switch while the receiver hunts
task automatic test_link_switch_unlocked();
  longint last_frame = 34;
  longint target;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  link_garbage(16, 22);
  link_start(PLM_CODE_T3, link_start_offset, 1.0e-3, 1'b0);
  link_run_losses(commit_edge(3) + 100);
  link_arm(PLM_CODE_T4, SWITCH_MIN, target);
  link_run_losses(frame_end_edge(last_frame));
  link_finish_losses(1);
  link_check_read("RX_STATUS code after relock", PLM_REG_RX_STATUS, 32'(1) << LINK_RX_CODE,
                  32'(PLM_CODE_T4) << LINK_RX_CODE);
endtask

// False frames in the payload and near the frame start must not move the receiver
task automatic test_link_false_frame();
  longint last_frame = 34;
  longint payload_frame = longint'(400 * PLM_N + 17);
  logic [31:0] quiet;
  link_limit(last_frame, 0);
  link_shift = 0;

  // Complete a false run in the same line word as the true one, at a higher offset
  for (longint frame = 0; frame < 3; frame++) begin
    link_false_frame(frame, PLM_OH_BITS, link_copy(frame, PLM_CODE_T4, PLM_CODE_T4, 0));
  end

  // Carry a false frame with the expected count in every later payload
  for (longint frame = 5; frame <= last_frame; frame++) begin
    link_false_frame(frame, payload_frame, link_copy(frame, PLM_CODE_T4, PLM_CODE_T4, 0));
  end

  // Break every true copy of frame 8 and of frames 12 to 14, leaving the alignment word
  for (int i = 0; i < PLM_FF_COPIES; i++) begin
    u_channel.flip(8, 0, PLM_AW_BITS + i * PLM_FF_BITS + LINK_CRC_LSB + 2);
    for (longint frame = 12; frame < 15; frame++) begin
      u_channel.flip(frame, 0, PLM_AW_BITS + i * PLM_FF_BITS + LINK_CRC_LSB + 2);
    end
  end

  // Move the overhead of frames 20 and 24 by a few bits, with a count that is not expected
  link_false_frame(20, 1, link_copy(21, PLM_CODE_T3, PLM_CODE_T3, 0));
  link_false_frame(24, -3, link_copy(25, PLM_CODE_T3, PLM_CODE_T3, 0));

  link_start(PLM_CODE_T3, 0, 0.0, 1'b1);
  link_run(commit_edge(5), 1'b0);
  if (!link_seen_lock) fail("receiver not locked by frame 5");
  link_clear_irq();
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_slips(0);
  quiet = link_irq(PLM_IRQ_RX_SLIP) | link_irq(PLM_IRQ_RX_LOCK_CHANGE) |
      link_irq(PLM_IRQ_RX_SWITCH_SEEN) | link_irq(PLM_IRQ_RX_CODE_DISAGREE);
  link_check_read("IRQ_STATUS after the false frames", PLM_REG_IRQ_STATUS, quiet, 32'h0);
  link_check_read("RX_STATUS after the false frames", PLM_REG_RX_STATUS, 32'hF, 32'h1);
endtask

// Acquire and relock with every payload word made of alignment words
task automatic test_link_align_relock();
  longint last_frame = 34;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  u_channel.jump(link_bit(7, longint'(random_below(random_state, 32'(LINK_FRAME_BITS)))),
                 LINK_JUMP_BITS + 10);
  link_shift -= LINK_JUMP_BITS + 10;
  link_garbage(20, 24);
  u_source.set_pattern(u_source.PATTERN_ALIGN);
  link_start(PLM_CODE_T4, link_start_offset, 0.0, 1'b0);
  link_run_losses(commit_edge(15));
  u_source.set_pattern(u_source.PATTERN_ALIGN_ROTATED);
  link_run_losses(frame_end_edge(last_frame));
  link_finish_losses(2);
endtask

typedef enum int unsigned {
  LINK_GAPS_BOUNDARY,
  LINK_GAPS_COUNT,
  LINK_GAPS_PASS
} link_gaps_e;

// Long valid gaps at one place of every block, at the target rate of the code
task automatic test_link_gaps(link_gaps_e place, plm_code_e code);
  longint      last_frame = 30;
  longint      total = 0;
  longint      word;
  int unsigned cycles;
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  for (longint frame = 5; frame < 25; frame++) begin
    word = link_word(frame, 0);
    case (place)
      LINK_GAPS_BOUNDARY: begin
        word += random_offset(-1, 1);
        cycles = 100 + random_below(random_state, 301);
      end
      LINK_GAPS_COUNT: begin
        word += random_offset(1, 2);
        cycles = 100 + random_below(random_state, 801);
      end
      default: begin
        word += random_offset(50, 400);
        cycles = 100 + random_below(random_state, 301);
      end
    endcase
    u_channel.gap_before(word, cycles);
    total += cycles;
  end
  $display("[%0d] %0d cycles of planned gaps", edge_count, total);
  link_limit(last_frame, total);
  link_start(code, link_start_offset, code == PLM_CODE_T4 ? 3.0e-3 : 2.0e-3, 1'b1);
  link_run(frame_end_edge(last_frame) + total, 1'b1);
  $display("[%0d] channel left %0d valid gaps", edge_count, u_channel.gap_cycles);
  rx_check_loop_counters();
endtask

// Blocks whose next frame carries no CRC-valid copy after decoding
task automatic test_link_count_untrusted();
  longint last_frame = 40;
  longint target;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  link_grid(8);
  link_break_copies(13);
  link_break_copies(31);
  link_start(PLM_CODE_T3, link_start_offset, 0.0, 1'b0);
  u_source.set_gaps(300, 1, 900);
  u_source.set_flow(u_source.FLOW_GAPS);
  link_run(commit_edge(10) + 100, 1'b0);
  link_arm(PLM_CODE_T4, SWITCH_MIN, target);
  if (target >= 31) fail($sformatf("switch target %0d is too late", target));
  link_run(frame_end_edge(last_frame), 1'b1);
endtask

// Blocks with one decoded CRC-valid copy that names the other code
task automatic test_link_own_code();
  longint last_frame = 40;
  longint target;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  link_own_code(9, 0);
  link_own_code(31, 2);
  link_start(PLM_CODE_T3, link_start_offset, 0.0, 1'b0);
  link_run(commit_edge(5), 1'b0);
  link_clear_irq();
  link_run(commit_edge(10) + 100, 1'b1);
  link_arm(PLM_CODE_T4, SWITCH_MIN, target);
  if (target >= 31) fail($sformatf("switch target %0d is too late", target));
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_read("IRQ_STATUS.RX_CODE_DISAGREE", PLM_REG_IRQ_STATUS,
                  link_irq(PLM_IRQ_RX_CODE_DISAGREE), 32'h0);
  link_check_read("RX_STATUS after the single copies", PLM_REG_RX_STATUS,
                  32'h1 | (32'(1) << LINK_RX_CODE) | (32'(1) << LINK_RX_DISAGREE),
                  32'h1 | (32'(PLM_CODE_T4) << LINK_RX_CODE));
  $display("[%0d] channel changed %0d bits to keep the codewords valid", edge_count,
           u_channel.coded_bits);
endtask

// Forge the frame count of one copy, with a valid CRC
function automatic void link_forge_count(longint frame, int unsigned copy_index, longint count,
                                         bit coded);
  plm_ff_t value = '0;
  plm_ff_t mask = '0;
  value.frame_count = 16'(count);
  mask.frame_count  = '1;
  u_channel.forge_copy(frame, copy_index, value, mask, coded);
endfunction

// Forge the code fields of one copy, with a valid CRC
function automatic void link_forge_code(longint frame, int unsigned copy_index, plm_code_e code,
                                        plm_code_e next_code, int unsigned countdown, bit coded);
  plm_ff_t value = '0;
  plm_ff_t mask = '0;
  value.code = code;
  value.next_code = next_code;
  value.countdown = PLM_COUNTDOWN_W'(countdown);
  mask.code = plm_code_e'(1'b1);
  mask.next_code = plm_code_e'(1'b1);
  mask.countdown = '1;
  u_channel.forge_copy(frame, copy_index, value, mask, coded);
endfunction

// Leave one copy of a frame CRC-valid and break the other two
function automatic void link_keep_one(longint frame, int unsigned kept, bit coded);
  for (int unsigned i = 0; i < PLM_FF_COPIES; i++) begin
    if (i != kept) u_channel.destroy_copy(frame, i, coded);
  end
endfunction

// Read the receive frame count while a transmitted frame is halfway through the channel
task automatic link_check_count(longint frame, bit stay_locked);
  logic   [31:0] status;
  longint        count;
  link_run(commit_edge(frame) + COMMIT_LEAD + FRAME_EDGES / 2, stay_locked);
  read_reg(PLM_REG_RX_STATUS, status);
  count = longint'(status[31:16]);
  $display("[%0d] RX_STATUS frame count %0d halfway through frame %0d", last_done, count, frame);

  // The count of the block in progress, or of the one before while the boundary lags
  if (count != frame % FRAME_COUNT_WRAP && count != (frame - 1) % FRAME_COUNT_WRAP) begin
    fail($sformatf("RX_STATUS frame count %0d halfway through frame %0d", count, frame));
  end
endtask

// Copy 1 of frame T-1 forged to count T, copy 2 intact, copy 3 broken
function automatic void link_forge_early(longint target);
  link_forge_count(target - 1, 0, target, 1'b0);
  u_channel.destroy_copy(target - 1, 2, 1'b0);
endfunction

// A forged count of the switch frame on the frame before it, in both directions
task automatic test_link_forge_early();
  longint last_frame = 48;
  longint first_target;
  longint second_target;
  link_limit(last_frame, 0);
  link_start(PLM_CODE_T3, 0, 1.0e-3, 1'b1);
  link_run(commit_edge(3) + random_offset(0, FRAME_EDGES - 40), 1'b0);
  link_clear_irq();
  link_arm(PLM_CODE_T4, SWITCH_MIN + random_offset(0, 3), first_target);
  link_forge_early(first_target);
  link_run(commit_edge(first_target) + random_offset(2, 40), 1'b1);
  link_arm(PLM_CODE_T3, SWITCH_MIN, second_target);
  link_forge_early(second_target);
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_read("RX_STATUS code after both switches", PLM_REG_RX_STATUS,
                  32'(1) << LINK_RX_CODE, 32'(PLM_CODE_T3) << LINK_RX_CODE);
  link_check_read("IRQ_STATUS.RX_CODE_DISAGREE", PLM_REG_IRQ_STATUS,
                  link_irq(PLM_IRQ_RX_CODE_DISAGREE), 32'h0);
endtask

// Lock blocks whose copies do not agree, at acquisition and at a relock
task automatic test_link_forge_lock();
  longint last_frame = 34;
  logic [31:0] quiet;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);

  // Frame 2 completes the first run, with copy 1 announcing a switch and copy 3 broken
  link_forge_code(2, 0, PLM_CODE_T3, PLM_CODE_T4, 3, 1'b0);
  u_channel.destroy_copy(2, 2, 1'b0);

  // Lose lock at frame 17, then frame 20 completes the run with only copy 2 valid and forged
  link_garbage(14, 18);
  link_forge_code(20, 1, PLM_CODE_T3, PLM_CODE_T4, 2, 1'b0);
  link_keep_one(20, 1, 1'b0);

  link_start(PLM_CODE_T3, link_start_offset, 0.0, 1'b1);
  link_run_losses(frame_end_edge(last_frame));
  link_finish_losses(1);
  quiet = link_irq(PLM_IRQ_RX_SWITCH_SEEN) | link_irq(PLM_IRQ_RX_CODE_DISAGREE);
  link_check_read("IRQ_STATUS after the forged lock blocks", PLM_REG_IRQ_STATUS, quiet, 32'h0);
  link_check_read("RX_STATUS after the forged lock blocks", PLM_REG_RX_STATUS, 32'hF, 32'h1);
endtask

// An unagreed third frame whose voted copy breaks the count chain, so no run goes on through it
task automatic test_link_forge_hunt();
  longint last_frame = 30;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);

  // Frame 2 votes for count 9 from copy 1 beside an intact copy 2, so frame 5 is the lock block
  link_forge_count(2, 0, 9, 1'b0);
  u_channel.destroy_copy(2, 2, 1'b0);
  link_start(PLM_CODE_T4, link_start_offset, 1.0e-3, 1'b1);
  link_run(frame_end_edge(last_frame), 1'b0);
  if (!link_seen_lock) fail("receiver never locked");
  link_check_read("IRQ_STATUS.RX_CODE_DISAGREE", PLM_REG_IRQ_STATUS,
                  link_irq(PLM_IRQ_RX_CODE_DISAGREE), 32'h0);
endtask

// A lone CRC-valid copy with a wrong count, in a countdown and outside, in both codes
task automatic test_link_forge_lone_count();
  longint last_frame = 50;
  longint first_target;
  longint second_target;
  longint stray;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  link_start(PLM_CODE_T3, link_start_offset, 1.0e-3, 1'b1);
  link_run(commit_edge(3) + random_offset(0, FRAME_EDGES - 40), 1'b0);
  link_clear_irq();

  // In T3, copy 2 alone names the switch frame three frames early, kept in the decoded block
  link_arm(PLM_CODE_T4, SWITCH_MIN + random_offset(2, 5), first_target);
  link_forge_count(first_target - 3, 1, first_target, 1'b1);
  link_keep_one(first_target - 3, 1, 1'b1);

  // In T4, copy 3 alone carries a far count
  stray = first_target + 4;
  link_forge_count(stray, 2, stray + 1000 + random_offset(0, 999), 1'b1);
  link_keep_one(stray, 2, 1'b1);
  link_run(commit_edge(first_target) + random_offset(2, 40), 1'b1);

  // In T4, copy 1 alone names the switch frame back to T3 four frames early
  link_arm(PLM_CODE_T3, SWITCH_MIN, second_target);
  link_forge_count(second_target - 4, 0, second_target, 1'b0);
  link_keep_one(second_target - 4, 0, 1'b0);
  link_check_count(stray, 1'b1);
  link_check_count(stray + 1, 1'b1);
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_slips(0);
  link_check_read("RX_STATUS code after both switches", PLM_REG_RX_STATUS,
                  32'(1) << LINK_RX_CODE, 32'(PLM_CODE_T3) << LINK_RX_CODE);
  link_check_read("IRQ_STATUS.RX_CODE_DISAGREE", PLM_REG_IRQ_STATUS,
                  link_irq(PLM_IRQ_RX_CODE_DISAGREE), 32'h0);
endtask

// No frame of a countdown agreed, nor the first frames after it, so the schedule misses the switch
task automatic test_link_switch_unagreed(plm_code_e from_code, plm_code_e to_code);
  localparam longint UnagreedAfter = 3;
  longint last_frame = 42;
  longint ahead = SWITCH_MIN + random_offset(0, 3);
  longint target;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  link_start(from_code, link_start_offset, 5.0e-4, 1'b0);
  link_run(commit_edge(4) + random_offset(0, FRAME_EDGES - 40), 1'b0);
  link_clear_irq();
  link_arm(to_code, ahead, target);

  // Keep a different single copy of every frame from the committing frame to T + 2
  for (longint frame = target - ahead; frame < target + UnagreedAfter; frame++) begin
    link_keep_one(frame, int'(frame % PLM_FF_COPIES), 1'b0);
  end
  $display("[%0d] frames %0d to %0d carry one CRC-valid copy", edge_count, target - ahead,
           target + UnagreedAfter - 1);
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_read(
      "RX_STATUS after the override", PLM_REG_RX_STATUS,
      (32'(1) << LINK_RX_CODE) | (32'(1) << LINK_RX_SWITCH_SEEN) | (32'(1) << LINK_RX_DISAGREE),
      (32'(to_code) << LINK_RX_CODE) | (32'(1) << LINK_RX_DISAGREE));
  link_check_read("IRQ_STATUS after the override", PLM_REG_IRQ_STATUS,
                  link_irq(PLM_IRQ_RX_SWITCH_SEEN) | link_irq(PLM_IRQ_RX_CODE_DISAGREE),
                  link_irq(PLM_IRQ_RX_CODE_DISAGREE));
endtask

// Two forged copies with different fields beside one intact copy
task automatic test_link_forge_two();
  longint last_frame = 44;
  longint target;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);

  // Frame 2 would be the lock block: copy 1 announces a switch, copy 2 moves the count
  link_forge_code(2, 0, PLM_CODE_T3, PLM_CODE_T4, 4, 1'b0);
  link_forge_count(2, 1, 7, 1'b0);
  link_start(PLM_CODE_T3, link_start_offset, 1.0e-3, 1'b1);
  link_run(commit_edge(4) + random_offset(0, FRAME_EDGES - 40), 1'b0);
  link_clear_irq();
  link_arm(PLM_CODE_T4, SWITCH_MIN + random_offset(4, 8), target);

  // Frame T-5: copy 1 names the switch frame, copy 3 a shorter countdown
  link_forge_count(target - 5, 0, target, 1'b0);
  link_forge_code(target - 5, 2, PLM_CODE_T3, PLM_CODE_T4, 1, 1'b0);

  // Frame T-1: copy 1 looks like the switch frame, copy 2 names it
  link_forge_code(target - 1, 0, PLM_CODE_T4, PLM_CODE_T4, 0, 1'b0);
  link_forge_count(target - 1, 1, target, 1'b0);

  // Frame T+2 in T4: copy 2 names T3, copy 3 a far count
  link_forge_code(target + 2, 1, PLM_CODE_T3, PLM_CODE_T3, 0, 1'b0);
  link_forge_count(target + 2, 2, target + 300, 1'b0);
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_read("RX_STATUS after the forged pairs", PLM_REG_RX_STATUS, 32'hF,
                  (32'(PLM_CODE_T4) << LINK_RX_CODE) | 32'h1);
  link_check_read("IRQ_STATUS.RX_CODE_DISAGREE", PLM_REG_IRQ_STATUS,
                  link_irq(PLM_IRQ_RX_CODE_DISAGREE), 32'h0);
endtask

// Snapshot the counters and report the lane and loop figures
task automatic link_report_lane_counters(output logic [31:0] skipped, output logic [31:0] late);
  logic [31:0] failed;
  logic [31:0] bad;
  write_reg(PLM_REG_CNT_CTRL, 32'h1);
  read_reg(PLM_REG_CNT_SKIPPED, skipped);
  read_reg(PLM_REG_CNT_LATE_PASSES, late);
  read_reg(PLM_REG_CNT_FAILED_CW, failed);
  read_reg(PLM_REG_CNT_BAD_BLOCKS, bad);
  $display("[%0d] lane changed %0d bits, %0d in all, %0d failed codewords, %0d bad blocks",
           last_done, u_channel.noisy_bits, u_channel.flipped_bits, failed, bad);
  $display("[%0d] loop counters: %0d groups skipped, %0d late passes", last_done, skipped, late);
endtask

// Require no skipped group and no late pass over the run
task automatic link_check_lane_counters();
  logic [31:0] skipped;
  logic [31:0] late;
  link_report_lane_counters(skipped, late);
  check_value("RX_CNT_SKIPPED", skipped, 32'h0);
  check_value("RX_CNT_LATE_PASSES", late, 32'h0);
endtask

// Write RX_PASSES at a random point of a frame and name the lane state
task automatic link_passes_at(longint frame, int unsigned passes, string lane_state);
  link_run(commit_edge(frame) + random_offset(0, FRAME_EDGES - 40), 1'b1);
  write_reg(PLM_REG_RX_PASSES, 32'(passes));
  $display("[%0d] RX_PASSES %0d written, lane %s", last_done, passes, lane_state);
endtask

// A stuck line lane that carries noise, at a low background rate, with RX_PASSES lowered while
// it is noisy
task automatic test_link_noisy_lane();
  localparam real LaneRate = 0.5;
  longint last_frame = 34;
  int unsigned lane;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  lane = random_below(random_state, PLM_W);
  link_start(PLM_CODE_T4, link_start_offset, 1.0e-3, 1'b0);
  u_channel.set_noisy_lane(lane, LaneRate, link_word(10, 0), link_word(25, 0));

  // Lower the passes mid-run with the lane noisy, and raise them again once it is quiet
  link_run(commit_edge(14) + random_offset(0, FRAME_EDGES - 40), 1'b0);
  write_reg(PLM_REG_RX_PASSES, 32'h3);
  $display("[%0d] RX_PASSES 3 written with lane %0d noisy", last_done, lane);
  link_run(commit_edge(27) + random_offset(0, FRAME_EDGES - 40), 1'b1);
  write_reg(PLM_REG_RX_PASSES, 32'h5);
  $display("[%0d] RX_PASSES 5 written, lane quiet", last_done);
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_lane_counters();
endtask

// One line lane held at a random value from the first line word to the end, in one code, with
// RX_PASSES stepped down and back up while it is stuck
task automatic test_link_stuck_lane(plm_code_e code);
  longint last_frame = 40;
  int unsigned lane;
  logic value;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  lane = random_below(random_state, PLM_W);
  value = random_below(random_state, 2) != 0;
  u_channel.set_stuck_lane(lane, value, 0, link_word(last_frame + 6, 0));
  link_start(code, link_start_offset, 1.0e-3, 1'b0);

  // Step the passes while the lane stays stuck
  link_run(commit_edge(8), 1'b0);
  if (!link_seen_lock) fail("receiver not locked by frame 8 with the lane stuck");
  link_passes_at(10, 3, "stuck");
  link_passes_at(17, 4, "stuck");
  link_passes_at(24, 2, "stuck");
  link_passes_at(31, 5, "stuck");
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_lane_counters();
endtask

// Random errors at the rate of the code and one line lane inverted at 5 %, five passes, over
// the frames given by +frames
task automatic test_link_long_lane(plm_code_e code);
  localparam real LaneRate = 0.05;
  longint last_frame = 120;
  int unsigned lane;
  real ber = code == PLM_CODE_T4 ? 3.0e-3 : 2.0e-3;
  logic [31:0] skipped;
  logic [31:0] late;
  void'($value$plusargs("frames=%d", last_frame));
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  lane = random_below(random_state, PLM_W);
  u_channel.set_noisy_lane(lane, LaneRate, 0, link_word(last_frame + 6, 0));
  link_start(code, link_start_offset, ber, 1'b1);
  link_run(frame_end_edge(last_frame), 1'b0);
  if (!link_seen_lock) fail("receiver never locked");

  // Leave the verdict on the counters to the long-run checker, which also needs the trace
  link_report_lane_counters(skipped, late);
endtask

typedef enum int unsigned {
  LINK_DENSE_ALL,
  LINK_DENSE_HALF
} link_dense_e;

localparam int unsigned LINK_DENSE_STRIDE = 32;
localparam int unsigned LINK_DENSE_ROWS = PLM_N / LINK_DENSE_STRIDE;

// Invert t bits in every column of a transmitted frame, in rows drawn from k, k + 32, ..., k + 448
function automatic void link_dense_frame(longint frame, int unsigned first_row, link_dense_e rows,
                                         int unsigned errors);
  logic        [PLM_N-1:0] hit      [LINK_DENSE_ROWS];
  int unsigned             choices  [$];
  int unsigned             pick;
  int unsigned             step;
  step = rows == LINK_DENSE_HALF ? 2 : 1;
  foreach (hit[i]) hit[i] = '0;
  for (int unsigned col = 0; col < PLM_N; col++) begin
    choices.delete();
    for (int unsigned i = 0; i < LINK_DENSE_ROWS; i += step) choices.push_back(i);
    for (int unsigned e = 0; e < errors; e++) begin
      pick = random_below(random_state, choices.size());
      hit[choices[pick]][col] = 1'b1;
      choices.delete(pick);
    end
  end

  // Add the flips in stream order, so that every edit goes to the end of the plan
  foreach (hit[i]) begin
    for (int unsigned col = 0; col < PLM_N; col++) begin
      if (hit[i][col]) u_channel.flip(frame, first_row + i * LINK_DENSE_STRIDE, col);
    end
  end
endfunction

// Valid-word gaps in the middle of every block period, each 360 to 600 cycles long
localparam int unsigned LINK_MID_GAP_MIN = 360;
localparam int unsigned LINK_MID_GAP_MAX = 600;

// Plan one mid-period gap in every frame up to two past the last, and return their sum
function automatic longint link_plan_mid_gaps(longint last_frame);
  longint      total = 0;
  int unsigned cycles;
  for (longint frame = 0; frame <= last_frame + 2; frame++) begin
    cycles = LINK_MID_GAP_MIN + random_below(random_state, LINK_MID_GAP_MAX - LINK_MID_GAP_MIN + 1);
    u_channel.gap_before(link_word(frame, 0) + PLM_WORDS / 2, cycles);
    total += cycles;
  end
  return total;
endfunction

// Dense column errors from frame 6 on, t a column in rows 32 apart, five passes,
// optionally with a long valid gap in the middle of every block period
task automatic test_link_dense(plm_code_e code, link_dense_e rows, bit gaps);
  localparam longint FirstDense = 6;
  longint      last_frame = 18;
  longint      total = 0;
  int unsigned errors = code == PLM_CODE_T4 ? 4 : 3;
  int unsigned first_row;
  string       which = "every i";
  logic [31:0] skipped;
  logic [31:0] late;

  // Keep row 0 out of the set, so the alignment word and the copies reach the framer intact
  first_row = 1 + random_below(random_state, LINK_DENSE_STRIDE - 1);
  if (rows == LINK_DENSE_HALF) which = "even i";
  $display("[%0d] dense columns: %0d errors a column from frame %0d in rows %0d + 32 i, %s", edge_count,
           errors, FirstDense, first_row, which);
  for (longint frame = FirstDense; frame <= last_frame + 2; frame++) begin
    link_dense_frame(frame, first_row, rows, errors);
  end
  if (gaps) begin
    total = link_plan_mid_gaps(last_frame);
    $display("[%0d] %0d cycles of planned gaps, one in the middle of every frame", edge_count, total);
  end
  link_limit(last_frame, total);
  link_start(code, 0, 0.0, 1'b0);
  link_run(frame_end_edge(last_frame) + total, 1'b1);
  if (!link_seen_lock) fail("receiver never locked");
  $display("[%0d] channel flipped %0d bits, left %0d valid gaps", edge_count,
           u_channel.flipped_bits, u_channel.gap_cycles);

  // Report the skips, which this load may cause, and require that no pass was late
  link_report_lane_counters(skipped, late);
  check_value("RX_CNT_LATE_PASSES", late, 32'h0);
endtask

// Run the named link test, found stays low for other names
task automatic run_link_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rx_switch_t3_t4": test_link_switch(PLM_CODE_T3, PLM_CODE_T4);
    "rx_switch_t4_t3": test_link_switch(PLM_CODE_T4, PLM_CODE_T3);
    "rx_switch_back": test_link_switch_back();
    "rx_switch_refused": test_link_switch_refused();
    "rx_switch_unlocked": test_link_switch_unlocked();
    "rx_slip_drop_t3": test_link_slip(PLM_CODE_T3, 1'b1);
    "rx_slip_insert_t4": test_link_slip(PLM_CODE_T4, 1'b0);
    "rx_slip_word_edge": test_link_slip_word_edge();
    "rx_slip_random": test_link_slip_random();
    "rx_slip_pending": test_link_slip_pending();
    "rx_slip_marked_t4": test_link_slip_marked(PLM_CODE_T4);
    "rx_slip_marked_t3": test_link_slip_marked(PLM_CODE_T3);
    "rx_slip_sweep_t3": slip_sweep_test(PLM_CODE_T3);
    "rx_slip_sweep_t4": slip_sweep_test(PLM_CODE_T4);
    "rx_loss_relock": test_link_loss_relock();
    "rx_false_frame": test_link_false_frame();
    "rx_align_relock": test_link_align_relock();
    "rx_gaps_boundary": test_link_gaps(LINK_GAPS_BOUNDARY, PLM_CODE_T3);
    "rx_gaps_count": test_link_gaps(LINK_GAPS_COUNT, PLM_CODE_T4);
    "rx_gaps_pass": test_link_gaps(LINK_GAPS_PASS, PLM_CODE_T4);
    "rx_count_untrusted": test_link_count_untrusted();
    "rx_own_code": test_link_own_code();
    "rx_forge_early": test_link_forge_early();
    "rx_forge_lock": test_link_forge_lock();
    "rx_forge_hunt": test_link_forge_hunt();
    "rx_forge_lone_count": test_link_forge_lone_count();
    "rx_switch_unagreed_t3_t4": test_link_switch_unagreed(PLM_CODE_T3, PLM_CODE_T4);
    "rx_switch_unagreed_t4_t3": test_link_switch_unagreed(PLM_CODE_T4, PLM_CODE_T3);
    "rx_forge_two": test_link_forge_two();
    "rx_noisy_lane": test_link_noisy_lane();
    "rx_stuck_lane_t3": test_link_stuck_lane(PLM_CODE_T3);
    "rx_stuck_lane_t4": test_link_stuck_lane(PLM_CODE_T4);
    "rx_long_lane_t3": test_link_long_lane(PLM_CODE_T3);
    "rx_long_lane_t4": test_link_long_lane(PLM_CODE_T4);
    "rx_dense_cols_t3": test_link_dense(PLM_CODE_T3, LINK_DENSE_ALL, 1'b0);
    "rx_dense_cols_t4": test_link_dense(PLM_CODE_T4, LINK_DENSE_ALL, 1'b0);
    "rx_dense_cols_half_t3": test_link_dense(PLM_CODE_T3, LINK_DENSE_HALF, 1'b0);
    "rx_dense_cols_half_t4": test_link_dense(PLM_CODE_T4, LINK_DENSE_HALF, 1'b0);
    "rx_dense_cols_gaps_t3": test_link_dense(PLM_CODE_T3, LINK_DENSE_ALL, 1'b1);
    "rx_dense_cols_gaps_t4": test_link_dense(PLM_CODE_T4, LINK_DENSE_ALL, 1'b1);
    "rx_dense_cols_gaps_half_t4": test_link_dense(PLM_CODE_T4, LINK_DENSE_HALF, 1'b1);

    // Generated receive lines, kept out of the receive group that tb_top dispatches
    "rx_wrap_switch": test_rx_line_file();
    "rx_wrap_switch_zero": test_rx_line_file();
    default: found = 1'b0;
  endcase
endtask
