// Line channel model

module plm_tb_line_channel
  import plm_pkg::*;
(
    input  logic             clk_i,
    input  logic [     63:0] edge_i,
    input  logic             in_valid_i,
    input  logic [PLM_W-1:0] in_data_i,
    output logic             out_valid_o,
    output logic [PLM_W-1:0] out_data_o
);

  import plm_tb_pkg::*;

  localparam longint NO_BURST = -1;
  localparam longint FRAME_BITS = longint'(PLM_N) * longint'(PLM_N);
  localparam int unsigned BUFFER_BITS = 4 * PLM_W;
  localparam int unsigned CW_BITS = 2 * PLM_N;

  typedef enum int unsigned {
    EDIT_FLIP,
    EDIT_SET
  } edit_kind_e;

  // Change of a run of transmitted bits, from a bit of the transmitted stream
  typedef struct {
    longint      position;
    edit_kind_e  kind;
    logic [63:0] value;
    int unsigned length;
  } edit_t;

  // Bits dropped or one bit inserted at an output stream bit
  typedef struct {
    longint      position;
    bit          drop;
    int unsigned length;
    bit          traced;
  } slip_t;

  // Output word with the slips whose first moved bit it carries
  typedef struct {
    logic [PLM_W-1:0] data;
    int unsigned      drops;
    int unsigned      inserts;
  } out_word_t;

  // Valid gap forced ahead of an output word
  typedef struct {
    longint      word;
    int unsigned cycles;
  } gap_t;

  // Flip kept consistent with the staircase code
  typedef struct {
    longint      frame;
    int unsigned row;
    int unsigned col;
  } coded_flip_t;

  // Replacement of data bits of one frame-field copy, or a broken CRC
  typedef struct {
    longint                       frame;
    int unsigned                  copy_index;
    logic [PLM_CRC_DATA_BITS-1:0] mask;
    logic [PLM_CRC_DATA_BITS-1:0] value;
    bit                           destroy;
    bit                           coded;
  } forge_t;

  // Settings
  bit                           enabled = 1'b0;
  int unsigned                  bit_offset = 0;
  real                          bit_error_rate = 0.0;
  int unsigned                  gap_permille = 0;
  longint                       burst_start = NO_BURST;
  int unsigned                  burst_length = 0;
  longint unsigned              random_state = 64'h1;
  longint unsigned              slip_state = 64'h1;
  longint unsigned              lane_state = 64'h1;

  // Noisy line lane, a bit of every output word in a range of words, inverted at random or held
  int unsigned                  noisy_lane = 0;
  real                          noisy_rate = 0.0;
  longint                       noisy_first = 0;
  longint                       noisy_last = -1;
  longint                       noisy_bits = 0;
  bit                           lane_stuck = 1'b0;
  logic                         lane_value = 1'b0;

  // Impairment plans
  edit_t                        edits                [$];
  slip_t                        slips                [$];
  slip_t                        moved                [$];
  gap_t                         gap_plan             [$];
  coded_flip_t                  coded_flips          [$];
  forge_t                       forges               [$];
  plm_code_e                    code_plan            [longint];

  // Gearbox and delivery state
  logic      [BUFFER_BITS-1:0]  buffer = '0;
  int unsigned                  buffered = 0;
  int unsigned                  reserve_bits = 0;
  out_word_t                    word_queue           [$];
  out_word_t                    current_word;
  bit                           input_running = 1'b0;
  longint                       input_words = 0;
  longint                       formed_bits = 0;
  longint                       output_words = 0;
  int unsigned                  forced_left = 0;
  longint                       next_error = 0;
  longint                       output_bits = 0;
  longint                       flipped_bits = 0;
  longint                       gap_cycles = 0;
  longint                       dropped_bits = 0;
  longint                       inserted_bits = 0;
  longint                       forged_bits = 0;

  // Staircase delta of the coded flips, for the frame on the input and the one before
  logic      [      PLM_N-1:0]  delta                [PLM_N];
  logic      [      PLM_N-1:0]  delta_previous       [PLM_N];
  bit                           delta_active = 1'b0;
  longint                       coded_bits = 0;

  initial begin
    out_valid_o  = 1'b0;
    out_data_o   = '0;
    current_word = '{data: '0, drops: 0, inserts: 0};
    clear_delta();
  end

  function automatic void configure(int unsigned seed);
    random_state = random_seed(seed, 64'hC4A);
    slip_state   = random_seed(seed, 64'hC4B);
    lane_state   = random_seed(seed, 64'hC4C);
  endfunction

  // Start forwarding with the given impairments
  function automatic void start(int unsigned offset, real ber, int unsigned gaps);
    bit_offset = offset % PLM_W;
    bit_error_rate = ber;
    gap_permille = gaps;
    next_error = draw_error_gap();
    buffer = '0;
    buffered = bit_offset;

    // Hold one word back when bits will be dropped, so a drop never starves the output
    reserve_bits = 0;
    foreach (slips[i]) if (slips[i].drop) reserve_bits = PLM_W;
    enabled = 1'b1;
    $display("[%0d] channel: offset %0d bits, BER %0.2e, valid gaps %0d permille", edge_i,
             bit_offset, bit_error_rate, gap_permille);
  endfunction

  // Invert a run of output bits counted from the first forwarded bit
  function automatic void set_burst(longint start_bit, int unsigned length);
    burst_start  = start_bit;
    burst_length = length;
  endfunction

  // Invert one bit of the output words first_word to last_word with the given probability
  function automatic void set_noisy_lane(int unsigned lane, real rate, longint first_word,
                                         longint last_word);
    noisy_lane  = lane % PLM_W;
    noisy_rate  = rate;
    noisy_first = first_word;
    noisy_last  = last_word;
    lane_stuck  = 1'b0;
    $display("[%0d] channel: lane %0d noisy at %0.2e from output word %0d to %0d", edge_i,
             noisy_lane, noisy_rate, noisy_first, noisy_last);
  endfunction

  // Hold one bit of the output words first_word to last_word at a value
  function automatic void set_stuck_lane(int unsigned lane, logic value, longint first_word,
                                         longint last_word);
    noisy_lane  = lane % PLM_W;
    noisy_first = first_word;
    noisy_last  = last_word;
    lane_stuck  = 1'b1;
    lane_value  = value;
    $display("[%0d] channel: lane %0d stuck at %0d from output word %0d to %0d", edge_i,
             noisy_lane, lane_value, noisy_first, noisy_last);
  endfunction

  // Hold back words for one cycle without dropping them
  function automatic void pause_output(bit hold);
    gap_permille = hold ? 1000 : 0;
  endfunction

  function automatic void set_bit_error_rate(real ber);
    bit_error_rate = ber;
    next_error = draw_error_gap();
    $display("[%0d] channel: BER %0.2e", edge_i, bit_error_rate);
  endfunction

  // Stream bit of a row and column of a transmitted frame
  function automatic longint frame_bit(longint frame, int unsigned row, int unsigned col);
    return frame * FRAME_BITS + longint'(row) * longint'(PLM_N) + longint'(col);
  endfunction

  function automatic void add_edit(edit_t edit);
    int index = edits.size();
    while (index > 0 && edits[index-1].position > edit.position) index--;
    edits.insert(index, edit);
  endfunction

  // Invert a transmitted bit
  function automatic void flip(longint frame, int unsigned row, int unsigned col);
    add_edit('{position: frame_bit(frame, row, col), kind: EDIT_FLIP, value: '0, length: 1});
  endfunction

  // Force a transmitted bit to a value
  function automatic void set_bit(longint frame, int unsigned row, int unsigned col, logic value);
    add_edit('{position: frame_bit(frame, row, col), kind: EDIT_SET, value: 64'(value), length: 1});
  endfunction

  // Force a run of up to 64 transmitted bits from a frame offset, bit 0 of the value first
  function automatic void set_run(longint frame, longint first, logic [63:0] value,
                                  int unsigned length);
    add_edit('{position: frame * FRAME_BITS + first, kind: EDIT_SET, value: value, length: length});
  endfunction

  // Invert an information bit and every parity bit that keeps all codewords valid
  function automatic void coded_flip(longint frame, int unsigned row, int unsigned col);
    coded_flips.push_back('{frame: frame, row: row, col: col});
  endfunction

  // Replace the masked fields of a frame-field copy and give it a valid CRC
  function automatic void forge_copy(longint frame, int unsigned copy_index, plm_ff_t value,
                                     plm_ff_t mask, bit coded);
    forges.push_back('{frame: frame, copy_index: copy_index, mask: mask[PLM_CRC_DATA_BITS-1:0],
                     value: value[PLM_CRC_DATA_BITS-1:0], destroy: 1'b0, coded: coded});
  endfunction

  // Break the CRC of a frame-field copy by inverting one CRC bit
  function automatic void destroy_copy(longint frame, int unsigned copy_index, bit coded);
    forges.push_back('{frame: frame, copy_index: copy_index, mask: '0, value: '0,
                     destroy: 1'b1, coded: coded});
  endfunction

  function automatic logic [15:0] copy_crc(logic [PLM_CRC_DATA_BITS-1:0] data);
    logic [15:0] crc = PLM_CRC_INIT;
    logic        feedback;
    for (int i = 0; i < PLM_CRC_DATA_BITS; i++) begin
      feedback = crc[15] ^ data[i];
      crc = crc << 1;
      if (feedback) crc ^= PLM_CRC_POLY;
    end
    return crc;
  endfunction

  // Turn the forges of one frame into inverted bits of its word 0
  function automatic logic [PLM_W-1:0] forge_frame(longint frame, logic [PLM_W-1:0] word);
    logic        [      PLM_W-1:0] overhead = word;
    logic        [      PLM_W-1:0] plain = '0;
    plm_ff_t                       copy;
    logic        [PLM_FF_BITS-1:0] change;
    int unsigned                   base;
    int                            index = 0;
    string                         what;
    while (index < forges.size()) begin
      if (forges[index].frame != frame) begin
        index++;
        continue;
      end
      base = PLM_AW_BITS + forges[index].copy_index * PLM_FF_BITS;
      copy = overhead[base+:PLM_FF_BITS];
      if (forges[index].destroy) begin
        copy.crc[0] = ~copy.crc[0];
      end else begin
        copy[PLM_CRC_DATA_BITS-1:0] = (copy[PLM_CRC_DATA_BITS-1:0] & ~forges[index].mask) |
            (forges[index].value & forges[index].mask);
        copy.crc = copy_crc(copy[PLM_CRC_DATA_BITS-1:0]);
      end
      change = copy ^ overhead[base+:PLM_FF_BITS];
      overhead[base+:PLM_FF_BITS] = copy;
      forged_bits += $countones(change);

      // A coded change stays in the decoded block, a plain one is an error the decoder can fix
      if (forges[index].coded) begin
        for (int i = 0; i < PLM_FF_BITS; i++) begin
          if (change[i]) coded_flip(frame, 0, base + i);
        end
      end else begin
        plain[base+:PLM_FF_BITS] ^= change;
      end
      if (forges[index].destroy) what = "destroyed";
      else what = "forged";
      if (forges[index].coded) what = {what, ", coded"};
      $display("[%0d] channel: frame %0d copy %0d %s: count %0d, code %0d, next %0d, %s", edge_i,
               frame, forges[index].copy_index + 1, what, copy.frame_count, copy.code,
               copy.next_code, $sformatf("countdown %0d, %0d bits changed", copy.countdown,
                                         $countones(change)));
      forges.delete(index);
    end
    return plain;
  endfunction

  // Name the code of the transmitted frames from the given one on
  function automatic void set_code(longint frame, plm_code_e code);
    code_plan[frame] = code;
  endfunction

  function automatic plm_code_e code_of(longint frame);
    plm_code_e code = PLM_CODE_T3;
    foreach (code_plan[key]) if (key <= frame) code = code_plan[key];
    return code;
  endfunction

  function automatic void add_slip(slip_t slip);
    int index = slips.size();
    while (index > 0 && slips[index-1].position > slip.position) index--;
    slips.insert(index, slip);
  endfunction

  // Drop the output bit at a position, moving every later bit down by one
  function automatic void drop_bit(longint position);
    add_slip('{position: position, drop: 1'b1, length: 1, traced: 1'b1});
  endfunction

  // Insert a random bit at a position, moving every later bit up by one
  function automatic void insert_bit(longint position);
    add_slip('{position: position, drop: 1'b0, length: 1, traced: 1'b1});
  endfunction

  // Drop a run of bits at a position as one slip, with one slip record
  function automatic void drop_bits(longint position, int unsigned length);
    add_slip('{position: position, drop: 1'b1, length: length, traced: 1'b1});
  endfunction

  // Insert a run of random bits at a position as one slip, with one slip record
  function automatic void insert_bits(longint position, int unsigned length);
    for (int unsigned i = 0; i < length; i++) begin
      add_slip('{position: position + i, drop: 1'b0, length: 1, traced: i == 0});
    end
  endfunction

  // Drop a run of bits, a jump too far for a slip, without a slip record
  function automatic void jump(longint position, int unsigned length);
    add_slip('{position: position, drop: 1'b1, length: length, traced: 1'b0});
  endfunction

  // Hold the line invalid for some cycles before an output word
  function automatic void gap_before(longint word, int unsigned cycles);
    int index = gap_plan.size();
    while (index > 0 && gap_plan[index-1].word > word) index--;
    gap_plan.insert(index, '{word: word, cycles: cycles});
  endfunction

  // Draw the distance to the next bit error
  function automatic longint draw_error_gap();
    real uniform;
    if (bit_error_rate <= 0.0) return 64'h3FFF_FFFF_FFFF_FFFF;
    uniform = (real'(random32(random_state)) + 1.0) / 4294967297.0;
    return longint'($floor($ln(uniform) / $ln(1.0 - bit_error_rate)));
  endfunction

  // Parity of a codeword, bit k the coefficient of x^k
  function automatic logic [PLM_PAR_MAX-1:0] parity(logic [CW_BITS-1:0] codeword,
                                                    plm_code_e code);
    logic [PLM_PAR_MAX-1:0] remainder = '0;
    logic [PLM_PAR_MAX-1:0] generator;
    logic [PLM_PAR_MAX-1:0] mask;
    int unsigned            parity_bits;
    logic                   feedback;
    parity_bits = code == PLM_CODE_T4 ? PLM_PAR_T4 : PLM_PAR_T3;
    generator   = code == PLM_CODE_T4 ? PLM_GEN_T4[PLM_PAR_MAX-1:0]
                                      : PLM_PAR_MAX'(PLM_GEN_T3[PLM_PAR_T3-1:0]);
    mask = {PLM_PAR_MAX{1'b1}} >> (PLM_PAR_MAX - parity_bits);
    for (int unsigned p = 0; p < CW_BITS - parity_bits; p++) begin
      feedback  = remainder[parity_bits-1] ^ codeword[p];
      remainder = (remainder << 1) & mask;
      if (feedback) remainder ^= generator;
    end
    return remainder;
  endfunction

  function automatic void clear_delta();
    foreach (delta[row]) delta[row] = '0;
    delta_active = 1'b0;
  endfunction

  // Carry the coded flips into the staircase delta of one transmitted frame
  function automatic void encode_delta(longint frame);
    plm_code_e              code;
    int unsigned            parity_bits;
    logic [    CW_BITS-1:0] codeword;
    logic [PLM_PAR_MAX-1:0] row_parity;
    bit                     touched = 1'b0;
    delta_previous = delta;
    foreach (delta[row]) delta[row] = '0;
    foreach (coded_flips[i]) begin
      if (coded_flips[i].frame == frame) begin
        delta[coded_flips[i].row][coded_flips[i].col] ^= 1'b1;
        touched = 1'b1;
      end
    end
    if (!touched && !delta_active) return;

    // Rebuild the parity of every row whose codeword changed
    code = code_of(frame);
    parity_bits = code == PLM_CODE_T4 ? PLM_PAR_T4 : PLM_PAR_T3;
    delta_active = 1'b0;
    for (int unsigned row = 0; row < PLM_N; row++) begin
      for (int unsigned p = 0; p < PLM_N; p++) codeword[p] = delta_previous[p][row];
      codeword[PLM_N+:PLM_N] = delta[row];
      if (codeword != '0) begin
        row_parity = parity(codeword, code);
        for (int unsigned k = 0; k < parity_bits; k++) delta[row][PLM_N-1-k] ^= row_parity[k];
      end
      if (delta[row] != '0) delta_active = 1'b1;
    end
  endfunction

  // Bits of the staircase delta that fall into one word of a frame
  function automatic logic [PLM_W-1:0] delta_word(longint word_in_frame);
    logic   [PLM_W-1:0] bits;
    longint             first = word_in_frame * PLM_W;
    for (int i = 0; i < PLM_W; i++) bits[i] = delta[(first+i)/PLM_N][(first+i)%PLM_N];
    return bits;
  endfunction

  // Apply the transmitted-stream edits to one input word
  function automatic logic [PLM_W-1:0] edit_input(logic [PLM_W-1:0] word);
    logic   [PLM_W-1:0] result = word;
    longint             base = input_words * PLM_W;
    longint             word_in_frame = input_words % PLM_WORDS;
    longint             position;
    logic   [PLM_W-1:0] forged = '0;
    int                 index = 0;

    // Forge the copies first, so that coded forges reach the staircase delta of this frame
    if (word_in_frame == 0 && forges.size() != 0)
      forged = forge_frame(input_words / PLM_WORDS, word);
    if (word_in_frame == 0 && (delta_active || coded_flips.size() != 0)) begin
      encode_delta(input_words / PLM_WORDS);
    end
    if (delta_active) begin
      result ^= delta_word(word_in_frame);
      coded_bits += $countones(delta_word(word_in_frame));
    end
    result ^= forged;

    // Apply the edits that start before the end of this word, keeping runs that go on
    while (index < edits.size() && edits[index].position < base + PLM_W) begin
      for (int unsigned i = 0; i < edits[index].length; i++) begin
        position = edits[index].position + i;
        if (position < base || position >= base + PLM_W) continue;
        if (edits[index].kind == EDIT_FLIP) result[position-base] = ~result[position-base];
        else result[position-base] = edits[index].value[i];
      end
      if (edits[index].position + edits[index].length > base + PLM_W) index++;
      else edits.delete(index);
    end
    return result;
  endfunction

  // Cut the next output word from the buffer, applying the slips inside it
  function automatic bit form_word();
    out_word_t word;
    longint    word_end = formed_bits + PLM_W;
    int        needed = PLM_W;
    int        taken = 0;
    int        index = 0;
    while (slips.size() != 0 && slips[0].position < formed_bits) begin
      $display("[%0d] channel: slip at bit %0d comes too late and is skipped", edge_i,
               slips[0].position);
      void'(slips.pop_front());
    end
    foreach (slips[i]) begin
      if (slips[i].position >= word_end) break;
      needed += slips[i].drop ? int'(slips[i].length) : -1;
    end
    if (buffered < needed + reserve_bits) return 1'b0;

    word = '{data: '0, drops: 0, inserts: 0};
    if (slips.size() == 0 || slips[0].position >= word_end) begin
      word.data = buffer[PLM_W-1:0];
      taken = PLM_W;
    end else begin
      while (index < PLM_W) begin
        if (slips.size() != 0 && slips[0].position == formed_bits + index) begin
          if (slips[0].drop) begin
            taken += slips[0].length;
            dropped_bits += slips[0].length;
            if (slips[0].traced) moved.push_back(slips[0]);
          end else begin
            word.data[index] = random32(slip_state) & 1;
            inserted_bits++;
            if (slips[0].traced) begin
              moved.push_back('{position: slips[0].position + 1, drop: 1'b0, length: 1,
                                traced: 1'b1});
            end
            index++;
          end
          void'(slips.pop_front());
        end else begin
          word.data[index] = buffer[taken];
          taken++;
          index++;
        end
      end
    end

    // Attach the slips whose first moved bit lies in this word
    while (moved.size() != 0 && moved[0].position < word_end) begin
      if (moved[0].drop) word.drops++;
      else word.inserts++;
      void'(moved.pop_front());
    end

    buffer = buffer >> taken;
    buffered -= taken;
    formed_bits = word_end;
    word_queue.push_back(word);
    return 1'b1;
  endfunction

  // Apply random flips and the burst to one output word
  function automatic logic [PLM_W-1:0] impair(logic [PLM_W-1:0] word);
    logic [PLM_W-1:0] result = word;
    while (next_error < PLM_W) begin
      result[next_error] = ~result[next_error];
      flipped_bits++;
      next_error += draw_error_gap() + 1;
    end
    next_error -= PLM_W;
    if (output_bits / PLM_W >= noisy_first && output_bits / PLM_W <= noisy_last) begin
      if (lane_stuck) begin
        if (result[noisy_lane] != lane_value) begin
          result[noisy_lane] = lane_value;
          flipped_bits++;
          noisy_bits++;
        end
      end else if (real'(random32(lane_state)) < noisy_rate * 4294967296.0) begin
        result[noisy_lane] = ~result[noisy_lane];
        flipped_bits++;
        noisy_bits++;
      end
    end
    if (burst_start != NO_BURST) begin
      for (int i = 0; i < PLM_W; i++) begin
        if (output_bits + i >= burst_start && output_bits + i < burst_start + burst_length) begin
          result[i] = ~result[i];
          flipped_bits++;
        end
      end
    end
    output_bits += PLM_W;
    return result;
  endfunction

  // Decide whether the next queued word leaves in this cycle
  function automatic bit word_leaves();
    if (word_queue.size() == 0) return 1'b0;
    if (forced_left == 0 && gap_plan.size() != 0 && gap_plan[0].word == output_words) begin
      forced_left = gap_plan[0].cycles;
      void'(gap_plan.pop_front());
    end
    if (forced_left != 0) begin
      forced_left--;
      return 1'b0;
    end
    return random_below(random_state, 1000) >= gap_permille;
  endfunction

  // Take the line in, cut it at the bit offset and slips, and queue the result
  always @(posedge clk_i) begin
    if (out_valid_o) begin
      trace_put(TRACE_I, $sformatf("I %0d %h", edge_i, out_data_o));
      repeat (current_word.drops) trace_put(TRACE_S, $sformatf("S %0d 1", edge_i));
      repeat (current_word.inserts) trace_put(TRACE_S, $sformatf("S %0d 0", edge_i));
    end

    // Count transmitted words from the start of each line burst
    if (enabled && in_valid_i) begin
      if (!input_running) begin
        input_words = 0;
        clear_delta();
      end
      if (buffered > BUFFER_BITS - PLM_W) $fatal(1, "channel buffer overflows");
      buffer |= BUFFER_BITS'(edit_input(in_data_i)) << buffered;
      buffered += PLM_W;
      input_words++;
    end
    input_running = in_valid_i;
    while (enabled && form_word());

    if (word_leaves()) begin
      current_word = word_queue.pop_front();
      out_valid_o <= 1'b1;
      out_data_o  <= impair(current_word.data);
      output_words++;
    end else begin
      if (enabled) gap_cycles++;
      out_valid_o <= 1'b0;
    end
  end

endmodule
