// Testbench support package

package plm_tb_pkg;

  // Clock half period in ps, the Verilator default time unit
  localparam int unsigned TB_HALF_PERIOD = 1110;

  // Trace record kinds, in the order they are written within one edge
  typedef enum int unsigned {
    TRACE_H = 0,
    TRACE_W = 1,
    TRACE_R = 2,
    TRACE_A = 3,
    TRACE_L = 4,
    TRACE_I = 5,
    TRACE_X = 6,
    TRACE_Q = 7,
    TRACE_S = 8,
    TRACE_P = 9,
    TRACE_K = 10
  } trace_kind_e;
  localparam int unsigned TRACE_KINDS = 11;

  typedef struct {
    trace_kind_e kind;
    string       text;
  } trace_entry_t;

  // Lines of the current edge, written out by plm_tb_trace_writer
  trace_entry_t trace_pending[$];

  function automatic void trace_put(trace_kind_e kind, string text);
    trace_entry_t entry;
    entry.kind = kind;
    entry.text = text;
    trace_pending.push_back(entry);
  endfunction

  // Use a seeded xorshift64* so stimulus is the same on every simulator
  function automatic longint unsigned random_seed(longint unsigned seed, longint unsigned salt);
    longint unsigned state;
    state = (seed + 64'h9E37_79B9_7F4A_7C15) * 64'hBF58_476D_1CE4_E5B9 ^ (salt * 64'h94D0_49BB_1331_11EB);
    if (state == 0) state = 64'h1;
    return state;
  endfunction

  function automatic logic [31:0] random32(ref longint unsigned state);
    longint unsigned product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  // Draw a value below the bound
  function automatic int unsigned random_below(ref longint unsigned state,
                                               input int unsigned bound);
    if (bound == 0) return 0;
    return random32(state) % bound;
  endfunction

  function automatic logic [plm_pkg::PLM_W-1:0] random_word(ref longint unsigned state);
    logic [plm_pkg::PLM_W-1:0] word;
    for (int i = 0; i < plm_pkg::PLM_W / 32; i++) begin
      word[32*i+:32] = random32(state);
    end
    return word;
  endfunction

  // Build a client word of alignment words, optionally rotated
  function automatic logic [plm_pkg::PLM_W-1:0] align_word(int unsigned rotation);
    logic [plm_pkg::PLM_W-1:0] word;
    word = {(plm_pkg::PLM_W / plm_pkg::PLM_AW_BITS) {plm_pkg::PLM_ALIGN_WORD}};
    if (rotation != 0) word = (word << rotation) | (word >> (plm_pkg::PLM_W - rotation));
    return word;
  endfunction

endpackage
