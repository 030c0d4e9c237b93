// Transmit client source

module plm_tb_tx_source
  import plm_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [     63:0] edge_i,
    output logic             tvalid_o,
    output logic [PLM_W-1:0] tdata_o,
    input  logic             tready_i
);

  import plm_tb_pkg::*;

  typedef enum int unsigned {
    FLOW_OFF,
    FLOW_SATURATE,
    FLOW_GAPS,
    FLOW_STEADY
  } flow_e;

  typedef enum int unsigned {
    PATTERN_RANDOM,
    PATTERN_ALIGN,
    PATTERN_ALIGN_ROTATED
  } pattern_e;

  // The line carries 512 bits at 450 MHz and the client 200 Gb/s, so 125 words every 144 cycles
  localparam int unsigned STEADY_WORDS = 125;
  localparam int unsigned STEADY_CYCLES = 144;

  flow_e           flow = FLOW_OFF;
  pattern_e        pattern = PATTERN_RANDOM;
  int unsigned     gap_permille = 0;
  int unsigned     pause_permille = 0;
  int unsigned     pause_max = 0;
  longint unsigned random_state = 64'h1;

  int unsigned     steady_credit = 0;
  int unsigned     steady_backlog = 0;
  int unsigned     pause_left = 0;
  longint          accepted_words = 0;
  longint          word_index = 0;

  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
  end

  function automatic void configure(int unsigned seed);
    random_state = random_seed(seed, 64'h7C1);
  endfunction

  function automatic void set_flow(flow_e new_flow);
    flow = new_flow;
    steady_credit = 0;
    steady_backlog = 0;
    pause_left = 0;
  endfunction

  function automatic void set_gaps(int unsigned gap, int unsigned pause, int unsigned pause_length);
    gap_permille   = gap;
    pause_permille = pause;
    pause_max      = pause_length;
  endfunction

  function automatic void set_pattern(pattern_e new_pattern);
    pattern = new_pattern;
  endfunction

  // Decide whether a new word is offered in the next cycle
  function automatic bit offer_word();
    case (flow)
      FLOW_SATURATE: return 1'b1;
      FLOW_STEADY: begin
        if (steady_backlog == 0) return 1'b0;
        steady_backlog--;
        return 1'b1;
      end
      FLOW_GAPS: begin
        if (pause_left != 0) begin
          pause_left--;
          return 1'b0;
        end
        if (random_below(random_state, 1000) < pause_permille) begin
          pause_left = 1 + random_below(random_state, pause_max);
          return 1'b0;
        end
        return random_below(random_state, 1000) >= gap_permille;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [PLM_W-1:0] next_data();
    word_index++;
    if (pattern == PATTERN_ALIGN) return align_word(0);
    if (pattern == PATTERN_ALIGN_ROTATED) return align_word(random_below(random_state, PLM_W));
    return random_word(random_state);
  endfunction

  always @(posedge clk_i) begin
    automatic bit accepted = tvalid_o && tready_i;

    // Log the accepted word
    if (accepted) begin
      trace_put(TRACE_A, $sformatf("A %0d %h", edge_i, tdata_o));
      accepted_words++;
    end

    // Pace the steady client
    if (flow == FLOW_STEADY && rst_ni) begin
      steady_credit += STEADY_WORDS;
      if (steady_credit >= STEADY_CYCLES) begin
        steady_credit -= STEADY_CYCLES;
        steady_backlog++;
      end
    end

    // Offer the next word, holding an unaccepted one
    if (!rst_ni) begin
      tvalid_o <= 1'b0;
    end else if (!tvalid_o || accepted) begin
      if (offer_word()) begin
        tvalid_o <= 1'b1;
        tdata_o  <= next_data();
      end else begin
        tvalid_o <= 1'b0;
      end
    end
  end

endmodule
