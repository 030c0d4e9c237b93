// Reset gate cell

`include "plm_assert.svh"

// Keep this module whole in synthesis, because timing and test find the reset tree by its
// instance names.
(* keep_hierarchy *)
module plm_rst_gate (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic hold_i,
    output logic rst_no
);

  // Hold the local reset while either source asks for it
  assign rst_no = rst_ni && !hold_i;

  // Check the hold request
  `PLM_ASSERT(HoldKnown, clk_i, rst_ni, !$isunknown(hold_i))

endmodule
