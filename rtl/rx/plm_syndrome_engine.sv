// Receive syndrome engine

`include "plm_assert.svh"

module plm_syndrome_engine
  import plm_pkg::*;
  import plm_gf_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  plm_rx_word_t word_i,
    output plm_rx_row_t  row_o [PLM_RX_ROW_LANES],
    output plm_syn_upd_t syn_o [PLM_RX_ROW_LANES]
);

  // A word sampled at edge n has its rows on row_o and syn_o at edge n + RowLatency
  localparam int unsigned RowLatency = 5;

  localparam int unsigned Lanes = PLM_RX_ROW_LANES;
  localparam int unsigned SynBits = $bits(plm_syn_t);
  localparam int unsigned FieldOrder = (1 << PLM_M) - 1;
  localparam int unsigned LastWord = PLM_WORDS - 1;
  localparam int unsigned LastRow = PLM_N - 1;
  localparam int unsigned LastPhase = PLM_CADENCE_WORDS - 1;
  localparam int unsigned PhaseWidth = $clog2(PLM_CADENCE_WORDS);
  localparam int unsigned RowSlip = PLM_W - PLM_N;
  localparam int unsigned SecondRowStart = PLM_W + PLM_N - RowSlip * LastPhase;
  localparam int unsigned Chunks = 4;
  localparam int unsigned ChunkBits = PLM_N / Chunks;
  localparam int unsigned GroupSize = 32;
  localparam int unsigned Groups = PLM_N / GroupSize;
  localparam int unsigned OffsetWidth = $clog2(GroupSize);
  localparam int unsigned GroupWidth = PLM_ROW_W - OffsetWidth;

  typedef logic [PLM_N-1:0] row_bits_t;
  typedef logic [PLM_ROW_W-1:0] row_index_t;
  typedef logic [PLM_WORD_IDX_W-1:0] word_index_t;
  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef row_bits_t [SynBits-1:0] syn_planes_t;

  // Multiply S1, S3, S5 and S7 by alpha, alpha^3, alpha^5 and alpha^7
  function automatic plm_syn_t syn_step_up(plm_syn_t value);
    syn_step_up = value;
    syn_step_up.s1 = gf_times_alpha(syn_step_up.s1);
    for (int unsigned step = 0; step < 3; step++) syn_step_up.s3 = gf_times_alpha(syn_step_up.s3);
    for (int unsigned step = 0; step < 5; step++) syn_step_up.s5 = gf_times_alpha(syn_step_up.s5);
    for (int unsigned step = 0; step < 7; step++) syn_step_up.s7 = gf_times_alpha(syn_step_up.s7);
  endfunction

  // Multiply each syndrome by its own factor
  function automatic plm_syn_t syn_scale(plm_syn_t value, plm_syn_t factor);
    syn_scale.s1 = gf_mul(value.s1, factor.s1);
    syn_scale.s3 = gf_mul(value.s3, factor.s3);
    syn_scale.s5 = gf_mul(value.s5, factor.s5);
    syn_scale.s7 = gf_mul(value.s7, factor.s7);
  endfunction

  // Build the row weight planes, bit c of plane b is bit b of syn_of_degree(479 - c)
  // The table is stepped from the last column to stay within the constant evaluation step
  // limits of slang and Yosys.
  function automatic syn_planes_t build_row_planes();
    plm_syn_t weight;
    weight = syn_of_degree(0);
    for (int column = PLM_N - 1; column >= 0; column--) begin
      for (int unsigned b = 0; b < SynBits; b++) build_row_planes[b][column] = weight[b];
      weight = syn_step_up(weight);
    end
  endfunction

  localparam syn_planes_t RowPlanes = build_row_planes();
  localparam plm_syn_t FirstColumnWeight = syn_of_degree(PLM_CW_LEN - 1);
  localparam plm_syn_t StepDownOne = syn_of_degree(FieldOrder - 1);
  localparam plm_syn_t StepDownTwo = syn_of_degree(FieldOrder - 2);

  // Input register
  logic in_valid_q;
  word_index_t in_index_q;
  logic [PLM_W-1:0] in_data_q;
  logic [PLM_W-1:0] last_data_q;

  // Block sequence
  logic block_open_q;
  phase_t next_phase_q;
  row_index_t next_row_q;
  plm_syn_t next_weight_q;
  logic start;
  logic accept;
  logic pair;
  phase_t phase;
  row_index_t row;
  logic [2*PLM_W-1:0] joined;
  row_bits_t [Lanes-1:0] lane_bits;
  plm_syn_t [Lanes-1:0] lane_weight;

  // Stage 1, assembled rows
  logic [Lanes-1:0] stage1_valid_q;
  logic stage1_start_q;
  row_index_t [Lanes-1:0] stage1_row_q;
  row_bits_t [Lanes-1:0] stage1_bits_q;
  plm_syn_t [Lanes-1:0] stage1_weight_q;

  // Column accumulators, one plane of 480 columns per syndrome bit
  syn_planes_t fill_q;
  syn_planes_t read_q;
  logic fill_valid_q;
  syn_planes_t contribution;

  // Stage 2, row syndrome chunks
  logic [Lanes-1:0] stage2_valid_q;
  row_index_t [Lanes-1:0] stage2_row_q;
  row_bits_t [Lanes-1:0] stage2_bits_q;
  plm_syn_t [Lanes-1:0][Chunks-1:0] stage2_chunk_q;

  // Stage 3, column read by group
  logic [Lanes-1:0] stage3_valid_q;
  row_index_t [Lanes-1:0] stage3_row_q;
  row_bits_t [Lanes-1:0] stage3_bits_q;
  plm_syn_t [Lanes-1:0] stage3_row_syn_q;
  plm_syn_t [Lanes-1:0][Groups-1:0] stage3_column_q;
  plm_syn_t [Lanes-1:0][Groups-1:0] group_column;
  plm_syn_t [Lanes-1:0] row_syn;

  // Output register
  logic [Lanes-1:0] out_valid_q;
  row_index_t [Lanes-1:0] out_row_q;
  row_bits_t [Lanes-1:0] out_bits_q;
  plm_syn_t [Lanes-1:0] out_syn_q;

  // Register the input word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_index_q <= '0;
    end else begin
      in_valid_q <= word_i.valid;
      if (word_i.valid) in_index_q <= word_i.index;
    end
  end

  // Both data registers load only on valid words, so last_data_q always holds the valid word
  // before in_data_q whatever the gap between them.
  always_ff @(posedge clk_i) begin
    if (word_i.valid) begin
      in_data_q   <= word_i.data;
      last_data_q <= in_data_q;
    end
  end

  // Place the word in the row cadence
  assign start = in_valid_q && (in_index_q == '0);
  assign accept = in_valid_q && (start || block_open_q);
  assign phase = start ? '0 : next_phase_q;
  assign row = start ? '0 : next_row_q;
  assign pair = phase == phase_t'(LastPhase);

  // Advance the cadence by one or two rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_open_q  <= 1'b0;
      next_phase_q  <= '0;
      next_row_q    <= '0;
      next_weight_q <= '0;
    end else if (accept) begin
      block_open_q  <= 1'b1;
      next_phase_q  <= pair ? '0 : phase + 1'b1;
      next_row_q    <= row + (pair ? row_index_t'(2) : row_index_t'(1));
      next_weight_q <= pair ? syn_scale(lane_weight[0], StepDownTwo) : lane_weight[1];
    end
  end

  // Step the column weight down by one degree per row
  assign lane_weight[0] = start ? FirstColumnWeight : next_weight_q;
  assign lane_weight[1] = syn_scale(lane_weight[0], StepDownOne);

  // Cut the rows out of the current and previous word
  assign joined = {in_data_q, last_data_q};

  always_comb begin
    lane_bits[0] = '0;
    for (int unsigned step = 0; step < PLM_CADENCE_WORDS; step++) begin
      if (phase == phase_t'(step)) lane_bits[0] = joined[PLM_W-RowSlip*step+:PLM_N];
    end
    lane_bits[1] = joined[SecondRowStart+:PLM_N];
  end

  // Register the assembled rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= '0;
      stage1_start_q <= 1'b0;
    end else begin
      stage1_valid_q <= {accept && pair, accept};
      stage1_start_q <= start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage1_row_q[0] <= row;
      stage1_row_q[1] <= row + 1'b1;
      stage1_bits_q   <= lane_bits;
      stage1_weight_q <= lane_weight;
    end
  end

  // Add the weighted row bits to every column
  always_comb begin
    for (int unsigned b = 0; b < SynBits; b++) begin
      contribution[b] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (stage1_valid_q[lane] && stage1_weight_q[lane][b]) begin
          contribution[b] = contribution[b] ^ stage1_bits_q[lane];
        end
      end
    end
  end

  // A new block hands the filled set to the read side and restarts the fill with its own
  // first row. Rows still in later stages have already read their columns or read them from
  // the set loaded here, never from the one being filled.
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < SynBits; b++) begin
      if (stage1_start_q) begin
        read_q[b] <= fill_valid_q ? fill_q[b] : '0;
        fill_q[b] <= contribution[b];
      end else if (|stage1_valid_q) begin
        fill_q[b] <= fill_q[b] ^ contribution[b];
      end
    end
  end

  // The fill set holds garbage until the first block after reset starts it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else if (stage1_start_q) begin
      fill_valid_q <= 1'b1;
    end
  end

  // Reduce the rows chunk by chunk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= '0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q[0]) begin
      stage2_row_q  <= stage1_row_q;
      stage2_bits_q <= stage1_bits_q;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
          for (int unsigned b = 0; b < SynBits; b++) begin
            stage2_chunk_q[lane][chunk][b] <=
                ^(stage1_bits_q[lane][chunk*ChunkBits+:ChunkBits] &
                  RowPlanes[b][chunk*ChunkBits+:ChunkBits]);
          end
        end
      end
    end
  end

  // Sum the chunks and read the columns within each group
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      row_syn[lane] = '0;
      for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
        row_syn[lane] = row_syn[lane] ^ stage2_chunk_q[lane][chunk];
      end
      for (int unsigned group = 0; group < Groups; group++) begin
        for (int unsigned b = 0; b < SynBits; b++) begin
          group_column[lane][group][b] =
              read_q[b][row_index_t'(group*GroupSize)+row_index_t'(offset_t'(stage2_row_q[lane]))];
        end
      end
    end
  end

  // Register the group candidates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q <= '0;
    end else begin
      stage3_valid_q <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q[0]) begin
      stage3_row_q     <= stage2_row_q;
      stage3_bits_q    <= stage2_bits_q;
      stage3_row_syn_q <= row_syn;
      stage3_column_q  <= group_column;
    end
  end

  // Pick the group and add the column part
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= stage3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage3_valid_q[0]) begin
      out_row_q  <= stage3_row_q;
      out_bits_q <= stage3_bits_q;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        out_syn_q[lane] <= stage3_row_syn_q[lane] ^
            stage3_column_q[lane][group_t'(stage3_row_q[lane] >> OffsetWidth)];
      end
    end
  end

  // Drive the outputs
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      row_o[lane].valid    = out_valid_q[lane];
      row_o[lane].row      = out_row_q[lane];
      row_o[lane].bits     = out_bits_q[lane];
      syn_o[lane].valid    = out_valid_q[lane];
      syn_o[lane].codeword = out_row_q[lane];
      syn_o[lane].value    = out_syn_q[lane];
    end
  end

  // Input protocol
  `PLM_ASSERT(WordIndexInBlock, clk_i, rst_ni,
              word_i.valid |-> (word_i.index <= word_index_t'(LastWord)))

`ifndef SYNTHESIS
  word_index_t expected_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_index_q <= '0;
    end else if (accept) begin
      expected_index_q <= in_index_q + 1'b1;
    end
  end

  `PLM_ASSERT(WordIndexInOrder, clk_i, rst_ni,
              in_valid_q && block_open_q && !start |-> (in_index_q == expected_index_q))
  `PLM_ASSERT(
      LastWordIsPair, clk_i, rst_ni,
      accept && (in_index_q == word_index_t'(LastWord)) |-> pair && (row == row_index_t'(LastRow - 1)))
`endif

  // Row sequence and weights
  `PLM_ASSERT(RowInBlock, clk_i, rst_ni,
              stage1_valid_q[1] |-> (stage1_row_q[1] <= row_index_t'(LastRow)))
  `PLM_ASSERT(SecondLaneWithFirst, clk_i, rst_ni, stage1_valid_q[1] |-> stage1_valid_q[0])
  `PLM_ASSERT(StartOnFirstRow, clk_i, rst_ni,
              stage1_start_q |-> stage1_valid_q[0] && (stage1_row_q[0] == '0))
  `PLM_ASSERT(ColumnWeightOfRow, clk_i, rst_ni,
              stage1_valid_q[0] |-> (stage1_weight_q[0] == syn_of_degree(
              PLM_CW_LEN - 1 - int'(stage1_row_q[0]))))

  // Output lanes
  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_ASSERT(FixedRowLatency, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, RowLatency - 1)
                                              |-> row_o[0].valid == $past(accept, RowLatency - 1))
  `PLM_ASSERT(OutputLaneOrder, clk_i, rst_ni,
              row_o[1].valid |-> row_o[0].valid && (row_o[1].row == row_o[0].row + 1'b1))

  `PLM_ASSERT_INIT(CadenceFillsWords, PLM_CADENCE_WORDS * PLM_W == PLM_CADENCE_ROWS * PLM_N)
  `PLM_ASSERT_INIT(OnePairPerCadence, PLM_CADENCE_ROWS == PLM_CADENCE_WORDS + 1)
  `PLM_ASSERT_INIT(WholeCadences, PLM_WORDS % PLM_CADENCE_WORDS == 0)
  `PLM_ASSERT_INIT(GroupsCoverRows, Groups * GroupSize == PLM_N)
  `PLM_ASSERT_INIT(ChunksCoverRow, Chunks * ChunkBits == PLM_N)

endmodule
