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
  input  logic                        begin_i,
  input  logic                        last_i,
  input  logic                        stop_i,
  input  logic                        write_i,
  input  logic                        trail_i,
  input  logic                        window64_i,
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

  // A pass is armed when its half-iteration starts and begins once the pass
  // before it has ended. Decoder 1 writes its windows in ascending order, so
  // every row below the last complete window is final and the pass follows
  // the writes. Decoder 2 writes in interleaved order, so its rows are read
  // only after the last write. The last row of every pass waits for the
  // cycle after last_i, so the result comes once the next half-iteration
  // has started, where the control expects it.
  logic                      armed_q;
  logic                      run_q;
  logic                      complete_q;
  logic                      start;
  logic                      pipe_busy;
  logic                      reading;
  logic       [RowWidth-1:0] row_q;
  alc_count_t                left_q;
  logic                      last_row;
  count_t                    row_count;
  alc_count_t                written_q;
  alc_count_t                front_q;
  alc_count_t                window_mask;

  assign start       = armed_q && !pipe_busy && (table_left_q == '0);
  assign last_row    = (left_q <= alc_count_t'(ROW_COUPLES));
  assign reading     = run_q && (complete_q || (!last_row && (alc_count_t'(row_q) < front_q)));
  assign row_count   = last_row ? count_t'({left_q, 1'b0}) : count_t'(RowBits);
  assign window_mask = window64_i ? ~alc_count_t'(63) : ~alc_count_t'(31);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      run_q      <= 1'b0;
      complete_q <= 1'b0;
      row_q      <= '0;
      left_q     <= '0;
    end else if (stop_i) begin
      armed_q    <= 1'b0;
      run_q      <= 1'b0;
      complete_q <= 1'b0;
      row_q      <= '0;
    end else begin
      if (begin_i) begin
        armed_q <= 1'b1;
      end else if (start) begin
        armed_q <= 1'b0;
      end

      if (last_i) begin
        complete_q <= 1'b1;
      end else if (reading && last_row) begin
        complete_q <= 1'b0;
      end

      if (start) begin
        run_q  <= 1'b1;
        left_q <= n_i;
      end else if (reading && last_row) begin
        run_q <= 1'b0;
        row_q <= '0;
      end else if (reading) begin
        row_q  <= row_q + 1'b1;
        left_q <= left_q - alc_count_t'(ROW_COUPLES);
      end
    end
  end

  // write front in rows, decoder 1 only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      front_q   <= '0;
    end else begin
      if (begin_i) begin
        written_q <= '0;
      end else if (write_i) begin
        written_q <= written_q + 1'b1;
      end
      front_q <= trail_i ? ((written_q & window_mask) >> $clog2(ROW_COUPLES)) : '0;
    end
  end

  assign rd_o  = reading;
  assign row_o = row_q;

  // ==========================================================================
  // Data register
  // ==========================================================================

  // The RAM output is registered before the CRC step, with the bits past
  // the block cleared and the size of each part decoded one-hot in couples,
  // so the selects of the step come straight from flops.
  logic                     read_valid_q;
  logic                     read_last_q;
  count_t                   read_count_q;
  logic                     data_valid_q;
  logic                     data_last_q;
  logic                     sum_last_q;
  logic   [PartCouples-1:0] part_size_q  [Parts];
  logic   [      Parts-1:0] part_empty_q;
  logic   [    RowBits-1:0] data_q;
  logic                     done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_count_q <= '0;
      data_valid_q <= 1'b0;
      data_last_q  <= 1'b0;
      sum_last_q   <= 1'b0;
      part_size_q  <= '{default: '0};
      part_empty_q <= '0;
      data_q       <= '0;
      done_q       <= 1'b0;
    end else if (stop_i) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      data_valid_q <= 1'b0;
      data_last_q  <= 1'b0;
      sum_last_q   <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      read_valid_q <= reading;
      read_last_q  <= reading && last_row;
      read_count_q <= row_count;
      data_valid_q <= read_valid_q;
      data_last_q  <= read_valid_q && read_last_q;
      sum_last_q   <= data_valid_q && data_last_q;
      done_q       <= sum_last_q;
      if (read_valid_q) begin
        for (int unsigned part = 0; part < Parts; part++) begin
          part_empty_q[part] <= (read_count_q <= count_t'(part * StepBits));
          for (int unsigned couples = 1; couples < PartCouples; couples++) begin
            part_size_q[part][couples-1] <=
                (read_count_q == count_t'(part * StepBits + 2 * couples));
          end
          part_size_q[part][PartCouples-1] <= (read_count_q >= count_t'((part + 1) * StepBits));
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
  crc_t                reg_q;
  logic                pass_q;
  crc_t                reg_d;
  crc_t                merged;
  crc_t                shifted;
  logic [StepBits-1:0] feedback;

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
      if ((part > 0) && part_empty_q[part]) begin
        shifted = merged;
      end
      for (int unsigned couples = 1; couples <= PartCouples; couples++) begin
        if (part_size_q[part][couples-1]) begin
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

  // The zero test takes a cycle of its own after the last row, which keeps
  // it off the step, and its verdict is registered, which keeps it off the
  // cancel path into the SISO and the decision RAMs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_q  <= '0;
      pass_q <= 1'b0;
    end else if (start) begin
      reg_q  <= init_q;
      pass_q <= 1'b0;
    end else begin
      if (data_valid_q) begin
        reg_q <= reg_d;
      end
      if (sum_last_q) begin
        pass_q <= (reg_q == '0);
      end
    end
  end

  // The hold runs from the cycle after last_i to the cycle the result is
  // known, which is the cycle a cancel would be issued. It comes from a flop
  // alone, and alc_siso has emitted its last result by last_i, so there is
  // nothing to hold in that cycle.
  logic hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if (stop_i || sum_last_q) begin
      hold_q <= 1'b0;
    end else if (last_i) begin
      hold_q <= 1'b1;
    end
  end

  assign pipe_busy = run_q || read_valid_q || data_valid_q || sum_last_q || done_q;
  assign busy_o    = armed_q || pipe_busy;
  assign hold_o = hold_q;
  assign done_o = done_q;
  assign pass_o = pass_q && enabled_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_crc_row_width, RowBits <= ALC_CRC_W)
  `ALC_ASSERT(a_crc_row_parts, RowBits % StepBits == 0)
  `ALC_ASSERT(a_crc_row_window, 32 % ROW_COUPLES == 0)
  `ALC_ASSERT_IMPLY(a_crc_begin_once, begin_i, !armed_q)
  `ALC_ASSERT_IMPLY(a_crc_last_owner, last_i, (armed_q || run_q) && !complete_q)
  `ALC_ASSERT_IMPLY(a_crc_pass_length, start, n_i != '0)
  `ALC_ASSERT_IMPLY(a_crc_table_ready, reading, table_left_q == '0)
  `ALC_ASSERT_IMPLY(a_crc_len_range, setup_i, cfg_i.len <= ALC_CRC_LEN_W'(ALC_CRC_W))
  `ALC_ASSERT_IMPLY(a_crc_setup_idle, setup_i, !run_q && !read_valid_q && !data_valid_q)
  `ALC_ASSERT(a_crc_start_alone, !(start && data_valid_q))
  `ALC_ASSERT_IMPLY(a_crc_last_complete, reading && last_row, complete_q)
  `ALC_ASSERT_IMPLY(a_crc_done_held, done_q, !hold_q && $past(hold_q))
  `ALC_ASSERT_IMPLY(a_crc_size_onehot, data_valid_q, $onehot(part_size_q[0]))
  `ALC_ASSERT_IMPLY(a_crc_pass_rows, rd_o, int'(row_o) < (MAX_COUPLES / ROW_COUPLES))
  `ALC_ASSERT_KNOWN(a_crc_pass_known, {busy_o, hold_o, done_o})

  for (genvar part = 0; part < Parts; part++) begin : g_part_check
    `ALC_ASSERT_IMPLY(a_crc_part_onehot, data_valid_q, $onehot0(part_size_q[part]))
    `ALC_ASSERT_IMPLY(a_crc_part_empty, data_valid_q,
                      part_empty_q[part] == (part_size_q[part] == '0))
  end

endmodule
