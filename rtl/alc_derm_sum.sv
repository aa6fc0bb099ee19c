// ============================================================================
// alc_derm_sum.sv : replica sum, LSB scale and row FIFO
// ============================================================================

`include "alc_assert.svh"

module alc_derm_sum
  import alc_pkg::*;
#(
  localparam int unsigned Lanes        = ALC_NUM_STREAMS,
  localparam int unsigned MaxWidth     = 8,
  localparam int unsigned ChunkValues  = 384,
  localparam int unsigned ChunkRows    = ChunkValues / Lanes,
  localparam int unsigned RowIndexW    = $clog2(ChunkRows),
  localparam int unsigned MagW         = 8,
  localparam int unsigned RowFifoDepth = 5,
  localparam int unsigned CreditW      = $clog2(RowFifoDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // scale of the job
  input logic [     5:0] lsb_scale_i,
  input logic [MagW-1:0] limit_i,

  // rows from the unpacker
  input  logic                               extract_i,
  input  logic                               pass_first_i,
  input  logic                               pass_final_i,
  input  logic [RowIndexW-1:0]               pass_row_i,
  input  logic [    Lanes-1:0][MaxWidth-1:0] row_values_i,
  output logic [  CreditW-1:0]               credit_o,

  // scaled rows towards the depuncturer
  output logic                             row_valid_o,
  input  logic                             row_pop_i,
  output logic [Lanes-1:0][ALC_CHAN_W-1:0] row_o,
  output logic                             drained_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned SumWidth = 10;

  typedef logic [Lanes-1:0][SumWidth-1:0] sum_row_t;
  typedef logic [Lanes-1:0][ALC_CHAN_W-1:0] chan_row_t;

  logic      [       CreditW-1:0]               credit_q;

  // ==========================================================================
  // Chunk accumulator
  // ==========================================================================

  logic                                         x_valid_q;
  logic                                         x_first_q;
  logic                                         x_final_q;
  logic      [     RowIndexW-1:0]               x_row_q;
  logic      [         Lanes-1:0][MaxWidth-1:0] x_values_q;
  logic      [Lanes*SumWidth-1:0]               acc_rdata;
  sum_row_t                                     x_sum;
  logic                                         s1_valid_q;
  sum_row_t                                     s1_sum_q;
  logic                                         s2_valid_q;
  logic      [         Lanes-1:0]               s2_negative_q;
  logic      [         Lanes-1:0]               s2_large_q;
  logic      [         Lanes-1:0][    MagW-1:0] s2_prod_q;
  chan_row_t                                    scaled_row;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      x_sum[lane] = SumWidth'($signed(x_values_q[lane]));
      if (!x_first_q) begin
        x_sum[lane] = x_sum[lane] + acc_rdata[lane*SumWidth+:SumWidth];
      end
    end
  end

  alc_ram_1r1w #(
    .DEPTH(ChunkRows),
    .WIDTH(Lanes * SumWidth)
  ) u_acc_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (extract_i && !pass_first_i),
    .raddr_i(pass_row_i),
    .rdata_o(acc_rdata),
    .we_i   (x_valid_q && !x_final_q),
    .waddr_i(x_row_q),
    .wdata_i(x_sum)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q  <= 1'b0;
      x_first_q  <= 1'b0;
      x_final_q  <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      x_valid_q  <= extract_i;
      x_first_q  <= pass_first_i;
      x_final_q  <= pass_final_i;
      s1_valid_q <= x_valid_q && x_final_q;
      s2_valid_q <= s1_valid_q;
    end
  end

  // row data, qualified by the valid bits
  always_ff @(posedge clk_i) begin
    x_row_q    <= pass_row_i;
    x_values_q <= row_values_i;
    s1_sum_q   <= x_sum;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [SumWidth-1:0] magnitude;
      magnitude = s1_sum_q[lane][SumWidth-1] ? -s1_sum_q[lane] : s1_sum_q[lane];
      s2_negative_q[lane] <= s1_sum_q[lane][SumWidth-1];
      s2_large_q[lane] <= ((magnitude[SumWidth-1:MagW] != '0) && (lsb_scale_i != '0)) ||
                          (magnitude[MagW-1:0] > limit_i);
      s2_prod_q[lane] <= MagW'(magnitude[MagW-1:0] * MagW'(lsb_scale_i));
    end
  end

  // ==========================================================================
  // LSB scale, round half away and saturate
  // ==========================================================================

  // The scale is applied to the magnitude of the sum. A product of 252 or
  // more saturates, which is a magnitude above limit_i = floor(251 / scale),
  // so only the low 8 bits of the product are formed.
  always_comb begin
    logic [      MagW-1:0] rounded;
    logic [ALC_CHAN_W-1:0] value;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      rounded = s2_prod_q[lane] + MagW'(4);
      value = s2_large_q[lane] ? ALC_CHAN_W'(ALC_CHAN_MAX) : ALC_CHAN_W'(rounded >> 3);
      scaled_row[lane] = s2_negative_q[lane] ? -value : value;
    end
  end

  logic      fifo_valid;
  chan_row_t fifo_row;

  // Credits keep the FIFO from overflowing, so its ready and count are unused.
  alc_fifo #(
    .WIDTH(Lanes * ALC_CHAN_W),
    .DEPTH(RowFifoDepth)
  ) u_row_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (s2_valid_q),
    // verilator lint_off PINCONNECTEMPTY
    .in_ready_o (),
    .in_data_i  (scaled_row),
    .out_valid_o(fifo_valid),
    .out_ready_i(row_pop_i),
    .out_data_o (fifo_row),
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // one credit per row the FIFO can still take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(RowFifoDepth);
    end else begin
      credit_q <= credit_q - CreditW'(extract_i && pass_final_i) + CreditW'(row_pop_i);
    end
  end


  assign credit_o = credit_q;
  assign row_valid_o = fifo_valid;
  assign row_o = fifo_row;
  assign drained_o   = (credit_q == CreditW'(RowFifoDepth)) && !fifo_valid && !x_valid_q &&
                       !s1_valid_q && !s2_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_derm_credit, credit_q <= CreditW'(RowFifoDepth))

endmodule
