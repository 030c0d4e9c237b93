// Macro fakeregfile_32x46, strict model

`timescale 1ns / 1ps

module fakeregfile_32x46 (
    output wire [45:0] rdata_out,
    input  wire [ 4:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    input  wire        wen_in,
    input  wire        wclk
);
  plm_macro_1r1w_model #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_model (
      .rdata_out(rdata_out),
      .raddr_in (raddr_in),
      .ren_in   (ren_in),
      .rclk     (rclk),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .wen_in   (wen_in),
      .wclk     (wclk)
  );
endmodule
