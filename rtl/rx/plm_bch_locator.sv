// Component decoder error locator

`include "plm_assert.svh"

module plm_bch_locator
  import plm_pkg::*;
  import plm_gf_pkg::*;
  import plm_bch_pkg::*;
  import plm_bch_tables_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  plm_code_e        code_i,
    input  plm_syn_t         syn_i,
    output plm_bch_locator_t locator_o
);

  // Stage 1 registers
  plm_code_e code1_q;
  gf_t s1_1_q;
  gf_t s3_1_q;
  gf_t s7_1_q;
  gf_t s1_inverse_1_q;
  gf_t s1_inverse_cube_q;
  gf_t d3_1_q;
  gf_t b3_1_q;
  gf_t b4_q;
  gf_t n23_q;
  gf_t s1_s3_q;
  gf_t s1_s5_q;
  gf_t s1_s7_q;
  gf_t s3_s5_q;
  gf_t s1p4_s3_q;
  gf_t s1p2_s5_q;

  // Stage 2 registers
  plm_code_e code2_q;
  gf_t s1_2_q;
  gf_t s7_2_q;
  gf_t s1_inverse_2_q;
  gf_t d3_2_q;
  gf_t b3_2_q;
  gf_t d4_2_q;
  gf_t n2_2_q;
  gf_t n3_2_q;
  gf_t n4_2_q;
  gf_t lambda3_q;
  gf_t quad_index_q;
  gf_t d3_five_halves_q;
  gf_t d3_inverse_root_q;
  gf_t b3_inverse_three_halves_q;

  // Stage 3 registers
  plm_bch_mode_e mode3_q;
  logic lambda3_nonzero3_q;
  logic b3_zero3_q;
  logic quad_solvable3_q;
  gf_t s1_3_q;
  gf_t s7_3_q;
  gf_t s1_inverse_3_q;
  gf_t d3_3_q;
  gf_t d4_3_q;
  gf_t d4_inverse3_q;
  gf_t n2_3_q;
  gf_t n3_3_q;
  gf_t n4_3_q;
  gf_t s1_n3_q;
  gf_t s1_n2_q;
  gf_t s1p2_d4_q;
  gf_t n4_d4_3_q;
  gf_t cubic_index3_q;
  gf_t cubic_scale3_q;
  gf_t quad_root3_q;

  plm_bch_locator_t locator_d;
  plm_bch_locator_t locator_q;

  plm_bch_mode_e mode_d;

  // Stage 1, products of the syndromes
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      code1_q <= code_i;
      s1_1_q <= syn_i.s1;
      s3_1_q <= syn_i.s3;
      s7_1_q <= syn_i.s7;
      s1_inverse_1_q <= gf_lookup(INVERSE_TABLE, syn_i.s1);
      s1_inverse_cube_q <= gf_lookup(INVERSE_CUBE_TABLE, syn_i.s1);
      d3_1_q <= gf_mul(syn_i.s1, gf_square(syn_i.s1)) ^ syn_i.s3;
      b3_1_q <= gf_mul(syn_i.s1, gf_fourth(syn_i.s1)) ^ syn_i.s5;
      b4_q <= gf_mul(syn_i.s1, gf_square(syn_i.s3)) ^ syn_i.s7;
      n23_q <= gf_mul(gf_square(syn_i.s1), syn_i.s3) ^ syn_i.s5;
      s1_s3_q <= gf_mul(syn_i.s1, syn_i.s3);
      s1_s5_q <= gf_mul(syn_i.s1, syn_i.s5);
      s1_s7_q <= gf_mul(syn_i.s1, syn_i.s7);
      s3_s5_q <= gf_mul(syn_i.s3, syn_i.s5);
      s1p4_s3_q <= gf_mul(gf_fourth(syn_i.s1), syn_i.s3);
      s1p2_s5_q <= gf_mul(gf_square(syn_i.s1), syn_i.s5);
    end
  end

  // Stage 2, Peterson determinant and numerators
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      code2_q <= code1_q;
      s1_2_q <= s1_1_q;
      s7_2_q <= s7_1_q;
      s1_inverse_2_q <= s1_inverse_1_q;
      d3_2_q <= d3_1_q;
      b3_2_q <= b3_1_q;
      d4_2_q <= gf_mul(s3_1_q, d3_1_q) ^ gf_mul(s1_1_q, b3_1_q);
      n2_2_q <= gf_eighth(s1_1_q) ^ gf_mul(gf_fourth(s1_1_q), s1_s3_q) ^ s3_s5_q ^ s1_s7_q;
      n3_2_q <= gf_mul(
          s1_s3_q, b3_1_q
      ) ^ gf_mul(
          gf_square(s1_1_q), b4_q
      ) ^ gf_mul(
          d3_1_q, gf_square(s3_1_q)
      ) ^ gf_mul(
          d3_1_q, s1_s5_q
      );
      n4_2_q <= gf_mul(d3_1_q, b4_q ^ s1p4_s3_q ^ s1p2_s5_q) ^ gf_square(b3_1_q);
      lambda3_q <= gf_square(d3_1_q) ^ gf_mul(s1_1_q, n23_q);
      quad_index_q <= gf_mul(d3_1_q, s1_inverse_cube_q);
      d3_five_halves_q <= gf_lookup(FIVE_HALVES_TABLE, d3_1_q);
      d3_inverse_root_q <= gf_lookup(INVERSE_ROOT_TABLE, d3_1_q);
      b3_inverse_three_halves_q <= gf_lookup(INVERSE_THREE_HALVES_TABLE, b3_1_q);
    end
  end

  // Pick the locator shape from the determinants
  always_comb begin
    mode_d = PLM_BCH_NONE;
    if (code2_q == PLM_CODE_T3) begin
      if (d3_2_q != '0) mode_d = PLM_BCH_THREE;
      else if (s1_2_q != '0) mode_d = PLM_BCH_ONE;
    end else if (d4_2_q != '0) begin
      if (n4_2_q != '0) mode_d = PLM_BCH_FOUR;
      else if (d3_2_q != '0) mode_d = PLM_BCH_THREE;
    end else if (s1_2_q != '0) begin
      mode_d = (d3_2_q != '0) ? PLM_BCH_TWO : PLM_BCH_ONE;
    end
  end

  // Stage 3, shape, normalised cubic and quadratic
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      mode3_q <= mode_d;
      lambda3_nonzero3_q <= lambda3_q != '0;
      b3_zero3_q <= b3_2_q == '0;
      quad_solvable3_q <= !gf_trace(quad_index_q);
      s1_3_q <= s1_2_q;
      s7_3_q <= s7_2_q;
      s1_inverse_3_q <= s1_inverse_2_q;
      d3_3_q <= d3_2_q;
      d4_3_q <= d4_2_q;
      d4_inverse3_q <= gf_lookup(INVERSE_TABLE, d4_2_q);
      n2_3_q <= n2_2_q;
      n3_3_q <= n3_2_q;
      n4_3_q <= n4_2_q;
      s1_n3_q <= gf_mul(s1_2_q, n3_2_q);
      s1_n2_q <= gf_mul(s1_2_q, n2_2_q);
      s1p2_d4_q <= gf_mul(gf_square(s1_2_q), d4_2_q);
      n4_d4_3_q <= gf_mul(n4_2_q, d4_2_q);
      cubic_index3_q <= gf_mul(d3_five_halves_q, b3_inverse_three_halves_q);
      cubic_scale3_q <= gf_mul(gf_root(b3_2_q), d3_inverse_root_q);
      quad_root3_q <= gf_apply(HALF_SOLVER, quad_index_q);
    end
  end

  // Stage 4, coefficients of the affine form of the quartic
  always_comb begin
    locator_d.mode = mode3_q;
    locator_d.lambda3_nonzero = lambda3_nonzero3_q;
    locator_d.b3_zero = b3_zero3_q;
    locator_d.quad_solvable = quad_solvable3_q;
    locator_d.s1 = s1_3_q;
    locator_d.s1_inverse = s1_inverse_3_q;
    locator_d.d3 = d3_3_q;
    locator_d.d4 = d4_3_q;
    locator_d.d4_inverse = d4_inverse3_q;
    locator_d.gn = gf_root(gf_mul(s1_n3_q, d4_3_q)) ^ n2_3_q;
    locator_d.hn = gf_square(n3_3_q) ^ gf_mul(s1_n2_q, n3_3_q) ^ gf_mul(s1p2_d4_q, n4_3_q);
    locator_d.n3_over_d4 = gf_mul(n3_3_q, d4_inverse3_q);
    locator_d.n4_d4 = n4_d4_3_q;
    locator_d.s7_over_d4 = gf_mul(s7_3_q, d4_inverse3_q);
    locator_d.cubic_index = cubic_index3_q;
    locator_d.cubic_scale = cubic_scale3_q;
    locator_d.quad_root = quad_root3_q;
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) locator_q <= locator_d;
  end

  assign locator_o = locator_q;

  // Check shape invariants
  `PLM_ASSERT(four_needs_t4, clk_i, rst_ni,
              mode_d == PLM_BCH_FOUR |-> code2_q == PLM_CODE_T4 && d4_2_q != '0)
  `PLM_ASSERT(two_needs_s1, clk_i, rst_ni,
              mode_d == PLM_BCH_TWO |-> code2_q == PLM_CODE_T4 && s1_2_q != '0)
  `PLM_ASSERT(three_needs_d3, clk_i, rst_ni, mode_d == PLM_BCH_THREE |-> d3_2_q != '0)
  `PLM_ASSERT_INIT(stages_add_up, LOCATOR_STAGES + ROOT_STAGES + CHECK_STAGES == PLM_DEC_LATENCY)

endmodule
