// ============================================================================
// alc_siso_bound.sv : window boundary RAM, prefetch and carry
// ============================================================================

`include "alc_assert.svh"

module alc_siso_bound
  import alc_pkg::*;
(
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       hi_start_i,
  input  logic                                       hi_first_i,
  input  logic                                       active_i,
  input  logic                                       first_i,
  input  logic                                       dec2_i,
  input  logic         [  $clog2(ALC_MAX_WINDOWS):0] last_win_i,
  input  logic                                       wr_i,
  input  logic         [$clog2(ALC_MAX_WINDOWS)-1:0] wr_win_i,
  input  alc_metrics_t                               wr_metrics_i,
  input  logic                                       take_i,
  output logic                                       start_valid_o,
  output alc_metrics_t                               start_o,
  output logic         [  $clog2(ALC_MAX_WINDOWS):0] start_win_o,
  output alc_metrics_t                               carry_o,
  output logic                                       carry_busy_o
);

  localparam int unsigned WindowWidth = $clog2(ALC_MAX_WINDOWS) + 1;
  localparam int unsigned BoundDepth = 2 * ALC_MAX_WINDOWS;
  localparam int unsigned AddrWidth = $clog2(BoundDepth);

  typedef logic [WindowWidth-1:0] window_t;

  logic                         req;
  logic         [AddrWidth-1:0] addr;
  alc_metrics_t                 rdata;
  window_t                      win_q;
  logic                         issue;
  logic                         pend_q;
  logic                         valid_q;
  logic                         carry_rd_q;
  logic                         carry_pend_q;

  // ==========================================================================
  // Carry read
  // ==========================================================================

  // The beta carry of a decoder is the boundary word of its window 0, so it
  // is read back once at the start. It is copied because window 0 rewrites
  // the word before the last window of the same half-iteration reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_rd_q   <= 1'b0;
      carry_pend_q <= 1'b0;
    end else begin
      carry_rd_q   <= hi_start_i && !hi_first_i;
      carry_pend_q <= carry_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (carry_pend_q) begin
      carry_o <= rdata;
    end
  end

  // ==========================================================================
  // Boundary RAM
  // ==========================================================================

  // Writes come from the backward pipeline and cannot wait, so a prefetch
  // that meets one retries in the next cycle.
  assign issue = active_i && !first_i && !valid_q && !pend_q && (win_q < last_win_i) && !wr_i &&
                 !carry_rd_q;
  assign req = wr_i || issue || carry_rd_q;

  always_comb begin
    if (wr_i) begin
      addr = {dec2_i, wr_win_i};
    end else if (carry_rd_q) begin
      addr = {dec2_i, {(WindowWidth - 1) {1'b0}}};
    end else begin
      addr = {dec2_i, win_q[WindowWidth-2:0] + 1'b1};
    end
  end

  alc_ram_1rw #(
    .DEPTH(BoundDepth),
    .WIDTH($bits(alc_metrics_t))
  ) u_bound (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req),
    .we_i   (wr_i),
    .addr_i (addr),
    .wdata_i(wr_metrics_i),
    .rdata_o(rdata)
  );

  // ==========================================================================
  // Start prefetch
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q   <= '0;
      pend_q  <= 1'b0;
      valid_q <= 1'b0;
    end else if (hi_start_i) begin
      win_q   <= '0;
      pend_q  <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      pend_q <= issue;
      if (pend_q) begin
        valid_q <= 1'b1;
      end else if (take_i) begin
        valid_q <= 1'b0;
      end
      if (take_i) begin
        win_q <= win_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pend_q) begin
      start_o <= rdata;
    end
  end

  assign start_valid_o = valid_q;
  assign start_win_o   = win_q;
  assign carry_busy_o  = carry_rd_q || carry_pend_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_siso_carry_port, carry_rd_q, !wr_i)
  `ALC_ASSERT_IMPLY(a_siso_prefetch_take, take_i, valid_q)

endmodule
