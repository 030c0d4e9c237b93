// Deframer overhead check

`include "plm_assert.svh"

module plm_dfr_overhead
  import plm_pkg::*;
  import plm_gf_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic      [   PLM_OH_BITS-1:0] overhead_i,
    input  plm_code_e                      code_i,
    output logic                           valid_o,
    output logic                           count_trusted_o,
    output logic      [PLM_SLOT_CNT_W-1:0] count_o,
    output logic                           code_differs_o
);

  plm_ff_t [PLM_FF_COPIES-1:0] copies;
  logic [PLM_FF_COPIES-1:0] crc_ok;
  logic any_ok;
  logic agree;
  plm_ff_t chosen;
  logic code_differs;
  logic [PLM_SLOT_CNT_W-1:0] slots;

  // Check every copy and compare the passing ones
  always_comb begin
    for (int copy = 0; copy < PLM_FF_COPIES; copy++) begin
      copies[copy] = overhead_i[PLM_AW_BITS+copy*PLM_FF_BITS+:PLM_FF_BITS];
      crc_ok[copy] = crc16_of_fields(copies[copy][PLM_CRC_DATA_BITS-1:0]) == copies[copy].crc;
    end

    any_ok = |crc_ok;
    chosen = '0;
    for (int copy = PLM_FF_COPIES - 1; copy >= 0; copy--) begin
      if (crc_ok[copy]) chosen = copies[copy];
    end

    agree = 1'b1;
    code_differs = 1'b0;
    for (int copy = 0; copy < PLM_FF_COPIES; copy++) begin
      if (crc_ok[copy] && copies[copy] != chosen) agree = 1'b0;
      if (crc_ok[copy] && copies[copy].code != code_i) code_differs = 1'b1;
    end

    slots = (code_i == PLM_CODE_T4) ? PLM_SLOT_CNT_W'(PLM_SLOTS_T4) : PLM_SLOT_CNT_W'(PLM_SLOTS_T3);
  end

  logic valid_q;
  logic trusted_q;
  logic [PLM_SLOT_CNT_W-1:0] count_q;
  logic differs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      trusted_q <= 1'b0;
      count_q   <= '0;
      differs_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        trusted_q <= any_ok && agree && (chosen.prev_words <= slots);
        count_q   <= chosen.prev_words;
        differs_q <= code_differs;
      end
    end
  end

  assign valid_o = valid_q;
  assign count_trusted_o = trusted_q;
  assign count_o = count_q;
  assign code_differs_o = differs_q;

  `PLM_ASSERT(TrustedCountFits, clk_i, rst_ni,
              valid_q && trusted_q |-> count_q <= PLM_SLOT_CNT_W'(PLM_SLOTS_T3))

endmodule
