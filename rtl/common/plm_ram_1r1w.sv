// Two-port RAM wrapper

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

module plm_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned MACRO_DEPTH = 0,
    parameter int unsigned MACRO_WIDTH = 0,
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

  // Use macros only when the flow or the testbench supplies them
  // Other simulation and synthesis reads, such as the elaboration check, have no macro
  // declarations and keep every array in flops. The macro lists are imported here only, because
  // the unit testbench file lists do not carry their package. A nonzero MACRO_DEPTH asks for
  // macros of exactly that shape, also for an array small enough for flops.
`ifdef PLM_RAM_TILED
  import plm_ram_pkg::*;

  localparam bit UseMacros = MACRO_DEPTH != 0 || DEPTH * WIDTH > PLM_RAM_FLOP_BITS_MAX;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Behavioural model, a read of the address written in the same cycle returns the old word
  logic [WIDTH-1:0] mem_q[DEPTH];

  if (!UseMacros) begin : g_model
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
  end

  // Keep writing the behavioural array under the macros in simulation
  // Testbenches read mem_q by hierarchical name as an image of the contents. Reads never use it.
`ifndef SYNTHESIS
  if (UseMacros) begin : g_image
    always_ff @(posedge clk_i) begin
      if (write_en_i) begin
        mem_q[write_addr_i] <= write_data_i;
      end
    end
  end
`endif

`ifdef PLM_RAM_TILED
  if (UseMacros) begin : g_macros
    localparam int unsigned ShapeKind = plm_ram_shape_kind(
        PLM_RAM_1R1W_MACROS, MACRO_DEPTH, MACRO_WIDTH
    );
    localparam int unsigned SmallestKind = plm_ram_smallest_kind(PLM_RAM_1R1W_MACROS, DEPTH, WIDTH);
    localparam int unsigned Kind = MACRO_DEPTH != 0 ? ShapeKind : SmallestKind;

    if (Kind >= PLM_RAM_KINDS_MAX) begin : g_no_shape
      $error("plm_ram_1r1w: no register file macro of %0dx%0d", MACRO_DEPTH, MACRO_WIDTH);
    end

    localparam int unsigned TileDepth = PLM_RAM_1R1W_MACROS[Kind].depth;
    localparam int unsigned TileWidth = PLM_RAM_1R1W_MACROS[Kind].width;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned TiledWidth = Columns * TileWidth;

    // Split both addresses into row and tile address
    logic [TileAddrWidth-1:0] write_tile_addr;
    logic [TileAddrWidth-1:0] read_tile_addr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;

    if (Rows > 1) begin : g_rows
      assign write_tile_addr = write_addr_i[TileAddrWidth-1:0];
      assign read_tile_addr = read_addr_i[TileAddrWidth-1:0];
      assign write_row = RowWidth'(write_addr_i >> TileAddrWidth);
      assign read_row = RowWidth'(read_addr_i >> TileAddrWidth);
    end else begin : g_one_row
      assign write_tile_addr = TileAddrWidth'(write_addr_i);
      assign read_tile_addr = TileAddrWidth'(read_addr_i);
      assign write_row = '0;
      assign read_row = '0;
    end

    // Register the row of the last read
    // The wrapper has no reset. The row only steers read data, which is undefined until the
    // first read anyway.
    logic [RowWidth-1:0] read_row_q;

    always_ff @(posedge clk_i) begin
      if (read_en_i) begin
        read_row_q <= read_row;
      end
    end

    // Place the macro array
    logic [TiledWidth-1:0] write_data;
    logic [TiledWidth-1:0] read_data  [Rows];

    assign write_data = TiledWidth'(write_data_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic write_enable;
      logic read_enable;
      assign write_enable = write_en_i && (write_row == RowWidth'(r));
      assign read_enable  = read_en_i && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        case (Kind)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (write_tile_addr),
                .wdata_in (write_data[c*TileWidth+:TileWidth]),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (read_tile_addr),
                .rdata_out(read_data[r][c*TileWidth+:TileWidth])
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (write_tile_addr),
                .wdata_in (write_data[c*TileWidth+:TileWidth]),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (read_tile_addr),
                .rdata_out(read_data[r][c*TileWidth+:TileWidth])
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (write_tile_addr),
                .wdata_in (write_data[c*TileWidth+:TileWidth]),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (read_tile_addr),
                .rdata_out(read_data[r][c*TileWidth+:TileWidth])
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
  `PLM_ASSERT_INIT(MacroShapeGiven, (MACRO_DEPTH == 0) == (MACRO_WIDTH == 0))
  `PLM_ASSERT(WriteAddrInRange, clk_i, 1'b1, write_en_i |-> 32'(write_addr_i) < DEPTH)
  `PLM_ASSERT(ReadAddrInRange, clk_i, 1'b1, read_en_i |-> 32'(read_addr_i) < DEPTH)

endmodule

`undef PLM_RAM_TILED
