// BCH component decoder

`include "plm_assert.svh"

module plm_bch_dec
  import plm_pkg::*;
  import plm_bch_pkg::*;
#(
    parameter int unsigned TAG_W = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  logic                        valid_i,
    input  plm_code_e                   code_i,
    input  plm_syn_t                    syn_i,
    input  logic            [TAG_W-1:0] tag_i,
    output logic                        valid_o,
    output plm_code_e                   code_o,
    output logic            [TAG_W-1:0] tag_o,
    output plm_dec_result_t             result_o
);

  localparam int unsigned SYN_STAGES = LOCATOR_STAGES + ROOT_STAGES;

  logic [PLM_DEC_LATENCY-1:0] valid_q;
  plm_code_e [PLM_DEC_LATENCY-1:0] code_q;
  logic [PLM_DEC_LATENCY-1:0][TAG_W-1:0] tag_q;
  plm_syn_t [SYN_STAGES-1:0] syn_q;

  plm_bch_locator_t locator;
  plm_bch_lanes_t lanes;

  // Shift the valid flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (enable_i) begin
      valid_q <= {valid_q[PLM_DEC_LATENCY-2:0], valid_i};
    end
  end

  // Carry code, tag and syndromes alongside
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      code_q <= {code_q[PLM_DEC_LATENCY-2:0], code_i};
      tag_q  <= {tag_q[PLM_DEC_LATENCY-2:0], tag_i};
      syn_q  <= {syn_q[SYN_STAGES-2:0], syn_i};
    end
  end

  plm_bch_locator u_locator (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (enable_i),
      .code_i   (code_i),
      .syn_i    (syn_i),
      .locator_o(locator)
  );

  plm_bch_roots u_roots (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (enable_i),
      .locator_i(locator),
      .lanes_o  (lanes)
  );

  plm_bch_check u_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(enable_i),
      .code_i  (code_q[SYN_STAGES-1]),
      .syn_i   (syn_q[SYN_STAGES-1]),
      .lanes_i (lanes),
      .result_o(result_o)
  );

  assign valid_o = valid_q[PLM_DEC_LATENCY-1];
  assign code_o  = code_q[PLM_DEC_LATENCY-1];
  assign tag_o   = tag_q[PLM_DEC_LATENCY-1];

  // Check the freeze and the result encoding
  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_ASSERT(freeze_holds_valid, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1) && $past
                                                 (!enable_i) |-> $stable(valid_o))
  `PLM_ASSERT(freeze_holds_result, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1) && $past
                                                  (!enable_i) |-> $stable(result_o) && $stable
                                                  (tag_o))
  `PLM_ASSERT(status_legal, clk_i, rst_ni,
              valid_o |-> result_o.status inside {PLM_DEC_CLEAN, PLM_DEC_CORRECTED, PLM_DEC_FAILED})
  `PLM_ASSERT(
      empty_unless_corrected, clk_i, rst_ni,
      valid_o && result_o.status != PLM_DEC_CORRECTED |-> result_o.count == '0 && result_o.pos_valid == '0)
  `PLM_ASSERT_INIT(latency_split, SYN_STAGES + CHECK_STAGES == PLM_DEC_LATENCY)

endmodule
