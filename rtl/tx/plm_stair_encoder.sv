// Staircase encoder and line gearbox

`include "plm_assert.svh"

module plm_stair_encoder
  import plm_pkg::*;
  import plm_gf_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  plm_tx_row_t             row_i       [PLM_TX_ROW_LANES],
    output logic                    line_valid_o,
    output logic        [PLM_W-1:0] line_data_o
);

  localparam int unsigned NumSets = 2;
  localparam int unsigned Lanes = PLM_TX_ROW_LANES;
  localparam int unsigned PhaseWidth = $clog2(PLM_CADENCE_ROWS);
  localparam int unsigned RowSlip = PLM_W - PLM_N;
  localparam int unsigned SlipWidth = $clog2(RowSlip);
  localparam int unsigned LastIndex = PLM_N - 1;
  localparam int unsigned FieldOrder = (1 << PLM_M) - 1;
  localparam int unsigned PairCount = PLM_N / 2;
  localparam int unsigned PairWidth = $clog2(PairCount);
  localparam int unsigned ReadWidth = PairWidth + 1;
  localparam int unsigned SetSpan = 2 << PairWidth;

  typedef logic [PLM_PAR_T4-1:0] remainder_t;
  typedef logic [PLM_N-1:0] row_bits_t;
  typedef logic [PLM_ROW_W-1:0] row_index_t;
  typedef logic [PLM_PAR_T4-1:0][PLM_N-1:0] row_matrix_t;
  typedef logic [PLM_PAR_T3-1:0][PLM_PAR_T4-1:0] reduce_matrix_t;
  typedef logic [PLM_PAR_T4-1:0][PLM_PAR_T4-1:0] step_matrix_t;
  typedef logic [1:0][PLM_PAR_T4-1:0] pair_remainder_t;

  // Multiply a remainder modulo g4 by x
  function automatic remainder_t times_x(remainder_t value);
    times_x = {value[PLM_PAR_T4-2:0], 1'b0};
    if (value[PLM_PAR_T4-1]) times_x = times_x ^ PLM_GEN_T4[PLM_PAR_T4-1:0];
  endfunction

  // Build masks of x^(479-c) for every column c, one mask per remainder bit
  // The table is stepped from the last column so that elaboration stays within the constant
  // evaluation step limits of slang and Yosys.
  function automatic row_matrix_t build_info_matrix();
    remainder_t weight;
    weight = remainder_t'(1);
    for (int column = PLM_N - 1; column >= 0; column--) begin
      for (int unsigned k = 0; k < PLM_PAR_T4; k++) build_info_matrix[k][column] = weight[k];
      weight = times_x(weight);
    end
  endfunction

  // Build the product with x^power as a matrix, one mask per result bit
  function automatic step_matrix_t build_step_matrix(int unsigned power);
    remainder_t term;
    term = xpow_mod_g4(power);
    for (int unsigned j = 0; j < PLM_PAR_T4; j++) begin
      for (int unsigned k = 0; k < PLM_PAR_T4; k++) build_step_matrix[k][j] = term[k];
      term = times_x(term);
    end
  endfunction

  // Multiply a remainder by a constant matrix
  function automatic remainder_t apply_step(step_matrix_t matrix, remainder_t value);
    for (int unsigned k = 0; k < PLM_PAR_T4; k++) apply_step[k] = ^(value & matrix[k]);
  endfunction

  // Build the map from a remainder modulo g4 to one modulo g3
  function automatic reduce_matrix_t build_reduce_matrix();
    logic [PLM_PAR_T3-1:0] term;
    build_reduce_matrix = '0;
    for (int unsigned k = 0; k < PLM_PAR_T4; k++) begin
      term = xpow_mod_g3(k);
      for (int unsigned j = 0; j < PLM_PAR_T3; j++) build_reduce_matrix[j][k] = term[j];
    end
  endfunction

  // The weight of row r is x^(959-r). Stepping to the next row multiplies by x^-1, which is
  // x^1022 because g4 divides x^1023 + 1.
  localparam remainder_t FirstWeight = xpow_mod_g4(PLM_CW_LEN - 1);
  localparam step_matrix_t StepOne = build_step_matrix(FieldOrder - 1);
  localparam step_matrix_t StepTwo = build_step_matrix(FieldOrder - 2);
  localparam row_matrix_t InfoMatrix = build_info_matrix();
  localparam reduce_matrix_t ReduceMatrix = build_reduce_matrix();
  localparam row_bits_t InfoMaskT3 = row_bits_t'({PLM_INFO_T3{1'b1}});
  localparam row_bits_t InfoMaskT4 = row_bits_t'({PLM_INFO_T4{1'b1}});

  // Row sequence
  row_index_t expected_row_q;
  row_index_t expected_row_d;
  logic expected_set_q;
  logic expected_set_d;
  logic previous_valid_q;
  logic previous_valid_d;
  remainder_t expected_weight_q;
  remainder_t expected_weight_d;
  logic expected_pair;

  // Stage 1
  logic [Lanes-1:0] stage1_valid_q;
  row_index_t stage1_row_q;
  logic stage1_set_q;
  logic stage1_read_valid_q;
  logic [ReadWidth-1:0] stage1_read_index_q;
  plm_code_e stage1_code_q;
  row_bits_t [Lanes-1:0] stage1_bits_q;
  remainder_t [Lanes-1:0] stage1_weight_q;
  logic [Lanes-1:0] stage1_flip_q;
  row_index_t [Lanes-1:0] stage1_flip_col_q;
  row_bits_t [Lanes-1:0] info;
  pair_remainder_t read_pair;
  row_bits_t [PLM_PAR_T4-1:0] info_contribution;
  row_bits_t [PLM_PAR_T4-1:0] parity_contribution;
  remainder_t [Lanes-1:0] row_remainder;
  remainder_t [Lanes-1:0] column_remainder;

  // Stage 2
  logic [Lanes-1:0] stage2_valid_q;
  row_index_t stage2_row_q;
  logic stage2_set_q;
  plm_code_e stage2_code_q;
  row_bits_t [Lanes-1:0] stage2_info_q;
  remainder_t [Lanes-1:0] stage2_row_remainder_q;
  remainder_t [Lanes-1:0] stage2_column_remainder_q;
  remainder_t [Lanes-1:0] stage2_weight_q;
  logic [Lanes-1:0] stage2_flip_q;
  row_index_t [Lanes-1:0] stage2_flip_col_q;
  remainder_t [Lanes-1:0] total_remainder;
  remainder_t [Lanes-1:0] parity;

  // Stage 3
  logic [Lanes-1:0] stage3_valid_q;
  row_index_t stage3_row_q;
  logic stage3_set_q;
  row_bits_t [Lanes-1:0] stage3_info_q;
  remainder_t [Lanes-1:0] stage3_parity_q;
  remainder_t [Lanes-1:0] stage3_weight_q;
  logic [Lanes-1:0] stage3_flip_q;
  row_index_t [Lanes-1:0] stage3_flip_col_q;
  row_bits_t [Lanes-1:0] parity_row;
  row_bits_t [Lanes-1:0] coded_row;
  row_bits_t [Lanes-1:0] line_row;

  // Column accumulators, kept as one plane of 480 columns per remainder bit
  row_bits_t accumulator_q[NumSets][PLM_PAR_T4];
  row_bits_t accumulator_d[NumSets][PLM_PAR_T4];

  // Gearbox
  row_bits_t last_row_q;
  logic [PhaseWidth-1:0] out_phase;
  logic out_pair;
  row_bits_t older_row;
  row_bits_t newer_row;
  logic [PhaseWidth-1:0] out_step;
  logic [PhaseWidth+SlipWidth-1:0] out_shift;
  logic line_valid_d;

  // Predict the next row from the fixed cadence
  assign expected_pair = expected_row_q[PhaseWidth-1:0] == '0;

  always_comb begin
    expected_row_d    = expected_row_q;
    expected_set_d    = expected_set_q;
    expected_weight_d = expected_weight_q;
    previous_valid_d  = previous_valid_q;
    if (row_i[0].valid) begin
      if (expected_row_q == row_index_t'(LastIndex)) begin
        expected_row_d    = '0;
        expected_set_d    = !expected_set_q;
        expected_weight_d = FirstWeight;
        previous_valid_d  = 1'b1;
      end else if (expected_pair) begin
        expected_row_d    = expected_row_q + row_index_t'(2);
        expected_weight_d = apply_step(StepTwo, expected_weight_q);
      end else begin
        expected_row_d    = expected_row_q + row_index_t'(1);
        expected_weight_d = apply_step(StepOne, expected_weight_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_row_q    <= '0;
      expected_set_q    <= 1'b0;
      expected_weight_q <= FirstWeight;
      previous_valid_q  <= 1'b0;
    end else begin
      expected_row_q    <= expected_row_d;
      expected_set_q    <= expected_set_d;
      expected_weight_q <= expected_weight_d;
      previous_valid_q  <= previous_valid_d;
    end
  end

  // Capture the rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= '0;
      stage1_row_q <= '0;
      stage1_set_q <= 1'b0;
      stage1_read_valid_q <= 1'b0;
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        stage1_valid_q[lane] <= row_i[lane].valid;
      end
      stage1_row_q <= expected_row_q;
      stage1_set_q <= expected_set_q;
      stage1_read_valid_q <= previous_valid_q;
    end
  end

  // Capture the data and the read index into the set that the previous block filled
  always_ff @(posedge clk_i) begin
    stage1_read_index_q <= {!expected_set_q, PairWidth'(expected_row_q >> 1)};
    stage1_weight_q[0] <= expected_weight_q;
    stage1_weight_q[1] <= apply_step(StepOne, expected_weight_q);
    stage1_code_q <= row_i[0].code;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      stage1_bits_q[lane] <= row_i[lane].bits;
      stage1_flip_q[lane] <= row_i[lane].flip;
      stage1_flip_col_q[lane] <= row_i[lane].flip_col;
    end
  end

  // Mask the information columns
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      info[lane] = stage1_valid_q[lane] ? stage1_bits_q[lane] : '0;
      info[lane] &= stage1_code_q == PLM_CODE_T3 ? InfoMaskT3 : InfoMaskT4;
    end
  end

  // Reduce the row information part
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned k = 0; k < PLM_PAR_T4; k++) begin
        row_remainder[lane][k] = ^(info[lane] & InfoMatrix[k]);
      end
    end
  end

  // Read the column part of the previous block
  // Lane 1 only ever carries the odd row of a pair, so one column pair read serves both lanes.
  // The first block after reset has no predecessor, so its column part reads as zero.
  always_comb begin
    logic [NumSets*SetSpan-1:0] window;
    for (int unsigned k = 0; k < PLM_PAR_T4; k++) begin
      window = '0;
      for (int unsigned set = 0; set < NumSets; set++) begin
        window[set*SetSpan+:PLM_N] = accumulator_q[set][k];
      end
      {read_pair[1][k], read_pair[0][k]} = stage1_read_valid_q ?
          window[{stage1_read_index_q, 1'b0}+:2] : 2'b00;
    end
  end

  assign column_remainder[0] = read_pair[stage1_row_q[0]];
  assign column_remainder[1] = read_pair[1];

  // Update the accumulators
  // Information columns are added in stage 1 and parity columns in stage 3. The two writers hit
  // different sets at a block boundary, and row 0 of a block clears its set in stage 1.
  always_comb begin
    for (int unsigned k = 0; k < PLM_PAR_T4; k++) begin
      info_contribution[k]   = '0;
      parity_contribution[k] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        info_contribution[k] ^= info[lane] & {PLM_N{stage1_weight_q[lane][k]}};
        parity_contribution[k] ^= parity_row[lane] & {PLM_N{stage3_weight_q[lane][k]}};
      end
    end
  end

  always_comb begin
    logic info_hit;
    logic clear;
    logic parity_hit;
    for (int unsigned set = 0; set < NumSets; set++) begin
      info_hit = stage1_valid_q[0] && stage1_set_q == set[0];
      clear = info_hit && stage1_row_q == '0;
      parity_hit = stage3_set_q == set[0];
      for (int unsigned k = 0; k < PLM_PAR_T4; k++) begin
        accumulator_d[set][k] = clear ? '0 : accumulator_q[set][k];
        if (info_hit) accumulator_d[set][k] ^= info_contribution[k];
        if (parity_hit) accumulator_d[set][k] ^= parity_contribution[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    accumulator_q <= accumulator_d;
  end

  // Stage 2 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= '0;
      stage2_row_q   <= '0;
      stage2_set_q   <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
      stage2_row_q   <= stage1_row_q;
      stage2_set_q   <= stage1_set_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage2_code_q <= stage1_code_q;
    stage2_info_q <= info;
    stage2_row_remainder_q <= row_remainder;
    stage2_column_remainder_q <= column_remainder;
    stage2_weight_q <= stage1_weight_q;
    stage2_flip_q <= stage1_flip_q;
    stage2_flip_col_q <= stage1_flip_col_q;
  end

  // Form the parity, reducing to g3 for a T3 block
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      total_remainder[lane] = stage2_row_remainder_q[lane] ^ stage2_column_remainder_q[lane];
      parity[lane] = total_remainder[lane];
      if (stage2_code_q == PLM_CODE_T3) begin
        parity[lane] = '0;
        for (int unsigned j = 0; j < PLM_PAR_T3; j++) begin
          parity[lane][j] = ^(total_remainder[lane] & ReduceMatrix[j]);
        end
      end
    end
  end

  // Stage 3 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q <= '0;
      stage3_row_q   <= '0;
      stage3_set_q   <= 1'b0;
    end else begin
      stage3_valid_q <= stage2_valid_q;
      stage3_row_q   <= stage2_row_q;
      stage3_set_q   <= stage2_set_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage3_info_q <= stage2_info_q;
    stage3_parity_q <= parity;
    stage3_weight_q <= stage2_weight_q;
    stage3_flip_q <= stage2_flip_q;
    stage3_flip_col_q <= stage2_flip_col_q;
  end

  // Place the parity and apply the injected flip
  // The flip is applied after the accumulators take the row, so the next block is encoded from
  // the clean bits and the line carries exactly one error.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      parity_row[lane] = '0;
      if (stage3_valid_q[lane]) begin
        for (int unsigned k = 0; k < PLM_PAR_T4; k++) begin
          parity_row[lane][LastIndex-k] = stage3_parity_q[lane][k];
        end
      end
      coded_row[lane] = stage3_info_q[lane] | parity_row[lane];
      line_row[lane] = coded_row[lane] ^ (row_bits_t'(stage3_flip_q[lane]) << stage3_flip_col_q[lane]);
    end
  end

  // Pack rows into the line word
  // A pair word starts with row 16q in lane 0. Any other word starts with the tail of the previous
  // row, which has slipped 32 bits further for every word since the pair.
  assign out_phase = stage3_row_q[PhaseWidth-1:0];
  assign out_pair = out_phase == '0;
  assign older_row = out_pair ? line_row[0] : last_row_q;
  assign newer_row = out_pair ? line_row[1] : line_row[0];
  assign out_step = out_pair ? '0 : out_phase - PhaseWidth'(1);
  assign out_shift = {out_step, SlipWidth'(0)};

  assign line_valid_d = stage3_valid_q[0] && (line_valid_o || stage3_row_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_o <= 1'b0;
    end else begin
      line_valid_o <= line_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    line_data_o <= PLM_W'({newer_row, older_row} >> out_shift);
    if (stage3_valid_q[0]) begin
      last_row_q <= stage3_valid_q[1] ? line_row[1] : line_row[0];
    end
  end

`ifndef SYNTHESIS
  logic started_q;
  plm_code_e block_code_q;

  // Track the stream for the checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      block_code_q <= PLM_CODE_T3;
    end else if (row_i[0].valid) begin
      started_q <= 1'b1;
      block_code_q <= row_i[0].code;
    end
  end

  // Input cadence
  `PLM_ASSERT(RowOrder_A, clk_i, rst_ni, row_i[0].valid |-> row_i[0].row == expected_row_q)
  `PLM_ASSERT(FirstRow_A, clk_i, rst_ni,
              row_i[0].valid |-> row_i[0].first == (expected_row_q == '0))
  `PLM_ASSERT(PairLane_A, clk_i, rst_ni, row_i[0].valid |-> row_i[1].valid == expected_pair)
  `PLM_ASSERT(PairLaneAlone_A, clk_i, rst_ni, row_i[1].valid |-> row_i[0].valid)
  `PLM_ASSERT(PairRow_A, clk_i, rst_ni,
              row_i[1].valid |-> row_i[1].row == row_i[0].row + 1'b1 && !row_i[1].first)
  `PLM_ASSERT(PairCode_A, clk_i, rst_ni, row_i[1].valid |-> row_i[1].code == row_i[0].code)
  `PLM_ASSERT(RowsContinuous_A, clk_i, rst_ni, started_q |-> row_i[0].valid)
  `PLM_ASSERT(BlockCode_A, clk_i, rst_ni,
              row_i[0].valid && !row_i[0].first |-> row_i[0].code == block_code_q)

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_flip_check
    `PLM_ASSERT(
        FlipColumn_A, clk_i, rst_ni,
        row_i[lane].valid && row_i[lane].flip |-> row_i[lane].flip_col <= row_index_t'(LastIndex))
  end

  // Line output
  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_ASSERT(LineContinuous_A, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1) && $past
                                               (line_valid_o) |-> line_valid_o)
  `PLM_ASSERT(OutPhase_A, clk_i, rst_ni, stage3_valid_q[0] |-> out_phase != PhaseWidth'(1))
  // Skip the first block after a reset, which block_code_q meets at its reset value
  `PLM_COVER(CodeChange_C, clk_i, rst_ni,
             row_i[0].valid && row_i[0].first && started_q && row_i[0].code != block_code_q)
`endif

endmodule
