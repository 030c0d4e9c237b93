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

  // Settings
  bit                          enabled = 1'b0;
  int unsigned                 bit_offset = 0;
  real                         bit_error_rate = 0.0;
  int unsigned                 gap_permille = 0;
  longint                      burst_start = NO_BURST;
  int unsigned                 burst_length = 0;
  longint unsigned             random_state = 64'h1;

  // Gearbox and delivery state
  logic            [PLM_W-1:0] previous_word = '0;
  logic            [PLM_W-1:0] word_queue             [$];
  longint                      next_error = 0;
  longint                      output_bits = 0;
  longint                      flipped_bits = 0;
  longint                      gap_cycles = 0;

  initial begin
    out_valid_o = 1'b0;
    out_data_o  = '0;
  end

  function automatic void configure(int unsigned seed);
    random_state = random_seed(seed, 64'hC4A);
  endfunction

  // Start forwarding with the given impairments
  function automatic void start(int unsigned offset, real ber, int unsigned gaps);
    bit_offset = offset % PLM_W;
    bit_error_rate = ber;
    gap_permille = gaps;
    next_error = draw_error_gap();
    enabled = 1'b1;
    $display("[%0d] channel: offset %0d bits, BER %0.2e, valid gaps %0d permille", edge_i,
             bit_offset, bit_error_rate, gap_permille);
  endfunction

  // Invert a run of output bits counted from the first forwarded bit
  function automatic void set_burst(longint start_bit, int unsigned length);
    burst_start  = start_bit;
    burst_length = length;
  endfunction

  // Hold back words for one cycle without dropping them
  function automatic void pause_output(bit hold);
    gap_permille = hold ? 1000 : 0;
  endfunction

  // Draw the distance to the next bit error
  function automatic longint draw_error_gap();
    real uniform;
    if (bit_error_rate <= 0.0) return 64'h3FFF_FFFF_FFFF_FFFF;
    uniform = (real'(random32(random_state)) + 1.0) / 4294967297.0;
    return longint'($floor($ln(uniform) / $ln(1.0 - bit_error_rate)));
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

  // Shift the line by the bit offset and queue the result
  always @(posedge clk_i) begin
    logic [2*PLM_W-1:0] joined;
    if (out_valid_o) begin
      trace_put(TRACE_I, $sformatf("I %0d %h", edge_i, out_data_o));
    end

    if (enabled && in_valid_i) begin
      joined = {in_data_i, previous_word};
      word_queue.push_back(joined[PLM_W-bit_offset+:PLM_W]);
      previous_word = in_data_i;
    end

    if (word_queue.size() != 0 && random_below(random_state, 1000) >= gap_permille) begin
      out_valid_o <= 1'b1;
      out_data_o  <= impair(word_queue.pop_front());
    end else begin
      if (enabled) gap_cycles++;
      out_valid_o <= 1'b0;
    end
  end

endmodule
