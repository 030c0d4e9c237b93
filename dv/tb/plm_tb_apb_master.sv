// APB4 master

`include "plm_assert.svh"

module plm_tb_apb_master
  import plm_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [          63:0] edge_i,
    output logic                  apb_psel_o,
    output logic                  apb_penable_o,
    output logic                  apb_pwrite_o,
    output logic [PLM_APB_AW-1:0] apb_paddr_o,
    output logic [          31:0] apb_pwdata_o,
    output logic [           3:0] apb_pstrb_o,
    output logic [           2:0] apb_pprot_o,
    input  logic                  apb_pready_i,
    input  logic [          31:0] apb_prdata_i,
    input  logic                  apb_pslverr_i,
    input  logic                  irq_i
);

  import plm_tb_pkg::*;

  longint unsigned random_state = 64'h1;
  logic            irq_last = 1'b0;
  bit              bus_owned = 1'b0;

  initial begin
    apb_psel_o    = 1'b0;
    apb_penable_o = 1'b0;
    apb_pwrite_o  = 1'b0;
    apb_paddr_o   = '0;
    apb_pwdata_o  = '0;
    apb_pstrb_o   = '0;
    apb_pprot_o   = '0;
  end

  function automatic void configure(int unsigned seed);
    random_state = random_seed(seed, 64'hA9B);
  endfunction

  // Drive one access and wait for its access phase to complete
  task automatic access (input logic write, input logic [PLM_APB_AW-1:0] address,
                         input logic [31:0] write_data, input logic [3:0] strobe,
                         output logic [31:0] read_data, output logic error,
                         output longint done_edge);
    // Drive the setup phase
    @(negedge clk_i);
    bus_owned     = 1'b1;
    apb_psel_o    = 1'b1;
    apb_penable_o = 1'b0;
    apb_pwrite_o  = write;
    apb_paddr_o   = address;
    apb_pwdata_o  = write ? write_data : random32(random_state);
    apb_pstrb_o   = write ? strobe : 4'h0;
    apb_pprot_o   = 3'(random32(random_state));
    @(posedge clk_i);

    // Wait for pready in the access phase
    @(negedge clk_i);
    apb_penable_o = 1'b1;
    do @(posedge clk_i); while (!apb_pready_i);
    done_edge = longint'(edge_i);
    read_data = apb_prdata_i;
    error     = apb_pslverr_i;
    if (write) begin
      trace_put(TRACE_W, $sformatf("W %0d %03h %08h %0d", edge_i, address, write_data, error));
    end else begin
      trace_put(TRACE_R, $sformatf("R %0d %03h %08h %0d", edge_i, address, read_data, error));
    end
    bus_owned = 1'b0;
  endtask

  // Return to idle unless the next access has started, driving between edges to avoid races
  always @(negedge clk_i) begin
    if (!bus_owned) begin
      apb_psel_o    = 1'b0;
      apb_penable_o = 1'b0;
    end
  end

  task automatic apb_write(input logic [PLM_APB_AW-1:0] address, input logic [31:0] data,
                           output logic error, output longint done_edge);
    logic [31:0] unused_data;
    access (1'b1, address, data, 4'hF, unused_data, error, done_edge);
  endtask

  task automatic apb_write_strobe(input logic [PLM_APB_AW-1:0] address, input logic [31:0] data,
                                  input logic [3:0] strobe, output logic error,
                                  output longint done_edge);
    logic [31:0] unused_data;
    access (1'b1, address, data, strobe, unused_data, error, done_edge);
  endtask

  task automatic apb_read(input logic [PLM_APB_AW-1:0] address, output logic [31:0] data,
                          output logic error, output longint done_edge);
    access (1'b0, address, 32'h0, 4'h0, data, error, done_edge);
  endtask

  // Log irq_o at the first edge and on every change
  always @(posedge clk_i) begin
    if (edge_i == 0 || irq_i != irq_last) begin
      trace_put(TRACE_Q, $sformatf("Q %0d %0d", edge_i, irq_i));
    end
    irq_last <= irq_i;
  end

  // Require zero wait states from the edge after the reset ends
  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_ASSERT(pready_outside_reset, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1) |-> apb_pready_i)

endmodule
