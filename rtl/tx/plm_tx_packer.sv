// Transmit row packer

`include "plm_assert.svh"

module plm_tx_packer
  import plm_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          slot_write_i,
    input  logic                          slot_fill_i,
    input  logic        [      PLM_W-1:0] slot_data_i,
    input  logic                          frame_load_i,
    input  plm_code_e                     frame_code_i,
    input  logic        [PLM_OH_BITS-1:0] frame_overhead_i,
    input  logic                          frame_flip_i,
    input  logic        [  PLM_ROW_W-1:0] frame_flip_row_i,
    input  logic        [  PLM_ROW_W-1:0] frame_flip_col_i,
    output plm_tx_row_t                   row_o           [PLM_TX_ROW_LANES]
);

  // Five slots are enough for the fixed slot and row schedules of both codes, including a
  // code change between frames. The read tags below check this in simulation.
  localparam int unsigned RingDepth = 5;
  localparam int unsigned RingIndexW = $clog2(RingDepth);
  localparam int unsigned OffsetW = $clog2(PLM_W);
  localparam int unsigned InfoW = $clog2(PLM_W) + 1;
  localparam int unsigned InfoMax = PLM_INFO_T3;
  localparam int unsigned CoarseStep = 64;
  localparam int unsigned MidStep = 8;
  localparam int unsigned CoarseW = $clog2(CoarseStep);
  localparam int unsigned MidW = $clog2(MidStep);
  localparam int unsigned StageAWidth = InfoMax + CoarseStep - 1;
  localparam int unsigned StageBWidth = InfoMax + MidStep - 1;
  localparam int unsigned WindowIndexW = $clog2(2 * PLM_W);
  localparam int unsigned StageAIndexW = $clog2(StageAWidth);
  localparam int unsigned StageBIndexW = $clog2(StageBWidth);
  localparam int unsigned CadenceW = $clog2(PLM_CADENCE_WORDS);
  localparam logic [CadenceW-1:0] LastCadence = CadenceW'(PLM_CADENCE_WORDS - 1);
  localparam logic [PLM_ROW_W-1:0] LastRow = PLM_ROW_W'(PLM_N - 1);
  localparam logic [OffsetW-1:0] FirstRowOffset = OffsetW'(PLM_W - PLM_OH_BITS);
  localparam logic [InfoW-1:0] InfoBitsT3 = InfoW'(PLM_INFO_T3);
  localparam logic [InfoW-1:0] InfoBitsT4 = InfoW'(PLM_INFO_T4);
  localparam logic [InfoMax-1:0] InfoMaskT4 = {
    {(InfoMax - PLM_INFO_T4) {1'b0}}, {PLM_INFO_T4{1'b1}}
  };

  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic [PLM_ROW_W-1:0] row;
    plm_code_e            code;
    logic                 flip;
    logic [PLM_ROW_W-1:0] flip_col;
  } row_meta_t;

  function automatic logic [RingIndexW-1:0] ring_add(logic [RingIndexW-1:0] index,
                                                     logic [1:0] step);
    logic [RingIndexW:0] sum;
    sum = {1'b0, index} + {{(RingIndexW - 1) {1'b0}}, step};
    if (sum >= (RingIndexW + 1)'(RingDepth)) sum = sum - (RingIndexW + 1)'(RingDepth);
    return sum[RingIndexW-1:0];
  endfunction

  // Store the decided slots
  logic [     PLM_W-1:0] ring_q      [RingDepth];
  logic [RingIndexW-1:0] write_ptr_q;

  always_ff @(posedge clk_i) begin
    if (slot_write_i) ring_q[write_ptr_q] <= slot_fill_i ? '0 : slot_data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (slot_write_i) begin
      write_ptr_q <= ring_add(write_ptr_q, 2'd1);
    end
  end

  // Step the row sequencer
  logic                        rows_on_q;
  logic      [  PLM_ROW_W-1:0] row_q;
  logic      [   CadenceW-1:0] cadence_q;
  logic      [    OffsetW-1:0] offset_q;
  logic      [ RingIndexW-1:0] read_ptr_q;
  plm_code_e                   code_q;
  logic                        flip_q;
  logic      [  PLM_ROW_W-1:0] flip_row_q;
  logic      [  PLM_ROW_W-1:0] flip_col_q;
  logic      [PLM_OH_BITS-1:0] overhead_q;

  logic                        pair;
  logic      [      InfoW-1:0] info_bits;
  logic      [      InfoW-1:0] end_first;
  logic      [      InfoW-1:0] end_second;
  logic                        advance_first;
  logic                        advance_second;
  logic      [    OffsetW-1:0] offset_second;
  logic      [    OffsetW-1:0] offset_third;
  logic      [            1:0] ptr_step;

  // Find where the next rows start
  assign pair = cadence_q == '0;
  assign info_bits = (code_q == PLM_CODE_T4) ? InfoBitsT4 : InfoBitsT3;
  assign end_first = InfoW'(offset_q) + info_bits;
  assign advance_first = end_first[OffsetW];
  assign offset_second = end_first[OffsetW-1:0];
  assign end_second = InfoW'(offset_second) + info_bits;
  assign advance_second = end_second[OffsetW];
  assign offset_third = end_second[OffsetW-1:0];
  assign ptr_step = frame_load_i ? 2'd0 : 2'(advance_first) + 2'(pair && advance_second);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_on_q  <= 1'b0;
      row_q      <= '0;
      cadence_q  <= '0;
      offset_q   <= FirstRowOffset;
      read_ptr_q <= RingIndexW'(RingDepth - 1);
      code_q     <= PLM_CODE_T3;
      flip_q     <= 1'b0;
      flip_row_q <= '0;
      flip_col_q <= '0;
    end else if (frame_load_i) begin
      rows_on_q  <= 1'b1;
      row_q      <= '0;
      cadence_q  <= '0;
      offset_q   <= FirstRowOffset;
      code_q     <= frame_code_i;
      flip_q     <= frame_flip_i;
      flip_row_q <= frame_flip_row_i;
      flip_col_q <= frame_flip_col_i;
    end else if (rows_on_q) begin
      row_q      <= row_q + (pair ? PLM_ROW_W'(2) : PLM_ROW_W'(1));
      cadence_q  <= (cadence_q == LastCadence) ? '0 : cadence_q + 1'b1;
      offset_q   <= pair ? offset_third : offset_second;
      read_ptr_q <= ring_add(read_ptr_q, ptr_step);
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_load_i) overhead_q <= frame_overhead_i;
  end

  // Select the slots under each lane
  // Row 0 takes the overhead in place of the previous slot, and the last row must not see the
  // first slot of the next frame, which may already sit in the ring.
  logic      [  PLM_W-1:0] slot_first;
  logic      [  PLM_W-1:0] slot_second;
  logic      [  PLM_W-1:0] slot_third;
  logic      [  PLM_W-1:0] lane_low    [PLM_TX_ROW_LANES];
  logic      [  PLM_W-1:0] lane_high   [PLM_TX_ROW_LANES];
  logic      [OffsetW-1:0] lane_offset [PLM_TX_ROW_LANES];
  row_meta_t               lane_meta   [PLM_TX_ROW_LANES];

  assign slot_first = ring_q[read_ptr_q];
  assign slot_second = ring_q[ring_add(read_ptr_q, 2'd1)];
  assign slot_third = ring_q[ring_add(read_ptr_q, 2'd2)];

  assign lane_low[0] = (row_q == '0) ? {overhead_q, {(PLM_W - PLM_OH_BITS) {1'b0}}} : slot_first;
  assign lane_high[0] = (row_q == LastRow) ? '0 : slot_second;
  assign lane_offset[0] = offset_q;
  assign lane_low[1] = advance_first ? slot_second : slot_first;
  assign lane_high[1] = advance_first ? slot_third : slot_second;
  assign lane_offset[1] = offset_second;

  // Tag the rows
  always_comb begin
    for (int lane = 0; lane < PLM_TX_ROW_LANES; lane++) begin
      lane_meta[lane].row = row_q + PLM_ROW_W'(lane);
      lane_meta[lane].first = lane_meta[lane].row == '0;
      lane_meta[lane].code = code_q;
      lane_meta[lane].flip = flip_q && (flip_row_q == lane_meta[lane].row);
      lane_meta[lane].flip_col = flip_col_q;
    end
    lane_meta[0].valid = rows_on_q;
    lane_meta[1].valid = rows_on_q && pair;
  end

  // Shift in three steps
  logic      [StageAWidth-1:0] stage_a_data  [PLM_TX_ROW_LANES];
  logic      [    OffsetW-1:0] stage_a_offset[PLM_TX_ROW_LANES];
  row_meta_t                   stage_a_meta  [PLM_TX_ROW_LANES];
  logic      [StageBWidth-1:0] stage_b_data  [PLM_TX_ROW_LANES];
  logic      [       MidW-1:0] stage_b_offset[PLM_TX_ROW_LANES];
  row_meta_t                   stage_b_meta  [PLM_TX_ROW_LANES];
  logic      [      PLM_N-1:0] out_bits      [PLM_TX_ROW_LANES];
  row_meta_t                   out_meta      [PLM_TX_ROW_LANES];

  for (genvar lane = 0; lane < PLM_TX_ROW_LANES; lane++) begin : g_lane
    logic [    2*PLM_W-1:0] window;
    logic [StageAWidth-1:0] coarse;
    logic [StageBWidth-1:0] mid;
    logic [    InfoMax-1:0] fine;
    logic [    InfoMax-1:0] info;

    assign window = {lane_high[lane], lane_low[lane]};
    assign coarse = window[WindowIndexW'({
      lane_offset[lane][OffsetW-1:CoarseW], {CoarseW{1'b0}}
    })+:StageAWidth];
    assign mid = stage_a_data[lane][StageAIndexW'({
      stage_a_offset[lane][CoarseW-1:MidW], {MidW{1'b0}}
    })+:StageBWidth];
    assign fine = stage_b_data[lane][StageBIndexW'(stage_b_offset[lane])+:InfoMax];
    assign info = fine & ((stage_b_meta[lane].code == PLM_CODE_T4) ? InfoMaskT4 : '1);

    always_ff @(posedge clk_i) begin
      stage_a_data[lane] <= coarse;
      stage_b_data[lane] <= mid;
      out_bits[lane] <= {{(PLM_N - InfoMax) {1'b0}}, info};
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_a_offset[lane] <= '0;
        stage_a_meta[lane]   <= '0;
        stage_b_offset[lane] <= '0;
        stage_b_meta[lane]   <= '0;
        out_meta[lane]       <= '0;
      end else begin
        stage_a_offset[lane] <= lane_offset[lane];
        stage_a_meta[lane]   <= lane_meta[lane];
        stage_b_offset[lane] <= stage_a_offset[lane][MidW-1:0];
        stage_b_meta[lane]   <= stage_a_meta[lane];
        out_meta[lane]       <= stage_b_meta[lane];
      end
    end

    assign row_o[lane] = '{
            valid: out_meta[lane].valid,
            first: out_meta[lane].first,
            row: out_meta[lane].row,
            code: out_meta[lane].code,
            flip: out_meta[lane].flip,
            flip_col: out_meta[lane].flip_col,
            bits: out_bits[lane]
        };
  end

  // Check the invariants
  `PLM_ASSERT(ReadPtrInRing, clk_i, rst_ni, read_ptr_q < RingIndexW'(RingDepth))
  `PLM_ASSERT(WritePtrInRing, clk_i, rst_ni, write_ptr_q < RingIndexW'(RingDepth))
  `PLM_ASSERT(LoadAtFrameEnd, clk_i, rst_ni,
              (frame_load_i && rows_on_q) |-> (row_q == LastRow && cadence_q == LastCadence))
  `PLM_ASSERT(FrameEndLoads, clk_i, rst_ni, (rows_on_q && row_q == LastRow) |-> frame_load_i)
  `PLM_ASSERT(RowZeroPaired, clk_i, rst_ni, (rows_on_q && row_q == '0) |-> pair)

`ifndef SYNTHESIS
  // Check that each lane reads the slot it expects, using slot numbers kept beside the ring
  logic [31:0] write_seq_q;
  logic [31:0] read_seq_q;
  logic [31:0] tag_q[RingDepth];
  logic [31:0] second_tag;
  logic [31:0] third_tag;
  logic first_used;
  logic second_used;
  logic third_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_seq_q <= '0;
      read_seq_q  <= '1;
      for (int entry = 0; entry < RingDepth; entry++) tag_q[entry] <= '1;
    end else begin
      if (slot_write_i) begin
        tag_q[write_ptr_q] <= write_seq_q;
        write_seq_q <= write_seq_q + 1;
      end
      if (rows_on_q || frame_load_i) read_seq_q <= read_seq_q + 32'(ptr_step);
    end
  end

  assign first_used = rows_on_q && (row_q != '0 || (pair && !advance_first));
  assign second_used = rows_on_q &&
      ((row_q != LastRow && end_first > InfoW'(PLM_W)) ||
       (pair && (advance_first || end_second > InfoW'(PLM_W))));
  assign third_used = rows_on_q && pair && advance_first && end_second > InfoW'(PLM_W);

  assign second_tag = tag_q[ring_add(read_ptr_q, 2'd1)];
  assign third_tag = tag_q[ring_add(read_ptr_q, 2'd2)];

  `PLM_ASSERT(FirstSlotPresent, clk_i, rst_ni, first_used |-> tag_q[read_ptr_q] == read_seq_q)
  `PLM_ASSERT(SecondSlotPresent, clk_i, rst_ni, second_used |-> second_tag == read_seq_q + 1)
  `PLM_ASSERT(ThirdSlotPresent, clk_i, rst_ni, third_used |-> third_tag == read_seq_q + 2)
`endif

endmodule
