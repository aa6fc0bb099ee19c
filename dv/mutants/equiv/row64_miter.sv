// ============================================================================
// row64_miter.sv : original and mutated alc_derm_sum side by side
// ============================================================================

module row64_miter
  import alc_pkg::*;
#(
  localparam int unsigned Lanes     = ALC_NUM_STREAMS,
  localparam int unsigned MaxWidth  = 8,
  localparam int unsigned MagW      = 8,
  localparam int unsigned Rows      = 64,
  localparam int unsigned RowIndexW = $clog2(Rows),
  localparam int unsigned FifoDepth = 5,
  localparam int unsigned PtrW      = $clog2(FifoDepth),
  localparam int unsigned CreditW   = $clog2(FifoDepth + 1)
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic [          5:0]               lsb_scale_i,
  input logic [     MagW-1:0]               limit_i,
  input logic                               extract_i,
  input logic                               pass_first_i,
  input logic                               pass_final_i,
  input logic [RowIndexW-1:0]               pass_row_i,
  input logic [    Lanes-1:0][MaxWidth-1:0] row_values_i,
  input logic                               row_pop_i
);

  // ==========================================================================
  // Original and mutated unit
  // ==========================================================================

  typedef logic [Lanes-1:0][ALC_CHAN_W-1:0] chan_row_t;

  logic      [CreditW-1:0] gold_credit;
  logic                    gold_valid;
  chan_row_t               gold_row;
  logic                    gold_drained;
  logic      [CreditW-1:0] gate_credit;
  logic                    gate_valid;
  chan_row_t               gate_row;
  logic                    gate_drained;

  alc_derm_sum u_gold (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lsb_scale_i (lsb_scale_i),
    .limit_i     (limit_i),
    .extract_i   (extract_i),
    .pass_first_i(pass_first_i),
    .pass_final_i(pass_final_i),
    .pass_row_i  (pass_row_i),
    .row_values_i(row_values_i),
    .credit_o    (gold_credit),
    .row_valid_o (gold_valid),
    .row_pop_i   (row_pop_i),
    .row_o       (gold_row),
    .drained_o   (gold_drained)
  );

  alc_derm_sum_gate u_gate (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lsb_scale_i (lsb_scale_i),
    .limit_i     (limit_i),
    .extract_i   (extract_i),
    .pass_first_i(pass_first_i),
    .pass_final_i(pass_final_i),
    .pass_row_i  (pass_row_i),
    .row_values_i(row_values_i),
    .credit_o    (gate_credit),
    .row_valid_o (gate_valid),
    .row_pop_i   (row_pop_i),
    .row_o       (gate_row),
    .drained_o   (gate_drained)
  );

  // ==========================================================================
  // Rows written since power-up
  // ==========================================================================

  logic                 first_q = 1'b1;
  logic                 write_q;
  logic [RowIndexW-1:0] write_row_q;
  logic [     Rows-1:0] written_q = '0;

  // A row of a pass other than the last is written in the cycle after its
  // extract, as the unit writes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= extract_i && !pass_final_i;
    end
  end

  always_ff @(posedge clk_i) begin
    first_q     <= 1'b0;
    write_row_q <= pass_row_i;
    if (write_q) begin
      written_q[write_row_q] <= 1'b1;
    end
  end

  // ==========================================================================
  // Port rules
  // ==========================================================================

  // The run starts in reset.
  always_comb if (first_q) assume (!rst_ni);

  // A later pass reads only rows that are written. alc_derm_unpack runs every
  // pass of a chunk over the same rows and stalls one cycle after each pass,
  // so the write of its last row lands before the next pass reads it. The
  // RAM rows are not reset, so without this rule both copies would add
  // their own power-up contents.
  always_comb if (rst_ni && extract_i && !pass_first_i) assume (written_q[pass_row_i]);

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // row_o is compared only while row_valid_o is high, because the FIFO
  // entries are not reset either.
  always_comb begin
    if (!first_q) begin
      assert (gold_credit == gate_credit);
      assert (gold_valid == gate_valid);
      assert (gold_drained == gate_drained);
      if (gold_valid) assert (gold_row == gate_row);
    end
  end

