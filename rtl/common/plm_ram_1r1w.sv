// Two-port RAM wrapper

module plm_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 write_en_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    WIDTH-1:0] write_data_i,
    input  logic                 read_en_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    WIDTH-1:0] read_data_o
);

  // Behavioural model; a read of the address written in the same cycle returns the old word
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (write_en_i) begin
      mem_q[write_addr_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_en_i) begin
      read_data_o <= mem_q[read_addr_i];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH > 1)
    else $fatal(1, "plm_ram_1r1w: DEPTH must exceed 1");
  end
  always_ff @(posedge clk_i) begin
    if (write_en_i) assert (32'(write_addr_i) < DEPTH);
    if (read_en_i) assert (32'(read_addr_i) < DEPTH);
  end
`endif

endmodule
