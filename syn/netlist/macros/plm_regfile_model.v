// Register file macro model

`timescale 1ns / 1ps

module plm_regfile_model #(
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

  // Sample the inputs while the clocks are low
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

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_q === 1'bx || wen_q === 1'bz || (wen_q === 1'b1 && ^waddr_q === 1'bx)) begin
      unknown_controls = unknown_controls + 1;
      for (index = 0; index < DEPTH; index = index + 1) memory[index] <= {WIDTH{1'bx}};
    end else if (wen_q) begin
      writes = writes + 1;
      if (wmask_q !== {WIDTH{1'b1}}) partial_masks = partial_masks + 1;
      if (waddr_q < DEPTH) memory[waddr_q] <= (memory[waddr_q] & ~wmask_q) | (wdata_q & wmask_q);
    end
  end

  // Read on request and hold the output otherwise
  always @(posedge rclk) begin
    if (ren_q === 1'bx || ren_q === 1'bz) begin
      unknown_controls = unknown_controls + 1;
      rdata_out <= {WIDTH{1'bx}};
    end else if (ren_q) begin
      reads = reads + 1;
      if (wen_q === 1'b1 && raddr_q === waddr_q) collisions = collisions + 1;
      rdata_out <= (^raddr_q === 1'bx || raddr_q >= DEPTH) ? {WIDTH{1'bx}} : memory[raddr_q];
    end
  end

  // Report the cases the assumed behaviour does not define
  final begin
    if (collisions != 0 || partial_masks != 0 || unknown_controls != 0) begin
      $display("macro %m: %0d writes, %0d reads, %0d same-address reads and writes", writes, reads,
               collisions);
      $display("macro %m: %0d partial masks, %0d unknown controls", partial_masks,
               unknown_controls);
    end
  end

endmodule
