// Single-port RAM wrapper

module plm_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 enable_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] write_data_i,
    output logic [    WIDTH-1:0] read_data_o
);

  // Behavioural model, one access a cycle, read data one cycle later
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (enable_i && write_i) begin
      mem_q[addr_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i && !write_i) begin
      read_data_o <= mem_q[addr_i];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH > 1)
    else $fatal(1, "plm_ram_sp: DEPTH must exceed 1");
  end
  always_ff @(posedge clk_i) begin
    if (enable_i) assert (32'(addr_i) < DEPTH);
  end
`endif

endmodule
