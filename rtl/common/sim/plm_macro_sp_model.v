// Strict single-port macro model

`timescale 1ns / 1ps

module plm_macro_sp_model #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg ce_q;
  reg we_q;
  reg [ADDR_W-1:0] addr_q;
  reg [WIDTH-1:0] wd_q;
  integer writes = 0;
  integer reads = 0;
  integer unknown_controls = 0;
  integer index;

`ifdef VERILATOR
  always @* begin
    ce_q   = ce_in;
    we_q   = we_in;
    addr_q = addr_in;
    wd_q   = wd_in;
  end
`else
  // Sample the pins while the clock is low
  // In a zero-delay netlist the flops that drive these pins change at the same edge as the
  // macro clock, so a block that read the pins at the edge would race them.
  always @* begin
    if (clk === 1'b0) begin
      ce_q   = ce_in;
      we_q   = we_in;
      addr_q = addr_in;
      wd_q   = wd_in;
    end
  end
`endif

  // Write on request
  // An unknown control spoils the addressed word, or every word when the address is unknown.
  always @(posedge clk) begin
    if (ce_q === 1'b1 && we_q === 1'b1 && ^addr_q !== 1'bx) begin
      writes = writes + 1;
      if (addr_q < DEPTH) memory[addr_q] <= wd_q;
    end else if (ce_q !== 1'b0 && we_q !== 1'b0) begin
      unknown_controls = unknown_controls + 1;
      if (^addr_q === 1'bx) begin
        for (index = 0; index < DEPTH; index = index + 1) memory[index] <= {WIDTH{1'bx}};
      end else if (addr_q < DEPTH) begin
        memory[addr_q] <= {WIDTH{1'bx}};
      end
    end
  end

  // Drive the word only in the cycle after a read
  // Without a read the output is unknown, because the macro does not promise to hold it.
  always @(posedge clk) begin
    if (ce_q === 1'b1 && we_q === 1'b0) begin
      reads = reads + 1;
      rd_out <= (^addr_q === 1'bx || addr_q >= DEPTH) ? {WIDTH{1'bx}} : memory[addr_q];
    end else begin
      if (ce_q !== 1'b0 && we_q !== 1'b1) unknown_controls = unknown_controls + 1;
      rd_out <= {WIDTH{1'bx}};
    end
  end

  // Report unknown controls
  final begin
    if (unknown_controls != 0) begin
      $display("macro %m: %0d writes, %0d reads, %0d unknown controls", writes, reads,
               unknown_controls);
    end
  end

endmodule
