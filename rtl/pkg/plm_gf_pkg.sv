// GF(2^10) and BCH constant functions

package plm_gf_pkg;

  import plm_pkg::*;

  typedef logic [PLM_M-1:0] gf_t;

  // Multiply by alpha once
  function automatic gf_t gf_times_alpha(gf_t value);
    logic carry;
    carry = value[PLM_M-1];
    gf_times_alpha = {value[PLM_M-2:0], 1'b0};
    if (carry) gf_times_alpha = gf_times_alpha ^ PLM_GF_POLY[PLM_M-1:0];
  endfunction

  // Multiply two field elements
  function automatic gf_t gf_mul(gf_t lhs, gf_t rhs);
    gf_t acc;
    gf_t shifted;
    acc = '0;
    shifted = lhs;
    for (int bit_index = 0; bit_index < PLM_M; bit_index++) begin
      if (rhs[bit_index]) acc = acc ^ shifted;
      shifted = gf_times_alpha(shifted);
    end
    return acc;
  endfunction

  // Raise alpha to a non-negative power
  function automatic gf_t gf_alpha_pow(int unsigned exponent);
    gf_t result;
    gf_t base;
    int unsigned remaining;
    result = gf_t'(1);
    base = gf_t'(2);
    remaining = exponent % ((1 << PLM_M) - 1);
    while (remaining != 0) begin
      if (remaining[0]) result = gf_mul(result, base);
      base = gf_mul(base, base);
      remaining = remaining >> 1;
    end
    return result;
  endfunction

  // Syndromes S1, S3, S5, S7 of a single one at the given degree
  function automatic plm_syn_t syn_of_degree(int unsigned degree);
    plm_syn_t syn;
    syn.s1 = gf_alpha_pow(degree);
    syn.s3 = gf_alpha_pow(3 * degree);
    syn.s5 = gf_alpha_pow(5 * degree);
    syn.s7 = gf_alpha_pow(7 * degree);
    return syn;
  endfunction

  // Remainder of x^degree modulo the t=4 generator
  function automatic logic [PLM_PAR_T4-1:0] xpow_mod_g4(int unsigned degree);
    logic [PLM_PAR_T4-1:0] rem;
    logic carry;
    rem = '0;
    rem[0] = 1'b1;
    for (int unsigned step = 0; step < degree; step++) begin
      carry = rem[PLM_PAR_T4-1];
      rem   = {rem[PLM_PAR_T4-2:0], 1'b0};
      if (carry) rem = rem ^ PLM_GEN_T4[PLM_PAR_T4-1:0];
    end
    return rem;
  endfunction

  // Remainder of x^degree modulo the t=3 generator
  function automatic logic [PLM_PAR_T3-1:0] xpow_mod_g3(int unsigned degree);
    logic [PLM_PAR_T3-1:0] rem;
    logic carry;
    rem = '0;
    rem[0] = 1'b1;
    for (int unsigned step = 0; step < degree; step++) begin
      carry = rem[PLM_PAR_T3-1];
      rem   = {rem[PLM_PAR_T3-2:0], 1'b0};
      if (carry) rem = rem ^ PLM_GEN_T3[PLM_PAR_T3-1:0];
    end
    return rem;
  endfunction

  // Step a CRC-16 register by one message bit
  function automatic logic [15:0] crc16_step(logic [15:0] crc, logic data_bit);
    logic feedback;
    feedback   = crc[15] ^ data_bit;
    crc16_step = {crc[14:0], 1'b0};
    if (feedback) crc16_step = crc16_step ^ PLM_CRC_POLY;
  endfunction

  // CRC-16 of the first 48 bits of a frame-field copy, bit 0 first
  function automatic logic [15:0] crc16_of_fields(logic [PLM_CRC_DATA_BITS-1:0] fields);
    logic [15:0] crc;
    crc = PLM_CRC_INIT;
    for (int bit_index = 0; bit_index < PLM_CRC_DATA_BITS; bit_index++) begin
      crc = crc16_step(crc, fields[bit_index]);
    end
    return crc;
  endfunction

  // CRC-16 of the frame fields as one XOR mask per check bit
  localparam int unsigned PLM_CRC_W = 16;

  typedef logic [PLM_CRC_W-1:0][PLM_CRC_DATA_BITS-1:0] plm_crc_masks_t;

  function automatic plm_crc_masks_t crc16_masks();
    plm_crc_masks_t masks;
    logic [PLM_CRC_W-1:0] column;
    for (int unsigned field_bit = 0; field_bit < PLM_CRC_DATA_BITS; field_bit++) begin
      column = crc16_of_fields(PLM_CRC_DATA_BITS'(1) << field_bit) ^ crc16_of_fields('0);
      for (int unsigned check_bit = 0; check_bit < PLM_CRC_W; check_bit++) begin
        masks[check_bit][field_bit] = column[check_bit];
      end
    end
    return masks;
  endfunction

  localparam plm_crc_masks_t PLM_CRC_MASKS = crc16_masks();
  localparam logic [PLM_CRC_W-1:0] PLM_CRC_OF_ZERO = crc16_of_fields('0);

endpackage