`ifdef ROW64_COVER

  // read data added to a row of the last pass
  always_comb begin
    if (!first_q) begin
      cover (u_gold.x_valid_q && !u_gold.x_first_q && u_gold.x_final_q && u_gold.acc_rdata != '0);
    end
  end

`else

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================

  // control and row registers
  always_comb begin
    if (!first_q) begin
      assert (u_gold.x_valid_q == u_gate.x_valid_q);
      assert (u_gold.x_first_q == u_gate.x_first_q);
      assert (u_gold.x_final_q == u_gate.x_final_q);
      assert (u_gold.x_row_q == u_gate.x_row_q);
      assert (u_gold.x_values_q == u_gate.x_values_q);
      assert (u_gold.s1_valid_q == u_gate.s1_valid_q);
      assert (u_gold.s2_valid_q == u_gate.s2_valid_q);
      assert (u_gold.credit_q == u_gate.credit_q);
      assert (u_gold.u_row_fifo.wr_ptr_q == u_gate.u_row_fifo.wr_ptr_q);
      assert (u_gold.u_row_fifo.rd_ptr_q == u_gate.u_row_fifo.rd_ptr_q);
      assert (u_gold.u_row_fifo.count_q == u_gate.u_row_fifo.count_q);
      assert (write_q == (u_gold.x_valid_q && !u_gold.x_final_q));
      assert (write_row_q == u_gold.x_row_q);
    end
  end

  // read data where it is added
  always_comb begin
    if (!first_q && u_gold.x_valid_q && !u_gold.x_first_q) begin
      assert (u_gold.acc_rdata == u_gate.acc_rdata);
    end
  end

  // sums and scaled rows in flight
  always_comb begin
    if (!first_q && u_gold.s1_valid_q) begin
      assert (u_gold.s1_sum_q == u_gate.s1_sum_q);
    end
    if (!first_q && u_gold.s2_valid_q) begin
      assert (u_gold.s2_negative_q == u_gate.s2_negative_q);
      assert (u_gold.s2_large_q == u_gate.s2_large_q);
      assert (u_gold.s2_prod_q == u_gate.s2_prod_q);
    end
  end

  // FIFO pointers in range
  always_comb begin
    if (!first_q) begin
      assert (u_gold.u_row_fifo.rd_ptr_q < PtrW'(FifoDepth));
      assert (u_gold.u_row_fifo.wr_ptr_q < PtrW'(FifoDepth));
      assert (u_gold.u_row_fifo.count_q <= CreditW'(FifoDepth));
      assert ((PtrW + 1)'(u_gold.u_row_fifo.wr_ptr_q) ==
              (PtrW + 1)'(u_gold.u_row_fifo.rd_ptr_q) + (PtrW + 1)'(u_gold.u_row_fifo.count_q) ||
              (PtrW + 1)'(u_gold.u_row_fifo.wr_ptr_q) + (PtrW + 1)'(FifoDepth) ==
              (PtrW + 1)'(u_gold.u_row_fifo.rd_ptr_q) + (PtrW + 1)'(u_gold.u_row_fifo.count_q));
    end
  end

  // FIFO entries that hold a row
  for (genvar entry = 0; entry < FifoDepth; entry++) begin : g_fifo
    logic [PtrW-1:0] offset;

    assign offset = (PtrW'(entry) >= u_gold.u_row_fifo.rd_ptr_q) ?
                    PtrW'(entry) - u_gold.u_row_fifo.rd_ptr_q :
                    PtrW'(entry) + PtrW'(FifoDepth) - u_gold.u_row_fifo.rd_ptr_q;

    always_comb begin
      if (!first_q && CreditW'(offset) < u_gold.u_row_fifo.count_q) begin
        assert (u_gold.u_row_fifo.mem_q[entry] == u_gate.u_row_fifo.mem_q[entry]);
      end
    end
  end

  // accumulator rows written since power-up
  always_comb if (first_q) assert (written_q == '0);

  for (genvar row = 0; row < Rows; row++) begin : g_rows
    always_comb begin
      if (!first_q && written_q[row]) begin
        assert (u_gold.u_acc_ram.g_flops.mem_q[row] == u_gate.u_acc_ram.g_flops.mem_q[row]);
      end
    end
  end

`endif

endmodule
