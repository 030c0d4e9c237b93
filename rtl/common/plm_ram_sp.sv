// Single-port RAM wrapper

`include "plm_assert.svh"

// Tile onto macros in the synthesis build with macros, and in simulation on request
// A testbench that defines PLM_RAM_SIM_MACROS must list the strict macro models of
// rtl/common/sim, which leave the read data unknown wherever the macros do not define it.
`ifdef SYNTHESIS
`ifdef PLM_RAM_MACROS
`define PLM_RAM_TILED
`endif
`elsif PLM_RAM_SIM_MACROS
`define PLM_RAM_TILED
`endif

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

  // Use macros only when the flow or the testbench supplies them
  // Other simulation and synthesis reads, such as the elaboration check, have no macro
  // declarations and keep every array in flops. The macro lists are imported here only, because
  // the unit testbench file lists do not carry their package.
`ifdef PLM_RAM_TILED
  import plm_ram_pkg::*;

  localparam bit UseMacros = DEPTH * WIDTH > PLM_RAM_FLOP_BITS_MAX;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Behavioural model, one access a cycle, read data one cycle later
  logic [WIDTH-1:0] mem_q[DEPTH];

  if (!UseMacros) begin : g_model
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
  end

  // Keep writing the behavioural array under the macros in simulation
  // Testbenches read mem_q by hierarchical name as an image of the contents. Reads never use it.
`ifndef SYNTHESIS
  if (UseMacros) begin : g_image
    always_ff @(posedge clk_i) begin
      if (enable_i && write_i) begin
        mem_q[addr_i] <= write_data_i;
      end
    end
  end
`endif

`ifdef PLM_RAM_TILED
  if (UseMacros) begin : g_macros
    localparam int unsigned Kind = plm_ram_smallest_kind(PLM_RAM_SP_MACROS, DEPTH, WIDTH);
    localparam int unsigned TileDepth = PLM_RAM_SP_MACROS[Kind].depth;
    localparam int unsigned TileWidth = PLM_RAM_SP_MACROS[Kind].width;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned TiledWidth = Columns * TileWidth;

    // Split the address into row and tile address
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;

    if (Rows > 1) begin : g_rows
      assign tile_addr = addr_i[TileAddrWidth-1:0];
      assign row = RowWidth'(addr_i >> TileAddrWidth);
    end else begin : g_one_row
      assign tile_addr = TileAddrWidth'(addr_i);
      assign row = '0;
    end

    // Register the row of the last read
    // The wrapper has no reset. The row only steers read data, which is undefined until the
    // first read anyway.
    logic [RowWidth-1:0] read_row_q;

    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) begin
        read_row_q <= row;
      end
    end

    // Place the macro array
    logic [TiledWidth-1:0] write_data;
    logic [TiledWidth-1:0] read_data  [Rows];

    assign write_data = TiledWidth'(write_data_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic chip_enable;
      assign chip_enable = enable_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        case (Kind)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (write_i),
                .addr_in(tile_addr),
                .wd_in  (write_data[c*TileWidth+:TileWidth]),
                .rd_out (read_data[r][c*TileWidth+:TileWidth])
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (write_i),
                .addr_in(tile_addr),
                .wd_in  (write_data[c*TileWidth+:TileWidth]),
                .rd_out (read_data[r][c*TileWidth+:TileWidth])
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (write_i),
                .addr_in(tile_addr),
                .wd_in  (write_data[c*TileWidth+:TileWidth]),
                .rd_out (read_data[r][c*TileWidth+:TileWidth])
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (write_i),
                .addr_in(tile_addr),
                .wd_in  (write_data[c*TileWidth+:TileWidth]),
                .rd_out (read_data[r][c*TileWidth+:TileWidth])
            );
          end
          default:
          begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (write_i),
                .addr_in(tile_addr),
                .wd_in  (write_data[c*TileWidth+:TileWidth]),
                .rd_out (read_data[r][c*TileWidth+:TileWidth])
            );
          end
        endcase
      end
    end

    // Select the row that was read
    assign read_data_o = read_data[read_row_q][WIDTH-1:0];
  end
`endif

  `PLM_ASSERT_INIT(DepthAboveOne, DEPTH > 1)
  `PLM_ASSERT(AddrInRange, clk_i, 1'b1, enable_i |-> 32'(addr_i) < DEPTH)

endmodule

`undef PLM_RAM_TILED
