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

  localparam int unsigned Copies = PLM_FF_COPIES;

  typedef logic [PLM_SLOT_CNT_W-1:0] count_t;

  // Check every copy and compare the copies in pairs
  plm_ff_t [Copies-1:0] copies;
  logic [Copies-1:0] crc_ok;
  logic [Copies-1:0][Copies-1:0] same;
  logic [Copies-1:0] fits;
  logic [Copies-1:0] differs;
  count_t slots;

  always_comb begin
    slots = (code_i == PLM_CODE_T4) ? count_t'(PLM_SLOTS_T4) : count_t'(PLM_SLOTS_T3);
    for (int copy = 0; copy < Copies; copy++) begin
      logic [PLM_CRC_W-1:0] remainder;
      copies[copy] = overhead_i[PLM_AW_BITS+copy*PLM_FF_BITS+:PLM_FF_BITS];
      for (int check_bit = 0; check_bit < PLM_CRC_W; check_bit++) begin
        remainder[check_bit] = ^(copies[copy][PLM_CRC_DATA_BITS-1:0] & PLM_CRC_MASKS[check_bit]);
      end
      crc_ok[copy]  = (remainder ^ PLM_CRC_OF_ZERO) == copies[copy].crc;
      fits[copy]    = copies[copy].prev_words <= slots;
      differs[copy] = copies[copy].code != code_i;
    end
    same = '1;
    for (int one = 0; one < Copies; one++) begin
      for (int other = one + 1; other < Copies; other++) begin
        same[one][other] = copies[one] == copies[other];
        same[other][one] = same[one][other];
      end
    end
  end

  logic check_valid_q;
  logic [Copies-1:0] crc_ok_q;
  logic [Copies-1:0][Copies-1:0] same_q;
  logic [Copies-1:0] fits_q;
  logic [Copies-1:0] differs_q;
  count_t [Copies-1:0] counts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_valid_q <= 1'b0;
    else check_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      crc_ok_q  <= crc_ok;
      same_q    <= same;
      fits_q    <= fits;
      differs_q <= differs;
      for (int copy = 0; copy < Copies; copy++) counts_q[copy] <= copies[copy].prev_words;
    end
  end

  // Take the first passing copy and require the other passing ones to match it
  logic [$clog2(Copies)-1:0] first;
  logic any_ok;
  logic agree;
  logic code_differs;

  always_comb begin
    first = '0;
    for (int copy = Copies - 1; copy >= 0; copy--) begin
      if (crc_ok_q[copy]) first = $clog2(Copies)'(copy);
    end
    any_ok = |crc_ok_q;
    code_differs = |(crc_ok_q & differs_q);

    agree = 1'b1;
    for (int copy = 0; copy < Copies; copy++) begin
      if (crc_ok_q[copy] && !same_q[first][copy]) agree = 1'b0;
    end
  end

  logic   valid_q;
  logic   trusted_q;
  count_t count_q;
  logic   code_differs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      trusted_q <= 1'b0;
      count_q <= '0;
      code_differs_q <= 1'b0;
    end else begin
      valid_q <= check_valid_q;
      if (check_valid_q) begin
        trusted_q <= any_ok && agree && fits_q[first];
        count_q <= any_ok ? counts_q[first] : '0;
        code_differs_q <= code_differs;
      end
    end
  end

  assign valid_o = valid_q;
  assign count_trusted_o = trusted_q;
  assign count_o = count_q;
  assign code_differs_o = code_differs_q;

  `PLM_ASSERT(TrustedCountFits, clk_i, rst_ni,
              valid_q && trusted_q |-> count_q <= count_t'(PLM_SLOTS_T3))

endmodule
