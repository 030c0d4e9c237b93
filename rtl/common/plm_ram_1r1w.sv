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

`ifndef SYNTHESIS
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

  initial begin
    assert (DEPTH > 1)
    else $fatal(1, "plm_ram_1r1w: DEPTH must exceed 1");
  end
  always_ff @(posedge clk_i) begin
    if (write_en_i) assert (32'(write_addr_i) < DEPTH);
    if (read_en_i) assert (32'(read_addr_i) < DEPTH);
  end
`else
  // List the register file macros, area in square microns
  localparam int unsigned MacroKinds = 3;
  localparam int unsigned MacroDepth[MacroKinds] = '{128, 64, 32};
  localparam int unsigned MacroWidth[MacroKinds] = '{64, 64, 46};
  localparam int unsigned MacroArea[MacroKinds] = '{275, 229, 82};

  function automatic int unsigned smallest_kind();
    int unsigned best_kind = 0;
    int unsigned best_area = '1;
    for (int unsigned kind = 0; kind < MacroKinds; kind++) begin
      int unsigned rows = (DEPTH + MacroDepth[kind] - 1) / MacroDepth[kind];
      int unsigned columns = (WIDTH + MacroWidth[kind] - 1) / MacroWidth[kind];
      if (rows * columns * MacroArea[kind] < best_area) begin
        best_kind = kind;
        best_area = rows * columns * MacroArea[kind];
      end
    end
    return best_kind;
  endfunction

  // Use macros only when the flow supplies their libraries. Other synthesis reads, such as the
  // elaboration check, have no macro declarations and keep every array in flops.
`ifdef PLM_RAM_MACROS
  // Keep small arrays in flops
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacros = DEPTH * WIDTH > FlopBitsMax;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops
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
  end else begin : g_macros
    localparam int unsigned Kind = smallest_kind();
    localparam int unsigned TileDepth = MacroDepth[Kind];
    localparam int unsigned TileWidth = MacroWidth[Kind];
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

endmodule
