// ============================================================================
// alc_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

`include "alc_assert.svh"

// Read data registered (one cycle latency). A read of the address written in
// the same cycle returns the old data. Bits cleared in wmask_i keep their
// contents, and an instance that leaves the mask open writes whole words.
module alc_ram_1r1w #(
  parameter  int unsigned DEPTH     = 64,
  parameter  int unsigned WIDTH     = 8,
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [    WIDTH-1:0] rdata_o,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [    WIDTH-1:0] wdata_i,
  input  logic [    WIDTH-1:0] wmask_i = '1
);

`ifdef ALC_ASAP7_MACROS

  // ==========================================================================
  // ASAP7 register file shapes
  // ==========================================================================

  // Cost is the placed footprint with its halo plus a fixed charge per macro,
  // in square micrometres. Narrow memories are folded, several words to a
  // macro row, and written through the bit mask.
  localparam int unsigned MacroMinBits = 1024;
  localparam int unsigned NumShapes = 3;
  localparam int unsigned ShapeDepth[NumShapes] = '{32, 64, 128};
  localparam int unsigned ShapeWidth[NumShapes] = '{46, 64, 64};
  localparam int unsigned ShapeCost[NumShapes] = '{260, 446, 515};

  function automatic int unsigned shape_fold(int unsigned width);
    int unsigned fold;
    fold = 1;
    while (2 * fold * WIDTH <= width && 2 * fold <= DEPTH) begin
      fold = 2 * fold;
    end
    return fold;
  endfunction

  function automatic int unsigned shape_cost(int unsigned depth, int unsigned width,
                                             int unsigned cost);
    int unsigned fold;
    int unsigned lines;
    int unsigned rows;
    int unsigned columns;
    fold    = shape_fold(width);
    lines   = (DEPTH + fold - 1) / fold;
    rows    = (lines + depth - 1) / depth;
    columns = (fold * WIDTH + width - 1) / width;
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
  localparam int unsigned Fold = shape_fold(TileWidth);

  if (UseMacro) begin : g_macro

    // ========================================================================
    // Macro array
    // ========================================================================

    localparam int unsigned Lines = (DEPTH + Fold - 1) / Fold;
    localparam int unsigned Rows = (Lines + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Fold * WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned LaneWidth = (Fold > 1) ? $clog2(Fold) : 1;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullWidth = Columns * TileWidth;
    localparam int unsigned SplitWidth = LaneWidth + TileAddrWidth + RowWidth;

    logic [   SplitWidth-1:0]                raddr_split;
    logic [   SplitWidth-1:0]                waddr_split;
    logic [TileAddrWidth-1:0]                raddr_tile;
    logic [TileAddrWidth-1:0]                waddr_tile;
    logic [     RowWidth-1:0]                rrow;
    logic [     RowWidth-1:0]                wrow;
    logic [    LaneWidth-1:0]                rlane;
    logic [    LaneWidth-1:0]                wlane;
    logic [     RowWidth-1:0]                rrow_q;
    logic [    LaneWidth-1:0]                rlane_q;
    logic [    FullWidth-1:0]                wdata_full;
    logic [    FullWidth-1:0]                wmask_full;
    logic [         Fold-1:0][    WIDTH-1:0] rdata_lanes;
    // Padding columns are written as zero and never read back.
    // verilator lint_off UNUSEDSIGNAL
    logic [         Rows-1:0][FullWidth-1:0] rdata_rows;
    // verilator lint_on UNUSEDSIGNAL

    // Lane, macro address and row fields. An unused field is one bit wide
    // and always zero.
    assign raddr_split = (Fold > 1) ? SplitWidth'(raddr_i) : SplitWidth'({raddr_i, 1'b0});
    assign waddr_split = (Fold > 1) ? SplitWidth'(waddr_i) : SplitWidth'({waddr_i, 1'b0});
    assign rlane       = raddr_split[LaneWidth-1:0];
    assign wlane       = waddr_split[LaneWidth-1:0];
    assign raddr_tile  = raddr_split[LaneWidth+:TileAddrWidth];
    assign waddr_tile  = waddr_split[LaneWidth+:TileAddrWidth];
    assign rrow        = raddr_split[LaneWidth+TileAddrWidth+:RowWidth];
    assign wrow        = waddr_split[LaneWidth+TileAddrWidth+:RowWidth];

    // write data and mask per lane
    for (genvar lane = 0; lane < Fold; lane++) begin : g_lane
      assign wdata_full[lane*WIDTH+:WIDTH] = wdata_i;
      assign wmask_full[lane*WIDTH+:WIDTH] = wmask_i & {WIDTH{wlane == LaneWidth'(lane)}};
    end

    if (FullWidth > Fold * WIDTH) begin : g_pad
      assign wdata_full[FullWidth-1:Fold*WIDTH] = '0;
      assign wmask_full[FullWidth-1:Fold*WIDTH] = '0;
    end

    // macro tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        alc_ram_1r1w_macro #(
          .MACRO_DEPTH(TileDepth),
          .MACRO_WIDTH(TileWidth)
        ) u_tile (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (re_i && (rrow == RowWidth'(r))),
          .raddr_i(raddr_tile),
          .rdata_o(rdata_rows[r][c*TileWidth+:TileWidth]),
          .we_i   (we_i && (wrow == RowWidth'(r))),
          .waddr_i(waddr_tile),
          .wdata_i(wdata_full[c*TileWidth+:TileWidth]),
          .wmask_i(wmask_full[c*TileWidth+:TileWidth])
        );
      end
    end

    // The macro output holds between reads, so the selects only follow
    // reads.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rrow_q  <= '0;
        rlane_q <= '0;
      end else if (re_i) begin
        rrow_q  <= rrow;
        rlane_q <= rlane;
      end
    end

    assign rdata_lanes = rdata_rows[rrow_q][Fold*WIDTH-1:0];
    assign rdata_o     = rdata_lanes[rlane_q];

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
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (we_i && wmask_i[bit_index]) begin
          mem_q[waddr_i][bit_index] <= wdata_i[bit_index];
        end
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  `ALC_ASSERT_IMPLY(a_ram_raddr_range, re_i, int'(raddr_i) < DEPTH)
  `ALC_ASSERT_IMPLY(a_ram_waddr_range, we_i, int'(waddr_i) < DEPTH)

endmodule
