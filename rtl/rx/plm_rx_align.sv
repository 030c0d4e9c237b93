// Receive alignment search

`include "plm_assert.svh"

module plm_rx_align
  import plm_pkg::*;
  import plm_gf_pkg::*;
  import plm_rx_framer_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            step_i,
    input  logic         [       PLM_W-1:0] next_word_i,
    input  logic         [       PLM_W-1:0] word_i,
    input  logic                            window_real_i,
    input  logic         [       PLM_W-1:0] copy_next_word_i,
    input  logic         [       PLM_W-1:0] copy_word_i,
    input  logic         [PLM_RX_OFS_W-1:0] lock_offset_i,
    input  logic         [            15:0] expect_count_i,
    output plm_rx_lane_t [PLM_RX_LANES-1:0] lanes_o
);

  localparam int unsigned QuarterBits = 16;
  localparam int unsigned Quarters = PLM_AW_BITS / QuarterBits;
  localparam int unsigned QuarterCountW = 3;
  localparam int unsigned QuarterCountMax = (1 << QuarterCountW) - 1;
  localparam int unsigned QuarterOnesW = $clog2(QuarterBits + 1);
  localparam int unsigned CopyBits = PLM_FF_COPIES * PLM_FF_BITS;
  localparam int unsigned SegmentBits = PLM_RX_LANE_SPAN - 1 + CopyBits;
  localparam int unsigned WideW = PLM_RX_OFS_W + 2;
  localparam int unsigned TotalW = QuarterCountW + 2;
  localparam logic [WideW-1:0] SlipRange = WideW'(PLM_RX_SLIP_RANGE);
  localparam logic [WideW-1:0] WordBits = WideW'(PLM_W);
  localparam logic [TotalW-1:0] MaxErrors = TotalW'(PLM_AW_MAX_ERRORS);

  typedef logic [PLM_CRC_DATA_BITS-1:0][15:0] crc_columns_t;
  typedef logic [Quarters-1:0][QuarterCountW-1:0] quarter_counts_t;

  // Build the CRC of every single-bit message, so a check is one XOR tree
  function automatic crc_columns_t crc_columns();
    crc_columns_t columns;
    for (int bit_index = 0; bit_index < PLM_CRC_DATA_BITS; bit_index++) begin
      columns[bit_index] = crc16_of_fields(PLM_CRC_DATA_BITS'(1) << bit_index) ^
          crc16_of_fields('0);
    end
    return columns;
  endfunction

  localparam logic [15:0] CrcOfZero = crc16_of_fields('0);
  localparam crc_columns_t CrcColumns = crc_columns();

  function automatic logic copy_passes(plm_ff_t copy);
    logic [PLM_CRC_DATA_BITS-1:0] fields;
    logic [15:0] crc;
    fields = copy[PLM_CRC_DATA_BITS-1:0];
    crc = CrcOfZero;
    for (int bit_index = 0; bit_index < PLM_CRC_DATA_BITS; bit_index++) begin
      if (fields[bit_index]) crc = crc ^ CrcColumns[bit_index];
    end
    return crc == copy.crc;
  endfunction

  function automatic int unsigned lane_base(int unsigned lane);
    return lane * PLM_RX_LANE_SPAN;
  endfunction

  function automatic int unsigned lane_span(int unsigned lane);
    return (lane_base(lane) + PLM_RX_LANE_SPAN > PLM_W) ? PLM_W - lane_base(lane) :
        PLM_RX_LANE_SPAN;
  endfunction

  // Count the ones of a quarter in a 5-bit sum
  // $countones gives a 32-bit sum, which synthesis expands into 2,048 wide adder
  // trees before it trims them and which ran it out of memory.
  function automatic logic [QuarterOnesW-1:0] quarter_ones(logic [QuarterBits-1:0] bits);
    logic [QuarterOnesW-1:0] ones;
    ones = '0;
    for (int bit_index = 0; bit_index < QuarterBits; bit_index++) begin
      ones = ones + QuarterOnesW'(bits[bit_index]);
    end
    return ones;
  endfunction

  // Count mismatches per quarter at every offset
  logic [2*PLM_W-1:0] window;
  quarter_counts_t [PLM_W-1:0] quarter_d;
  quarter_counts_t [PLM_W-1:0] quarter_q;
  logic quarter_real_q;

  assign window = {next_word_i, word_i};

  always_comb begin
    for (int offset = 0; offset < PLM_W; offset++) begin
      for (int quarter = 0; quarter < Quarters; quarter++) begin
        logic [ QuarterBits-1:0] diff;
        logic [QuarterOnesW-1:0] ones;
        diff = window[offset+quarter*QuarterBits+:QuarterBits] ^
            PLM_ALIGN_WORD[quarter*QuarterBits+:QuarterBits];
        ones = quarter_ones(diff);
        quarter_d[offset][quarter] = (ones > QuarterOnesW'(QuarterCountMax)) ?
            QuarterCountW'(QuarterCountMax) : QuarterCountW'(ones);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) quarter_q <= quarter_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quarter_real_q <= 1'b0;
    else if (step_i) quarter_real_q <= window_real_i;
  end

  // Threshold and encode one hit per lane
  logic [PLM_W-1:0] hit;
  logic [PLM_RX_LANES-1:0] lane_hit_d;
  logic [PLM_RX_LANES-1:0] lane_hit_q;
  logic [PLM_RX_LANES-1:0][PLM_RX_LANE_POS_W-1:0] lane_pos_d;
  logic [PLM_RX_LANES-1:0][PLM_RX_LANE_POS_W-1:0] lane_pos_q;

  always_comb begin
    for (int offset = 0; offset < PLM_W; offset++) begin
      logic [TotalW-1:0] total;
      total = '0;
      for (int quarter = 0; quarter < Quarters; quarter++) begin
        total = total + TotalW'(quarter_q[offset][quarter]);
      end
      hit[offset] = quarter_real_q && (total <= MaxErrors);
    end
  end

  always_comb begin
    for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
      lane_hit_d[lane] = 1'b0;
      lane_pos_d[lane] = '0;
      for (int pos = 0; pos < lane_span(lane); pos++) begin
        if (hit[lane_base(lane)+pos]) begin
          lane_hit_d[lane] = 1'b1;
          lane_pos_d[lane] = lane_pos_d[lane] | PLM_RX_LANE_POS_W'(pos);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_hit_q <= '0;
      lane_pos_q <= '0;
    end else if (step_i) begin
      lane_hit_q <= lane_hit_d;
      lane_pos_q <= lane_pos_d;
    end
  end

  // Cut out the three copies behind each hit
  logic [2*PLM_W-1:0] copy_window;
  logic [PLM_RX_LANES-1:0][CopyBits-1:0] copies_d;
  logic [PLM_RX_LANES-1:0][CopyBits-1:0] copies_q;
  logic [PLM_RX_LANES-1:0] copy_hit_q;
  logic [PLM_RX_LANES-1:0][PLM_RX_OFS_W-1:0] copy_offset_q;

  assign copy_window = {copy_next_word_i, copy_word_i};

  always_comb begin
    for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
      logic [SegmentBits-1:0] segment;
      segment = copy_window[lane_base(lane)+PLM_AW_BITS+:SegmentBits];
      copies_d[lane] = segment[$clog2(SegmentBits)'(lane_pos_q[lane])+:CopyBits];
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) copies_q <= copies_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_hit_q <= '0;
      copy_offset_q <= '0;
    end else if (step_i) begin
      copy_hit_q <= lane_hit_q;
      for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
        copy_offset_q[lane] <= PLM_RX_OFS_W'(lane_base(lane)) + PLM_RX_OFS_W'(lane_pos_q[lane]);
      end
    end
  end

  // Check CRCs, vote and place the hit against the locked offset
  plm_rx_lane_t [PLM_RX_LANES-1:0] lanes_d;
  plm_rx_lane_t [PLM_RX_LANES-1:0] lanes_q;

  always_comb begin
    for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
      plm_ff_t [PLM_FF_COPIES-1:0] copy;
      logic [PLM_FF_COPIES-1:0] passes;
      logic agree_01;
      logic agree_02;
      logic agree_12;
      plm_rx_copy_t [PLM_FF_COPIES-1:0] fields;
      plm_rx_copy_t chosen;
      logic [WideW-1:0] offset;
      logic [WideW-1:0] lock_offset;

      copy = copies_q[lane];
      for (int index = 0; index < PLM_FF_COPIES; index++) begin
        passes[index] = copy_passes(copy[index]);
        fields[index].frame_count = copy[index].frame_count;
        fields[index].code = copy[index].code;
        fields[index].next_code = copy[index].next_code;
        fields[index].countdown = copy[index].countdown;
      end

      agree_01 = passes[0] && passes[1] &&
          (copy[0][PLM_CRC_DATA_BITS-1:0] == copy[1][PLM_CRC_DATA_BITS-1:0]);
      agree_02 = passes[0] && passes[2] &&
          (copy[0][PLM_CRC_DATA_BITS-1:0] == copy[2][PLM_CRC_DATA_BITS-1:0]);
      agree_12 = passes[1] && passes[2] &&
          (copy[1][PLM_CRC_DATA_BITS-1:0] == copy[2][PLM_CRC_DATA_BITS-1:0]);

      // Prefer an agreeing pair, then the first copy that passes
      if (agree_01 || agree_02) chosen = fields[0];
      else if (agree_12) chosen = fields[1];
      else if (passes[0]) chosen = fields[0];
      else if (passes[1]) chosen = fields[1];
      else chosen = fields[2];

      offset = WideW'(copy_offset_q[lane]);
      lock_offset = WideW'(lock_offset_i);

      lanes_d[lane].hit = copy_hit_q[lane];
      lanes_d[lane].offset = copy_offset_q[lane];
      lanes_d[lane].good = |passes;
      lanes_d[lane].agreed = agree_01 || agree_02 || agree_12;
      lanes_d[lane].count_ok = 1'b0;
      for (int index = 0; index < PLM_FF_COPIES; index++) begin
        if (passes[index] && copy[index].frame_count == expect_count_i) begin
          lanes_d[lane].count_ok = 1'b1;
        end
      end
      lanes_d[lane].exact = (offset == lock_offset);
      lanes_d[lane].near_same = (offset != lock_offset) && (offset + SlipRange >= lock_offset) &&
          (offset <= lock_offset + SlipRange);
      lanes_d[lane].near_before = (offset + SlipRange >= lock_offset + WordBits);
      lanes_d[lane].near_after = (offset + WordBits <= lock_offset + SlipRange);
      lanes_d[lane].copy = chosen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lanes_q <= '0;
    else if (step_i) lanes_q <= lanes_d;
  end

  assign lanes_o = lanes_q;

  // Check the lane width against the alignment word
  for (genvar lane = 0; lane < PLM_RX_LANES; lane++) begin : gen_lane_checks
    `PLM_ASSERT(SingleHitPerLane, clk_i, rst_ni, $onehot0(hit[lane_base(lane)+:lane_span(lane)]))
  end

  `PLM_ASSERT_INIT(LanesCoverWord, PLM_RX_LANES * PLM_RX_LANE_SPAN >= PLM_W)

endmodule
