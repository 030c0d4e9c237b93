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

`ifndef SYNTHESIS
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

  initial begin
    assert (DEPTH > 1)
    else $fatal(1, "plm_ram_sp: DEPTH must exceed 1");
  end
  always_ff @(posedge clk_i) begin
    if (enable_i) assert (32'(addr_i) < DEPTH);
  end
`else
  // List the single-port macros, area in square microns
  localparam int unsigned MacroKinds = 5;
  localparam int unsigned MacroDepth[MacroKinds] = '{256, 64, 2048, 256, 128};
  localparam int unsigned MacroWidth[MacroKinds] = '{256, 256, 39, 32, 64};
  localparam int unsigned MacroArea[MacroKinds] = '{2752, 1517, 3354, 344, 344};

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
      if (enable_i && write_i) begin
        mem_q[addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) begin
        read_data_o <= mem_q[addr_i];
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

endmodule
