// Component decoder root finder

`include "plm_assert.svh"

module plm_bch_roots
  import plm_pkg::*;
  import plm_gf_pkg::*;
  import plm_bch_pkg::*;
  import plm_bch_tables_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  plm_bch_locator_t locator_i,
    output plm_bch_lanes_t   lanes_o
);

  // Stage 5 registers
  plm_bch_mode_e mode5_q;
  logic lambda3_nonzero5_q;
  logic b3_zero5_q;
  logic quad_solvable5_q;
  logic s1_zero5_q;
  logic gn_zero5_q;
  logic hn_zero5_q;
  gf_t s1_5_q;
  gf_t s1_inverse5_q;
  gf_t d4_inverse5_q;
  gf_t n4_d4_5_q;
  gf_t s7_over_d4_5_q;
  gf_t cubic_index5_q;
  gf_t cubic_scale5_q;
  gf_t quad_root5_q;
  gf_t gn_inverse5_q;
  gf_t gn_inverse_three_halves5_q;
  gf_t hn_d4_q;
  gf_t hn_over_s1_square_q;
  gf_t cube_index_q;
  gf_t shift5_q;
  gf_t gn_over_d4_5_q;

  // Stage 6 registers
  plm_bch_mode_e mode6_q;
  logic lambda3_nonzero6_q;
  logic b3_zero6_q;
  logic quad_solvable6_q;
  logic s1_zero6_q;
  logic gn_zero6_q;
  logic hn_zero6_q;
  gf_t s1_6_q;
  gf_t s1_inverse6_q;
  gf_t s1_inverse_square6_q;
  gf_t d4_inverse6_q;
  gf_t s7_over_d4_6_q;
  gf_t cubic_scale6_q;
  gf_t quad_root6_q;
  gf_t shift6_q;
  gf_t gn_over_d4_6_q;
  gf_t affine_constant6_q;
  gf_t x_over_gn_q;
  gf_t table_index_q;
  gf_t cube_root_q;
  gf_t cube_root_inverse_root_q;
  logic cube_valid_q;

  // Stage 7 registers
  plm_bch_mode_e mode7_q;
  logic lambda3_nonzero7_q;
  logic shape_ok7_q;
  logic scale_root7_q;
  logic reciprocal7_q;
  gf_t quad_root7_q;
  gf_t offset7_q;
  gf_t scale7_q;
  gf_t affine_constant7_q;
  gf_t kernel_first_q;
  gf_t kernel_second_q;
  logic kernel_valid_q;
  gf_matrix_t solver_q;
  solvable_check_t solver_check_q;

  // Stage 8 registers
  logic reciprocal8_q;
  logic roots_ok8_q;
  logic [LANE_W-1:0] degree8_q;
  logic [LANES-1:0] used8_q;
  gf_t offset8_q;
  gf_t scale8_q;
  gf_t [LANES-1:0] lane8_q;

  // Stage 9 registers
  logic roots_ok9_q;
  logic [LANE_W-1:0] degree9_q;
  logic [LANES-1:0] used9_q;
  gf_t offset9_q;
  gf_t scale9_q;
  gf_t [LANES-1:0] lane9_q;

  plm_bch_lanes_t lanes_d;
  plm_bch_lanes_t lanes_q;

  gf_t x_select;
  gf_t quartic_index;
  gf_t table_index_d;
  gf_t affine_constant_d;
  gf_t scale_d;
  logic shape_ok_d;
  gf_t particular;
  logic particular_ok;
  gf_t [LANES-1:0] lane_d;
  logic [LANES-1:0] used_d;
  logic [LANE_W-1:0] degree_d;
  logic zero_lane;

  // Stage 5, inverses and the shift of the quartic
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      mode5_q <= locator_i.mode;
      lambda3_nonzero5_q <= locator_i.lambda3_nonzero;
      b3_zero5_q <= locator_i.b3_zero;
      quad_solvable5_q <= locator_i.quad_solvable;
      s1_zero5_q <= locator_i.s1 == '0;
      gn_zero5_q <= locator_i.gn == '0;
      hn_zero5_q <= locator_i.hn == '0;
      s1_5_q <= locator_i.s1;
      s1_inverse5_q <= locator_i.s1_inverse;
      d4_inverse5_q <= locator_i.d4_inverse;
      n4_d4_5_q <= locator_i.n4_d4;
      s7_over_d4_5_q <= locator_i.s7_over_d4;
      cubic_index5_q <= locator_i.cubic_index;
      cubic_scale5_q <= locator_i.cubic_scale;
      quad_root5_q <= locator_i.quad_root;
      gn_inverse5_q <= gf_lookup(INVERSE_TABLE, locator_i.gn);
      gn_inverse_three_halves5_q <= gf_lookup(INVERSE_THREE_HALVES_TABLE, locator_i.gn);
      hn_d4_q <= gf_mul(locator_i.hn, locator_i.d4);
      hn_over_s1_square_q <= gf_mul(locator_i.hn, gf_square(locator_i.s1_inverse));
      cube_index_q <= (locator_i.mode == PLM_BCH_THREE) ? locator_i.d3 : gf_mul(
          locator_i.hn, gf_square(locator_i.d4_inverse)
      );
      shift5_q <= gf_root(gf_mul(locator_i.n3_over_d4, locator_i.s1_inverse));
      gn_over_d4_5_q <= gf_mul(locator_i.gn, locator_i.d4_inverse);
    end
  end

  // Select the normalised table index
  always_comb begin
    x_select = s1_zero5_q ? n4_d4_5_q : hn_over_s1_square_q;
    quartic_index = gf_mul(gf_root(hn_d4_q), gn_inverse_three_halves5_q);

    // Index zero selects t^4 + t, used when the square term vanishes
    table_index_d = '0;
    if (mode5_q == PLM_BCH_FOUR && !gn_zero5_q) table_index_d = quartic_index;
    else if (mode5_q == PLM_BCH_THREE && !b3_zero5_q) table_index_d = cubic_index5_q;
  end

  // Stage 6, affine coefficients and cube roots
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      mode6_q <= mode5_q;
      lambda3_nonzero6_q <= lambda3_nonzero5_q;
      b3_zero6_q <= b3_zero5_q;
      quad_solvable6_q <= quad_solvable5_q;
      s1_zero6_q <= s1_zero5_q;
      gn_zero6_q <= gn_zero5_q;
      hn_zero6_q <= hn_zero5_q;
      s1_6_q <= s1_5_q;
      s1_inverse6_q <= s1_inverse5_q;
      s1_inverse_square6_q <= gf_square(s1_inverse5_q);
      d4_inverse6_q <= d4_inverse5_q;
      s7_over_d4_6_q <= s7_over_d4_5_q;
      cubic_scale6_q <= cubic_scale5_q;
      quad_root6_q <= quad_root5_q;
      shift6_q <= shift5_q;
      gn_over_d4_6_q <= gn_over_d4_5_q;
      affine_constant6_q <= gf_mul(x_select, gf_square(gn_inverse5_q));
      x_over_gn_q <= gf_mul(x_select, gn_inverse5_q);
      table_index_q <= table_index_d;
      cube_root_q <= gf_lookup(CUBE_ROOT_TABLE, cube_index_q);
      cube_root_inverse_root_q <= gf_lookup(CUBE_ROOT_INVERSE_ROOT_TABLE, cube_index_q);
      cube_valid_q <= flag_lookup(CUBE_VALID_TABLE, cube_index_q);
    end
  end

  // Select the affine constant, the scale and the early checks
  always_comb begin
    affine_constant_d = affine_constant6_q;
    if (gn_zero6_q) begin
      affine_constant_d = s1_zero6_q ? gf_mul(s7_over_d4_6_q, cube_root_inverse_root_q) :
          gf_mul(s1_inverse_square6_q, cube_root_q);
    end

    scale_d = s1_6_q;
    shape_ok_d = 1'b1;
    unique case (mode6_q)
      PLM_BCH_FOUR: begin
        if (!gn_zero6_q) scale_d = s1_zero6_q ? gn_over_d4_6_q : gf_mul(x_over_gn_q, d4_inverse6_q);
        else scale_d = s1_zero6_q ? cube_root_q : gf_mul(s1_inverse6_q, cube_root_q);
        shape_ok_d = !hn_zero6_q && (!gn_zero6_q || cube_valid_q);
      end
      PLM_BCH_THREE: begin
        scale_d = b3_zero6_q ? cube_root_q : cubic_scale6_q;
        shape_ok_d = !b3_zero6_q || cube_valid_q;
      end
      PLM_BCH_TWO: shape_ok_d = quad_solvable6_q;
      default: ;
    endcase
  end

  // Stage 7, kernel of the affine map and its particular solver
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      mode7_q <= mode6_q;
      lambda3_nonzero7_q <= lambda3_nonzero6_q;
      shape_ok7_q <= shape_ok_d;
      scale_root7_q <= mode6_q == PLM_BCH_FOUR && (!gn_zero6_q || s1_zero6_q);
      reciprocal7_q <= mode6_q == PLM_BCH_FOUR && !s1_zero6_q;
      quad_root7_q <= quad_root6_q;
      offset7_q <= (mode6_q == PLM_BCH_FOUR) ? shift6_q : (mode6_q == PLM_BCH_THREE) ? s1_6_q : '0;
      scale7_q <= scale_d;
      affine_constant7_q <= affine_constant_d;
      kernel_first_q <= gf_lookup(CUBIC_FIRST_TABLE, table_index_q);
      kernel_second_q <= gf_lookup(CUBIC_SECOND_TABLE, table_index_q);
      kernel_valid_q <= flag_lookup(CUBIC_VALID_TABLE, table_index_q);
      solver_q <= solver_lookup(AFFINE_SOLVER_TABLE, table_index_q);
      solver_check_q <= solver_check_lookup(AFFINE_CHECK_TABLE, table_index_q);
    end
  end

  // Form the candidate roots in each lane
  always_comb begin
    particular = gf_apply(solver_q, affine_constant7_q);
    particular_ok = !(^(solver_check_q[0] & affine_constant7_q))
        && !(^(solver_check_q[1] & affine_constant7_q));

    lane_d = '0;
    used_d = '0;
    degree_d = '0;
    unique case (mode7_q)
      PLM_BCH_FOUR: begin
        lane_d[0] = particular;
        lane_d[1] = particular ^ kernel_first_q;
        lane_d[2] = particular ^ kernel_second_q;
        lane_d[3] = particular ^ kernel_first_q ^ kernel_second_q;
        used_d = 4'b1111;
        degree_d = LANE_W'(4);
      end
      PLM_BCH_THREE: begin
        lane_d[0] = kernel_first_q;
        lane_d[1] = kernel_second_q;
        lane_d[2] = kernel_first_q ^ kernel_second_q;
        used_d = 4'b0111;
        degree_d = lambda3_nonzero7_q ? LANE_W'(3) : LANE_W'(2);
      end
      PLM_BCH_TWO: begin
        lane_d[0] = quad_root7_q;
        lane_d[1] = quad_root7_q ^ gf_t'(1);
        used_d = 4'b0011;
        degree_d = LANE_W'(2);
      end
      PLM_BCH_ONE: begin
        lane_d[0] = gf_t'(1);
        used_d = 4'b0001;
        degree_d = LANE_W'(1);
      end
      default: ;
    endcase
  end

  // Stage 8, candidate lanes
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      reciprocal8_q <= reciprocal7_q;
      roots_ok8_q <= shape_ok7_q
          && (!(mode7_q inside {PLM_BCH_THREE, PLM_BCH_FOUR}) || kernel_valid_q)
          && (mode7_q != PLM_BCH_FOUR || particular_ok);
      degree8_q <= degree_d;
      used8_q <= used_d;
      offset8_q <= offset7_q;
      scale8_q <= scale_root7_q ? gf_root(scale7_q) : scale7_q;
      lane8_q <= lane_d;
    end
  end

  // Stage 9, undo the reciprocal of the quartic
  always_comb begin
    zero_lane = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (used8_q[lane] && lane8_q[lane] == '0) zero_lane = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      roots_ok9_q <= roots_ok8_q && !(reciprocal8_q && zero_lane);
      degree9_q <= degree8_q;
      used9_q <= used8_q;
      offset9_q <= offset8_q;
      scale9_q <= scale8_q;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        lane9_q[lane] <= reciprocal8_q ? gf_lookup(INVERSE_TABLE, lane8_q[lane]) : lane8_q[lane];
      end
    end
  end

  // Stage 10, error locators
  always_comb begin
    lanes_d.degree = degree9_q;
    lanes_d.roots_ok = roots_ok9_q;
    lanes_d.used = used9_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lanes_d.locator[lane] = offset9_q ^ gf_mul(scale9_q, lane9_q[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) lanes_q <= lanes_d;
  end

  assign lanes_o = lanes_q;

  // Check lane bookkeeping
  `PLM_ASSERT(used_lanes_low, clk_i, rst_ni, ((used_d + 1) & used_d) == '0)
  `PLM_ASSERT(degree_fits_lanes, clk_i, rst_ni, degree_d <= $countones(used_d))
  `PLM_ASSERT(
      kernel_roots_distinct, clk_i, rst_ni,
      CUBIC_VALID_TABLE[table_index_q] |-> CUBIC_FIRST_TABLE[table_index_q] != '0 && CUBIC_SECOND_TABLE[table_index_q] != '0 && CUBIC_FIRST_TABLE[table_index_q] != CUBIC_SECOND_TABLE[table_index_q])

endmodule
