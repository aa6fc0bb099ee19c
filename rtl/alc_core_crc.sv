// ============================================================================
// alc_core_crc.sv : CRC pass over the decision buffer
// ============================================================================

`include "alc_assert.svh"

module alc_core_crc
  import alc_pkg::*;
#(
  parameter int unsigned MAX_COUPLES = 2048,
  parameter int unsigned ROW_COUPLES = 8,
  localparam int unsigned RowWidth = $clog2(MAX_COUPLES / ROW_COUPLES),
  localparam int unsigned RowBits = 2 * ROW_COUPLES
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        start_i,
  input  logic                        stop_i,
  input  alc_count_t                  n_i,
  input  alc_crc_cfg_t                cfg_i,
  output logic                        rd_o,
  output logic         [RowWidth-1:0] row_o,
  input  logic         [ RowBits-1:0] rdata_i,
  output logic                        busy_o,
  output logic                        hold_o,
  output logic                        done_o,
  output logic                        pass_o
);

  localparam int unsigned CountWidth = $clog2(RowBits + 1);

  typedef logic [CountWidth-1:0] count_t;

  // ==========================================================================
  // Row reads
  // ==========================================================================

  // Row 0 is read in the start cycle, which the caller issues only once
  // every decision write has landed.
  logic                      run_q;
  logic                      reading;
  logic       [RowWidth-1:0] row_q;
  logic       [RowWidth-1:0] row;
  alc_count_t                left_q;
  alc_count_t                left;
  logic                      last_row;
  count_t                    row_count;

  assign reading   = (start_i || run_q) && !stop_i;
  assign row       = start_i ? '0 : row_q;
  assign left      = start_i ? n_i : left_q;
  assign last_row  = (left <= alc_count_t'(ROW_COUPLES));
  assign row_count = last_row ? count_t'({left, 1'b0}) : count_t'(RowBits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      row_q  <= '0;
      left_q <= '0;
    end else if (stop_i) begin
      run_q <= 1'b0;
    end else if (reading) begin
      run_q  <= !last_row;
      row_q  <= row + 1'b1;
      left_q <= left - alc_count_t'(ROW_COUPLES);
    end
  end

  assign rd_o  = reading;
  assign row_o = row;

  // ==========================================================================
  // Data register and CRC step
  // ==========================================================================

  // The RAM output is registered before the CRC step, which keeps the bank
  // select and the unrolled register update in separate cycles.
  logic                 read_valid_q;
  logic                 read_last_q;
  count_t               read_count_q;
  logic                 data_valid_q;
  logic                 data_last_q;
  count_t               data_count_q;
  logic   [RowBits-1:0] data_q;
  logic                 done_q;
  logic                 crc_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_count_q <= '0;
      data_valid_q <= 1'b0;
      data_last_q  <= 1'b0;
      data_count_q <= '0;
      data_q       <= '0;
      done_q       <= 1'b0;
    end else if (stop_i) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      data_valid_q <= 1'b0;
      data_last_q  <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      read_valid_q <= reading;
      read_last_q  <= reading && last_row;
      read_count_q <= row_count;
      data_valid_q <= read_valid_q;
      data_last_q  <= read_valid_q && read_last_q;
      done_q       <= data_valid_q && data_last_q;
      if (read_valid_q) begin
        data_count_q <= read_count_q;
        data_q       <= rdata_i;
      end
    end
  end

  alc_crc #(
    .BITS(RowBits)
  ) u_crc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .cfg_i  (cfg_i),
    .start_i(start_i),
    .valid_i(data_valid_q),
    .data_i (data_q),
    .count_i(data_count_q),
    // the register value itself is reported by alc_out
    // verilator lint_off PINCONNECTEMPTY
    .crc_o  (),
    // verilator lint_on PINCONNECTEMPTY
    .pass_o (crc_pass)
  );

  // The hold ends in the cycle the result is known, which is the cycle a
  // cancel would be issued.
  assign busy_o = run_q || read_valid_q || data_valid_q || done_q;
  assign hold_o = start_i || run_q || read_valid_q || data_valid_q;
  assign done_o = done_q;
  assign pass_o = crc_pass && (cfg_i.len != '0);

  `ALC_ASSERT_IMPLY(a_crc_pass_idle, start_i, !busy_o)
  `ALC_ASSERT_IMPLY(a_crc_pass_length, start_i, n_i != '0)
  `ALC_ASSERT_IMPLY(a_crc_pass_rows, rd_o, int'(row) < (MAX_COUPLES / ROW_COUPLES))
  `ALC_ASSERT_KNOWN(a_crc_pass_known, {busy_o, done_o})

endmodule
