// Component decoder result check

`include "plm_assert.svh"

module plm_bch_check
  import plm_pkg::*;
  import plm_gf_pkg::*;
  import plm_bch_pkg::*;
  import plm_bch_tables_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            enable_i,
    input  plm_code_e       code_i,
    input  plm_syn_t        syn_i,
    input  plm_bch_lanes_t  lanes_i,
    output plm_dec_result_t result_o
);

  // Stage 11 registers
  plm_syn_t syn_q;
  logic [LANE_W-1:0] degree_q;
  logic roots_ok_q;
  logic [LANES-1:0] keep_q;
  logic [LANES-1:0] in_range_q;
  logic [LANES-1:0][PLM_POS_W-1:0] position_q;
  plm_syn_t [LANES-1:0] power_q;

  plm_syn_t recomputed;
  logic [LANE_W-1:0] kept;
  logic [$clog2(LANES)-1:0] rank;
  logic duplicate;
  logic out_of_range;
  logic clean;
  logic corrected;
  plm_dec_result_t result_d;
  plm_dec_result_t result_q;

  // Stage 11, positions and odd powers of every locator
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      syn_q <= syn_i;

      // Ignore S7 for T3, including the zero test
      if (code_i == PLM_CODE_T3) syn_q.s7 <= '0;

      degree_q   <= lanes_i.degree;
      roots_ok_q <= lanes_i.roots_ok;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        keep_q[lane] <= lanes_i.used[lane] && lanes_i.locator[lane] != '0;
        in_range_q[lane] <= flag_lookup(IN_RANGE_TABLE, lanes_i.locator[lane]);
        position_q[lane] <= position_lookup(POSITION_TABLE, lanes_i.locator[lane]);
        power_q[lane].s1 <= lanes_i.locator[lane];
        power_q[lane].s3 <= gf_mul(lanes_i.locator[lane], gf_square(lanes_i.locator[lane]));
        power_q[lane].s5 <= gf_mul(lanes_i.locator[lane], gf_fourth(lanes_i.locator[lane]));
        power_q[lane].s7 <= (code_i == PLM_CODE_T3) ? '0 : gf_lookup(
            SEVENTH_TABLE, lanes_i.locator[lane]
        );
      end
    end
  end

  // Compare the syndromes of the kept locators with the input
  always_comb begin
    recomputed = '0;
    kept = '0;
    duplicate = 1'b0;
    out_of_range = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (keep_q[lane]) begin
        recomputed = recomputed ^ power_q[lane];
        kept = kept + LANE_W'(1);
        if (!in_range_q[lane]) out_of_range = 1'b1;
      end
      for (int unsigned other = lane + 1; other < LANES; other++) begin
        if (keep_q[lane] && keep_q[other] && power_q[lane].s1 == power_q[other].s1)
          duplicate = 1'b1;
      end
    end

    clean = syn_q == '0;
    corrected = !clean && roots_ok_q && kept == degree_q && !duplicate && !out_of_range
        && recomputed == syn_q;
  end

  // Pack the kept positions into the lowest lanes
  always_comb begin
    result_d = '0;
    rank = '0;
    if (clean) begin
      result_d.status = PLM_DEC_CLEAN;
    end else if (!corrected) begin
      result_d.status = PLM_DEC_FAILED;
    end else begin
      result_d.status = PLM_DEC_CORRECTED;
      result_d.count  = 3'(kept);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (keep_q[lane]) begin
          result_d.pos_valid[rank] = 1'b1;
          result_d.pos[rank] = position_q[lane];
          rank = rank + 1'b1;
        end
      end
    end
  end

  // Stage 12, result
  always_ff @(posedge clk_i) begin
    if (enable_i) result_q <= result_d;
  end

  assign result_o = result_q;

  // Check result encoding
  `PLM_ASSERT(corrected_count, clk_i, rst_ni,
              result_d.status == PLM_DEC_CORRECTED |-> result_d.count inside {[1 : PLM_T_MAX]})
  `PLM_ASSERT(corrected_in_range, clk_i, rst_ni,
              result_d.status == PLM_DEC_CORRECTED |-> result_d.pos[0] < PLM_POS_W'(PLM_CW_LEN))
  `PLM_ASSERT(mask_matches_count, clk_i, rst_ni,
              result_d.pos_valid == PLM_T_MAX'((1 << result_d.count) - 1))

endmodule
