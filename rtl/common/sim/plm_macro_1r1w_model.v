// Strict register file macro model

`timescale 1ns / 1ps

module plm_macro_1r1w_model #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire [ADDR_W-1:0] raddr_in,
    input  wire              ren_in,
    input  wire              rclk,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              wen_in,
    input  wire              wclk
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [ADDR_W-1:0] raddr_q;
  reg ren_q;
  reg [ADDR_W-1:0] waddr_q;
  reg [WIDTH-1:0] wdata_q;
  reg [WIDTH-1:0] wmask_q;
  reg wen_q;
  integer writes = 0;
  integer reads = 0;
  integer collisions = 0;
  integer partial_masks = 0;
  integer unknown_controls = 0;
  integer index;

`ifdef VERILATOR
  always @* begin
    raddr_q = raddr_in;
    ren_q   = ren_in;
    waddr_q = waddr_in;
    wdata_q = wdata_in;
    wmask_q = wmask_in;
    wen_q   = wen_in;
  end
`else
  // Sample the pins while the clocks are low
  // In a zero-delay netlist the flops that drive these pins change at the same edge as the
  // macro clock, so a block that read the pins at the edge would race them.
  always @* begin
    if (rclk === 1'b0) begin
      raddr_q = raddr_in;
      ren_q   = ren_in;
    end
  end

  always @* begin
    if (wclk === 1'b0) begin
      waddr_q = waddr_in;
      wdata_q = wdata_in;
      wmask_q = wmask_in;
      wen_q   = wen_in;
    end
  end
`endif

  // Write the masked bits
  // An unknown control spoils the addressed word, or every word when the address is unknown.
  always @(posedge wclk) begin
    if (wen_q === 1'b1 && ^waddr_q !== 1'bx) begin
      writes = writes + 1;
      if (wmask_q !== {WIDTH{1'b1}}) partial_masks = partial_masks + 1;
      if (waddr_q < DEPTH) memory[waddr_q] <= (memory[waddr_q] & ~wmask_q) | (wdata_q & wmask_q);
    end else if (wen_q !== 1'b0) begin
      unknown_controls = unknown_controls + 1;
      if (^waddr_q === 1'bx) begin
        for (index = 0; index < DEPTH; index = index + 1) memory[index] <= {WIDTH{1'bx}};
      end else if (waddr_q < DEPTH) begin
        memory[waddr_q] <= {WIDTH{1'bx}};
      end
    end
  end

  // Drive the word only in the cycle after a read
  // A read of the address written at the same edge, and every cycle without a read, give an
  // unknown word, because the macro defines neither.
  always @(posedge rclk) begin
    if (ren_q === 1'b1) begin
      reads = reads + 1;
      if (wen_q !== 1'b0 && (^raddr_q === 1'bx || ^waddr_q === 1'bx || raddr_q == waddr_q)) begin
        collisions = collisions + 1;
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= (^raddr_q === 1'bx || raddr_q >= DEPTH) ? {WIDTH{1'bx}} : memory[raddr_q];
      end
    end else begin
      if (ren_q !== 1'b0) unknown_controls = unknown_controls + 1;
      rdata_out <= {WIDTH{1'bx}};
    end
  end

  // Report the reads that returned an unknown word for a collision, and unknown controls
  final begin
    if (collisions != 0 || partial_masks != 0 || unknown_controls != 0) begin
      $display("macro %m: %0d writes, %0d reads, %0d same-address reads and writes", writes, reads,
               collisions);
      $display("macro %m: %0d partial masks, %0d unknown controls", partial_masks,
               unknown_controls);
    end
  end

endmodule
