// ============================================================================
// alc_core_crc.sv : CRC pass over the decision buffer
// ============================================================================

`include "alc_assert.svh"

// The register is kept left-aligned in 32 bits, so every length from 0 to 32
// shares one update with the feedback taken from bit 31.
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
  input  logic                        setup_i,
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
  localparam int unsigned StepBits = 8;
  localparam int unsigned Parts = RowBits / StepBits;
  localparam int unsigned PartCouples = StepBits / 2;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [ALC_CRC_W-1:0] crc_t;

  // ==========================================================================
  // Polynomial table
  // ==========================================================================

  // Entry i is the register after i + 1 steps from the top bit alone, which
  // is what a feedback with i steps left in a part of the row adds. The
  // table is built one entry per cycle when a job starts decoding, well
  // before its first pass.
  logic   [ALC_CRC_LEN_W-1:0] pad;
  crc_t                       poly_q;
  crc_t                       init_q;
  logic                       enabled_q;
  count_t                     table_left_q;
  crc_t                       table_next;
  crc_t                       table_q      [StepBits];

  assign pad = ALC_CRC_LEN_W'(ALC_CRC_W) - cfg_i.len;

  always_comb begin
    if (table_left_q == count_t'(StepBits)) begin
      table_next = poly_q;
    end else begin
      table_next = table_q[StepBits-1] << 1;
      if (table_q[StepBits-1][ALC_CRC_W-1]) begin
        table_next = table_next ^ poly_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poly_q       <= '0;
      init_q       <= '0;
      enabled_q    <= 1'b0;
      table_left_q <= '0;
    end else if (setup_i) begin
      poly_q       <= cfg_i.poly << pad;
      init_q       <= cfg_i.init << pad;
      enabled_q    <= (cfg_i.len != '0);
      table_left_q <= count_t'(StepBits);
    end else if (table_left_q != '0) begin
      table_left_q <= table_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_left_q != '0) begin
      for (int unsigned entry = 0; entry + 1 < StepBits; entry++) begin
        table_q[entry] <= table_q[entry+1];
      end
      table_q[StepBits-1] <= table_next;
    end
  end

  // ==========================================================================
  // Row reads
  // ==========================================================================

  // Row 0 is read in the start cycle, which the caller issues only once
  // every decision write has landed. The row counter returns to zero after
  // every pass, so the row address comes straight from a flop.
  logic                      run_q;
  logic                      reading;
  logic       [RowWidth-1:0] row_q;
  alc_count_t                left_q;
  alc_count_t                left;
  logic                      last_row;
  count_t                    row_count;

  assign reading   = start_i || run_q;
  assign left      = start_i ? n_i : left_q;
  assign last_row  = (left <= alc_count_t'(ROW_COUPLES));
  assign row_count = last_row ? count_t'({left, 1'b0}) : count_t'(RowBits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      row_q  <= '0;
      left_q <= '0;
    end else if (stop_i || (reading && last_row)) begin
      run_q <= 1'b0;
      row_q <= '0;
    end else if (reading) begin
      run_q  <= 1'b1;
      row_q  <= row_q + 1'b1;
      left_q <= left - alc_count_t'(ROW_COUPLES);
    end
  end

  assign rd_o  = reading;
  assign row_o = row_q;

  // ==========================================================================
  // Data register
  // ==========================================================================

  // The RAM output is registered before the CRC step, with the bits past
  // the block cleared and the row size decoded one-hot in couples.
  logic                     read_valid_q;
  logic                     read_last_q;
  count_t                   read_count_q;
  logic                     data_valid_q;
  logic                     data_last_q;
  logic   [ROW_COUPLES-1:0] data_size_q;
  logic   [    RowBits-1:0] data_q;
  logic                     done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_count_q <= '0;
      data_valid_q <= 1'b0;
      data_last_q  <= 1'b0;
      data_size_q  <= '0;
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
        for (int unsigned couples = 1; couples <= ROW_COUPLES; couples++) begin
          data_size_q[couples-1] <= (read_count_q == count_t'(2 * couples));
        end
        for (int unsigned bit_index = 0; bit_index < RowBits; bit_index++) begin
          data_q[bit_index] <= rdata_i[bit_index] && (bit_index < int'(read_count_q));
        end
      end
    end
  end

  // ==========================================================================
  // CRC step
  // ==========================================================================

  // Bit j of a row (j = 0 first) enters the register at bit 31 - j, which
  // it reaches in step j. The row is taken in parts of StepBits bits, one
  // after the other in the same cycle. A part of k bits shifts the register
  // by k and adds table entry k - 1 - j for every set bit 31 - j, so each
  // part is one level of selects and a (StepBits + 1)-input exclusive-or per
  // bit. The parts past the end of a short last row are empty.
  crc_t                   reg_q;
  logic                   pass_q;
  crc_t                   reg_d;
  crc_t                   merged;
  crc_t                   shifted;
  logic [   StepBits-1:0] feedback;
  logic [PartCouples-1:0] part_size[Parts];

  // part sizes, one-hot in couples
  always_comb begin
    for (int unsigned part = 0; part < Parts; part++) begin
      part_size[part] = '0;
      for (int unsigned couples = 1; couples <= ROW_COUPLES; couples++) begin
        if (couples > part * PartCouples) begin
          if (couples - part * PartCouples >= PartCouples) begin
            part_size[part][PartCouples-1] |= data_size_q[couples-1];
          end else begin
            part_size[part][couples-part*PartCouples-1] |= data_size_q[couples-1];
          end
        end
      end
    end
  end

  always_comb begin
    reg_d = reg_q;
    for (int unsigned part = 0; part < Parts; part++) begin
      merged = reg_d;
      for (int unsigned bit_index = 0; bit_index < StepBits; bit_index++) begin
        merged[ALC_CRC_W-1-bit_index] =
            merged[ALC_CRC_W-1-bit_index] ^ data_q[part*StepBits+bit_index];
      end

      shifted  = '0;
      feedback = '0;
      if ((part > 0) && (part_size[part] == '0)) begin
        shifted = merged;
      end
      for (int unsigned couples = 1; couples <= PartCouples; couples++) begin
        if (part_size[part][couples-1]) begin
          shifted = shifted | (merged << (2 * couples));
          for (int unsigned entry = 0; entry < 2 * couples; entry++) begin
            feedback[entry] = feedback[entry] | merged[ALC_CRC_W-2*couples+entry];
          end
        end
      end

      reg_d = shifted;
      for (int unsigned entry = 0; entry < StepBits; entry++) begin
        if (feedback[entry]) begin
          reg_d = reg_d ^ table_q[entry];
        end
      end
    end
  end

  // The verdict is registered with the register itself, which keeps the
  // zero test off the cancel path into the SISO and the decision RAMs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_q  <= '0;
      pass_q <= 1'b0;
    end else if (start_i) begin
      reg_q  <= init_q;
      pass_q <= 1'b0;
    end else if (data_valid_q) begin
      reg_q  <= reg_d;
      pass_q <= (reg_d == '0);
    end
  end

  // The hold ends in the cycle the result is known, which is the cycle a
  // cancel would be issued. It starts the cycle after start_i, so it comes
  // from flops alone. alc_siso has emitted its last result by start_i, so
  // there is nothing to hold in that cycle.
  assign busy_o = run_q || read_valid_q || data_valid_q || done_q;
  assign hold_o = run_q || read_valid_q || data_valid_q;
  assign done_o = done_q;
  assign pass_o = pass_q && enabled_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_crc_row_width, RowBits <= ALC_CRC_W)
  `ALC_ASSERT(a_crc_row_parts, RowBits % StepBits == 0)
  `ALC_ASSERT_IMPLY(a_crc_pass_idle, start_i, !busy_o)
  `ALC_ASSERT_IMPLY(a_crc_pass_length, start_i, n_i != '0)
  `ALC_ASSERT_IMPLY(a_crc_table_ready, start_i, table_left_q == '0)
  `ALC_ASSERT_IMPLY(a_crc_len_range, setup_i, cfg_i.len <= ALC_CRC_LEN_W'(ALC_CRC_W))
  `ALC_ASSERT_IMPLY(a_crc_setup_idle, setup_i, !busy_o)
  `ALC_ASSERT(a_crc_start_alone, !(start_i && data_valid_q))
  `ALC_ASSERT_IMPLY(a_crc_size_onehot, data_valid_q, $onehot(data_size_q))
  `ALC_ASSERT_IMPLY(a_crc_pass_rows, rd_o, int'(row_o) < (MAX_COUPLES / ROW_COUPLES))
  `ALC_ASSERT_KNOWN(a_crc_pass_known, {busy_o, done_o})

endmodule
