// Component decoder tables and types

package plm_bch_pkg;

  import plm_pkg::*;
  import plm_gf_pkg::*;

  localparam int unsigned GF_SIZE = 1 << PLM_M;
  localparam int unsigned GF_ORDER = GF_SIZE - 1;
  localparam int unsigned LANES = PLM_T_MAX;
  localparam int unsigned LANE_W = $clog2(LANES + 1);

  // Pipeline split, the three parts add up to PLM_DEC_LATENCY
  localparam int unsigned LOCATOR_STAGES = 4;
  localparam int unsigned ROOT_STAGES = 6;
  localparam int unsigned CHECK_STAGES = 2;

  // Exponents of the linear power maps, modulo 1023
  localparam int unsigned EXP_SQUARE = 2;
  localparam int unsigned EXP_FOURTH = 4;
  localparam int unsigned EXP_EIGHTH = 8;
  localparam int unsigned EXP_ROOT = (GF_ORDER + 1) / 2;

  // Column k holds the image of alpha^k
  typedef gf_t [PLM_M-1:0] gf_matrix_t;
  typedef logic [1:0][PLM_M-1:0] solvable_check_t;

  // Tables indexed by a field element
  typedef gf_t [GF_SIZE-1:0] gf_table_t;
  typedef logic [GF_SIZE-1:0] gf_flags_t;
  typedef logic [GF_SIZE-1:0][PLM_POS_W-1:0] position_table_t;
  typedef gf_matrix_t [GF_SIZE-1:0] matrix_table_t;
  typedef solvable_check_t [GF_SIZE-1:0] check_table_t;

  // Look tables up through a multiplexer tree on the index bits in synthesis
  // Yosys turns a constant table indexed by a signal into a read-only memory, packed or not,
  // which the flow's memory check refuses. Simulation indexes the table directly, which runs
  // many times faster.
`ifdef SYNTHESIS
  `define PLM_BCH_PICK \
    for (int unsigned bit_index = 0; bit_index < PLM_M; bit_index++) begin \
      for (int unsigned entry = 0; entry < (GF_SIZE >> (bit_index + 1)); entry++) begin \
        entries[entry] = index[bit_index] ? entries[2*entry+1] : entries[2*entry]; \
      end \
    end \
    return entries[0];
`else
  `define PLM_BCH_PICK return entries[index];
`endif

  function automatic gf_t gf_lookup(gf_table_t entries, gf_t index);
    `PLM_BCH_PICK
  endfunction

  function automatic logic flag_lookup(gf_flags_t entries, gf_t index);
    `PLM_BCH_PICK
  endfunction

  function automatic logic [PLM_POS_W-1:0] position_lookup(position_table_t entries, gf_t index);
    `PLM_BCH_PICK
  endfunction

  function automatic gf_matrix_t solver_lookup(matrix_table_t entries, gf_t index);
    `PLM_BCH_PICK
  endfunction

  function automatic solvable_check_t solver_check_lookup(check_table_t entries, gf_t index);
    `PLM_BCH_PICK
  endfunction

  `undef PLM_BCH_PICK

  // Locator shapes
  typedef enum logic [2:0] {
    PLM_BCH_NONE  = 3'd0,
    PLM_BCH_ONE   = 3'd1,
    PLM_BCH_TWO   = 3'd2,
    PLM_BCH_THREE = 3'd3,
    PLM_BCH_FOUR  = 3'd4
  } plm_bch_mode_e;

  // Locator results handed to the root finder
  typedef struct packed {
    plm_bch_mode_e mode;
    logic          lambda3_nonzero;
    logic          b3_zero;
    logic          quad_solvable;
    gf_t           s1;
    gf_t           s1_inverse;
    gf_t           d3;
    gf_t           d4;
    gf_t           d4_inverse;
    gf_t           gn;
    gf_t           hn;
    gf_t           n3_over_d4;
    gf_t           n4_d4;
    gf_t           s7_over_d4;
    gf_t           cubic_index;
    gf_t           cubic_scale;
    gf_t           quad_root;
  } plm_bch_locator_t;

  // Candidate error locators handed to the check
  typedef struct packed {
    logic [LANE_W-1:0]           degree;
    logic                        roots_ok;
    logic [LANES-1:0]            used;
    logic [LANES-1:0][PLM_M-1:0] locator;
  } plm_bch_lanes_t;

  // Apply a GF(2)-linear map
  function automatic gf_t gf_apply(gf_matrix_t matrix, gf_t value);
    gf_t result;
    result = '0;
    for (int unsigned column = 0; column < PLM_M; column++) begin
      if (value[column]) result = result ^ matrix[column];
    end
    return result;
  endfunction

  // Build the matrix of x^(2^k), a linear map
  function automatic gf_matrix_t gf_frobenius_matrix(int unsigned exponent);
    gf_matrix_t matrix;
    for (int unsigned column = 0; column < PLM_M; column++) begin
      matrix[column] = gf_alpha_pow(column * exponent);
    end
    return matrix;
  endfunction

  localparam gf_matrix_t SQUARE_MATRIX = gf_frobenius_matrix(EXP_SQUARE);
  localparam gf_matrix_t FOURTH_MATRIX = gf_frobenius_matrix(EXP_FOURTH);
  localparam gf_matrix_t EIGHTH_MATRIX = gf_frobenius_matrix(EXP_EIGHTH);
  localparam gf_matrix_t ROOT_MATRIX = gf_frobenius_matrix(EXP_ROOT);

  function automatic gf_t gf_square(gf_t value);
    return gf_apply(SQUARE_MATRIX, value);
  endfunction

  function automatic gf_t gf_fourth(gf_t value);
    return gf_apply(FOURTH_MATRIX, value);
  endfunction

  function automatic gf_t gf_eighth(gf_t value);
    return gf_apply(EIGHTH_MATRIX, value);
  endfunction

  function automatic gf_t gf_root(gf_t value);
    return gf_apply(ROOT_MATRIX, value);
  endfunction

  // Absolute trace of a constant
  function automatic logic gf_trace_of(gf_t value);
    gf_t sum;
    gf_t power;
    sum   = '0;
    power = value;
    for (int unsigned step = 0; step < PLM_M; step++) begin
      sum   = sum ^ power;
      power = gf_mul(power, power);
    end
    return sum[0];
  endfunction

  function automatic gf_t gf_trace_mask();
    gf_t mask;
    for (int unsigned column = 0; column < PLM_M; column++) begin
      mask[column] = gf_trace_of(gf_alpha_pow(column));
    end
    return mask;
  endfunction

  localparam gf_t TRACE_MASK = gf_trace_mask();

  function automatic logic gf_trace(gf_t value);
    return ^(value & TRACE_MASK);
  endfunction

endpackage
