// Deframer row buffer and word packer

`include "plm_assert.svh"

module plm_dfr_pack
  import plm_pkg::*;
#(
    parameter int unsigned META_W = 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic      [          1:0] push_i,
    input  logic      [    PLM_N-1:0] first_row_i,
    input  logic      [    PLM_N-1:0] second_row_i,
    input  logic                      emit_i,
    input  logic      [          1:0] depth_i,
    input  logic      [PLM_ROW_W-1:0] offset_i,
    input  plm_code_e                 code_i,
    input  logic                      zero_i,
    input  logic      [   META_W-1:0] meta_i,
    output logic                      valid_o,
    output logic      [    PLM_W-1:0] data_o,
    output logic      [   META_W-1:0] meta_o
);

  localparam int unsigned Rows = 4;
  localparam int unsigned SpanRows = 3;
  localparam int unsigned JoinBits = SpanRows * PLM_INFO_T3;
  localparam int unsigned FineW = 5;
  localparam int unsigned FineSpan = 1 << FineW;
  localparam int unsigned CoarseBits = PLM_W + FineSpan - 1;
  localparam int unsigned CoarseSteps = (PLM_INFO_T3 + FineSpan - 1) / FineSpan;

  typedef logic [PLM_N-1:0] row_t;

  // Keep the newest rows, index 0 is the newest
  row_t rows_q[Rows];

  always_ff @(posedge clk_i) begin
    if (push_i == 2'd1) begin
      rows_q[0] <= first_row_i;
      for (int row = 1; row < Rows; row++) rows_q[row] <= rows_q[row-1];
    end else if (push_i == 2'd2) begin
      rows_q[0] <= second_row_i;
      rows_q[1] <= first_row_i;
      for (int row = 2; row < Rows; row++) rows_q[row] <= rows_q[row-2];
    end
  end

  // Join the information bits of the three rows a word can touch
  row_t span[SpanRows];
  logic [JoinBits-1:0] joined;

  always_comb begin
    span[0] = rows_q[depth_i];
    span[1] = rows_q[depth_i-1'b1];
    span[2] = (depth_i >= 2'd2) ? rows_q[depth_i-2'd2] : '0;
    joined  = '0;
    for (int row = 0; row < SpanRows; row++) begin
      if (code_i == PLM_CODE_T4) begin
        joined[row*PLM_INFO_T4+:PLM_INFO_T4] = span[row][PLM_INFO_T4-1:0];
      end else begin
        joined[row*PLM_INFO_T3+:PLM_INFO_T3] = span[row][PLM_INFO_T3-1:0];
      end
    end
  end

  logic join_valid_q;
  logic join_zero_q;
  logic [PLM_ROW_W-1:0] join_offset_q;
  logic [META_W-1:0] join_meta_q;
  logic [JoinBits-1:0] joined_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) join_valid_q <= 1'b0;
    else join_valid_q <= emit_i;
  end

  always_ff @(posedge clk_i) begin
    if (emit_i) begin
      joined_q <= joined;
      join_zero_q <= zero_i;
      join_offset_q <= offset_i;
      join_meta_q <= meta_i;
    end
  end

  // Shift by whole 32-bit steps
  logic coarse_valid_q;
  logic coarse_zero_q;
  logic [FineW-1:0] coarse_fine_q;
  logic [META_W-1:0] coarse_meta_q;
  logic [CoarseBits-1:0] coarse_q;
  logic [CoarseBits-1:0] coarse;

  always_comb begin
    coarse = '0;
    for (int step = 0; step < CoarseSteps; step++) begin
      if (join_offset_q[PLM_ROW_W-1:FineW] == (PLM_ROW_W - FineW)'(step)) begin
        coarse = joined_q[step*FineSpan+:CoarseBits];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) coarse_valid_q <= 1'b0;
    else coarse_valid_q <= join_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (join_valid_q) begin
      coarse_q <= coarse;
      coarse_zero_q <= join_zero_q;
      coarse_fine_q <= join_offset_q[FineW-1:0];
      coarse_meta_q <= join_meta_q;
    end
  end

  // Shift by the remaining bits
  logic out_valid_q;
  logic [PLM_W-1:0] out_data_q;
  logic [META_W-1:0] out_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= 1'b0;
    else out_valid_q <= coarse_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (coarse_valid_q) begin
      out_data_q <= coarse_zero_q ? '0 : coarse_q[$clog2(CoarseBits)'(coarse_fine_q)+:PLM_W];
      out_meta_q <= coarse_meta_q;
    end
  end

  assign valid_o = out_valid_q;
  assign data_o  = out_data_q;
  assign meta_o  = out_meta_q;

  `PLM_ASSERT(DepthInBuffer, clk_i, rst_ni, emit_i && !zero_i |-> depth_i != '0)
  `PLM_ASSERT(
      OffsetInRow, clk_i, rst_ni,
      emit_i && !zero_i |-> offset_i < PLM_ROW_W'((code_i == PLM_CODE_T4) ? PLM_INFO_T4 : PLM_INFO_T3))
  `PLM_ASSERT(PushOneOrTwo, clk_i, rst_ni, push_i != 2'd3)
  `PLM_ASSERT_INIT(CoarseFitsJoin, (CoarseSteps - 1) * FineSpan + CoarseBits <= JoinBits)

endmodule
