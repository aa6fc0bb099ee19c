// ============================================================================
// alc_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

`include "alc_assert.svh"

// One access per cycle, read data registered (one cycle latency) and held
// until the next read. A write returns no read data.
module alc_ram_1rw #(
  parameter  int unsigned DEPTH     = 64,
  parameter  int unsigned WIDTH     = 8,
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    WIDTH-1:0] wdata_i,
  output logic [    WIDTH-1:0] rdata_o
);

`ifdef ALC_ASAP7_MACROS

  // ==========================================================================
  // ASAP7 macro shapes
  // ==========================================================================

  // Cost is the placed footprint with its halo plus a fixed charge per macro,
  // in square micrometres, so that few large macros win over many small ones.
  localparam int unsigned MacroMinBits = 1024;
  localparam int unsigned NumShapes = 4;
  localparam int unsigned ShapeDepth[NumShapes] = '{2048, 512, 256, 128};
  localparam int unsigned ShapeWidth[NumShapes] = '{39, 8, 32, 64};
  localparam int unsigned ShapeCost[NumShapes] = '{4201, 426, 619, 580};

  function automatic int unsigned shape_cost(int unsigned depth, int unsigned width,
                                             int unsigned cost);
    int unsigned rows;
    int unsigned columns;
    rows    = (DEPTH + depth - 1) / depth;
    columns = (WIDTH + width - 1) / width;
    return rows * columns * cost;
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    best      = 0;
    best_cost = shape_cost(ShapeDepth[0], ShapeWidth[0], ShapeCost[0]);
    for (int unsigned shape = 1; shape < NumShapes; shape++) begin
      cost = shape_cost(ShapeDepth[shape], ShapeWidth[shape], ShapeCost[shape]);
      if (cost < best_cost) begin
        best      = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit UseMacro = (DEPTH * WIDTH >= MacroMinBits);
  localparam int unsigned Shape = best_shape();
  localparam int unsigned TileDepth = ShapeDepth[Shape];
  localparam int unsigned TileWidth = ShapeWidth[Shape];

  if (UseMacro) begin : g_macro

    // ========================================================================
    // Macro array
    // ========================================================================

    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullWidth = Columns * TileWidth;

    logic [TileAddrWidth-1:0]                tile_addr;
    logic [     RowWidth-1:0]                row;
    logic [     RowWidth-1:0]                row_q;
    logic [    FullWidth-1:0]                wdata_full;
    // Padding columns are written as zero and never read back.
    // verilator lint_off UNUSEDSIGNAL
    logic [         Rows-1:0][FullWidth-1:0] rdata_rows;
    // verilator lint_on UNUSEDSIGNAL

    if (Rows > 1) begin : g_rows
      logic [TileAddrWidth+RowWidth-1:0] addr_full;

      assign addr_full = (TileAddrWidth + RowWidth)'(addr_i);
      assign tile_addr = addr_full[TileAddrWidth-1:0];
      assign row       = addr_full[TileAddrWidth+:RowWidth];
    end else begin : g_one_row
      assign tile_addr = TileAddrWidth'(addr_i);
      assign row       = '0;
    end

    assign wdata_full = FullWidth'(wdata_i);

    // macro tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        alc_ram_1rw_macro #(
          .MACRO_DEPTH(TileDepth),
          .MACRO_WIDTH(TileWidth)
        ) u_tile (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .ce_i   (req_i && (row == RowWidth'(r))),
          .we_i   (we_i),
          .addr_i (tile_addr),
          .wdata_i(wdata_full[c*TileWidth+:TileWidth]),
          .rdata_o(rdata_rows[r][c*TileWidth+:TileWidth])
        );
      end
    end

    // The macro output holds between reads, so the row select only follows
    // reads.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= '0;
      end else if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    assign rdata_o = rdata_rows[row_q][WIDTH-1:0];

  end

`else

  localparam bit UseMacro = 1'b0;

`endif

  if (!UseMacro) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================

    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end

  `ALC_ASSERT_IMPLY(a_ram_addr_range, req_i, int'(addr_i) < DEPTH)

endmodule
