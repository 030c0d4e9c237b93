// Strict macro model check

`timescale 1ns / 1ps

module plm_macro_models_tb;

  localparam int unsigned Words = 16;

  logic                clk;
  int unsigned         errors;
  int unsigned         checks;

  // Register file macro
  logic        [ 63:0] rf_rdata;
  logic        [  6:0] rf_raddr;
  logic                rf_ren;
  logic        [  6:0] rf_waddr;
  logic        [ 63:0] rf_wdata;
  logic                rf_wen;

  // Single-port macro
  logic                sp_ce;
  logic                sp_we;
  logic        [  7:0] sp_addr;
  logic        [255:0] sp_wd;
  logic        [255:0] sp_rd;

  fakeregfile_128x64 u_regfile (
      .rdata_out(rf_rdata),
      .raddr_in (rf_raddr),
      .ren_in   (rf_ren),
      .rclk     (clk),
      .waddr_in (rf_waddr),
      .wdata_in (rf_wdata),
      .wmask_in ({64{1'b1}}),
      .wen_in   (rf_wen),
      .wclk     (clk)
  );

  fakeram7_256x256 u_ram (
      .clk    (clk),
      .ce_in  (sp_ce),
      .we_in  (sp_we),
      .addr_in(sp_addr),
      .wd_in  (sp_wd),
      .rd_out (sp_rd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic [63:0] rf_word(int unsigned index);
    return {32'hC0DE_0000 | index, 32'h1234_5678 ^ index};
  endfunction

  function automatic logic [255:0] sp_word(int unsigned index);
    return {8{32'hA5A5_0000 | index}};
  endfunction

  // Count a check and report a failed one
  task automatic expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("MISMATCH %s", what);
    end
  endtask

  // Drive the pins between edges
  task automatic idle();
    rf_ren = 1'b0;
    rf_wen = 1'b0;
    sp_ce  = 1'b0;
    sp_we  = 1'b0;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rf_raddr = '0;
    rf_waddr = '0;
    rf_wdata = '0;
    sp_addr = '0;
    sp_wd = '0;
    idle();

    // Fill both macros
    for (int unsigned index = 0; index < Words; index++) begin
      @(negedge clk);
      rf_wen = 1'b1;
      rf_waddr = 7'(index);
      rf_wdata = rf_word(index);
      sp_ce = 1'b1;
      sp_we = 1'b1;
      sp_addr = 8'(index);
      sp_wd = sp_word(index);
    end
    @(negedge clk);
    idle();

    // Read each word, then leave one cycle without a read
    for (int unsigned index = 0; index < Words; index++) begin
      @(negedge clk);
      rf_ren = 1'b1;
      rf_raddr = 7'(index);
      sp_ce = 1'b1;
      sp_addr = 8'(index);
      @(negedge clk);
      idle();
      expect_true(rf_rdata === rf_word(index), $sformatf("register file read of word %0d", index));
      expect_true(sp_rd === sp_word(index), $sformatf("single-port read of word %0d", index));
      @(negedge clk);
      expect_true(rf_rdata !== rf_word(index), $sformatf(
                  "register file output held word %0d without a read", index));
      expect_true(sp_rd !== sp_word(index), $sformatf(
                  "single-port output held word %0d without a read", index));
    end

    // Read the address written at the same edge
    for (int unsigned index = 0; index < Words; index++) begin
      @(negedge clk);
      rf_ren   = 1'b1;
      rf_raddr = 7'(index);
      rf_wen   = 1'b1;
      rf_waddr = 7'(index);
      rf_wdata = ~rf_word(index);
      @(negedge clk);
      idle();
      expect_true(rf_rdata !== rf_word(index) && rf_rdata !== ~rf_word(index), $sformatf(
                  "register file read of word %0d as it was written gave a defined word", index));
    end

    // Read a written word back on another edge
    @(negedge clk);
    rf_ren   = 1'b1;
    rf_raddr = 7'(3);
    @(negedge clk);
    idle();
    expect_true(rf_rdata === ~rf_word(3), "register file read after the colliding write");

    $display("netlist: macro models, %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
