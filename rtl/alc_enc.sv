// ============================================================================
// alc_enc.sv : tail-biting re-encoder, pass 2 and channel errors
// ============================================================================

`include "alc_assert.svh"

module alc_enc
  import alc_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // drain port of alc_core
  input  logic                                 drain_valid_i,
  output logic                                 drain_ready_o,
  input  alc_drain_ctx_t                       drain_ctx_i,
  input  alc_status_e                          drain_status_i,
  input  logic           [     ALC_HALF_W-1:0] drain_half_iters_i,
  input  logic                                 drain_last_dec2_i,
  output logic                                 drain_rd_o,
  output alc_index_t                           drain_nat_addr_o,
  output alc_index_t                           drain_int_addr_o,
  input  logic           [                1:0] drain_nat_dec_i,
  input  logic           [                1:0] drain_int_dec_i,
  input  alc_sys_word_t                        drain_sys_i,
  input  alc_par2_word_t                       drain_par2_i,
  input  logic                                 drain_done_i,
  // pass 1 results of alc_enc_acc for the draining half
  input  logic                                 lookup_hit_i,
  input  logic           [    ALC_STATE_W-1:0] lookup_s0n1_i,
  input  logic           [    ALC_STATE_W-1:0] lookup_s0n2_i,
  input  logic                                 lookup_dec2_i,
  input  logic                                 lookup_busy_i,
  output logic                                 lookup_release_o,
  // job towards alc_out
  output logic                                 job_valid_o,
  input  logic                                 job_ready_i,
  output alc_status_e                          job_status_o,
  output logic           [     ALC_HALF_W-1:0] job_half_iters_o,
  output logic                                 job_write_o,
  // couples towards alc_out
  output logic                                 cpl_valid_o,
  input  logic                                 cpl_ready_i,
  output logic           [                1:0] cpl_dec_o,
  output logic           [ALC_NUM_STREAMS-1:0] cpl_code_o,
  output logic           [ALC_NUM_STREAMS-1:0] cpl_code_en_o,
  output logic                                 cpl_last_o,
  // job summary towards alc_out
  output logic                                 sum_valid_o,
  input  logic                                 sum_ready_i,
  output logic                                 sum_end_err_o,
  output logic           [   ALC_ERRCNT_W-1:0] sum_chan_errors_o,
  // abort of the draining job
  input  logic                                 abort_i
);

  localparam int unsigned NumPowers = ALC_MAX_PERIOD;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  typedef logic [ALC_STATE_W-1:0][ALC_STATE_W-1:0] matrix_t;
  typedef matrix_t [NumPowers-1:0] powers_t;

  typedef enum logic [2:0] {
    EN_IDLE,
    EN_JOB,
    EN_PASS1,
    EN_PASS1_WAIT,
    EN_PASS2,
    EN_PASS2_WAIT,
    EN_SUM,
    EN_WAIT
  } state_e;

  typedef struct packed {
    logic                       last;
    logic [ALC_NUM_STREAMS-1:0] code_en;
    logic [ALC_NUM_STREAMS-1:0] code;
    logic [1:0]                 dec;
  } couple_t;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  state_e                            state_q;
  // The ids, addresses and CRC fields are read by alc_out alone.
  // verilator lint_off UNUSEDSIGNAL
  alc_drain_ctx_t                    ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic                              reenc;
  logic                              pass1_q;
  logic           [ ALC_STATE_W-1:0] s0n1_q;
  logic           [ ALC_STATE_W-1:0] s0n2_q;
  logic           [ ALC_STATE_W-1:0] circ1_q;
  logic           [ ALC_STATE_W-1:0] circ2_q;
  logic           [ ALC_STATE_W-1:0] state1_q;
  logic           [ ALC_STATE_W-1:0] state2_q;
  logic                              end_err_q;
  logic           [ALC_ERRCNT_W-1:0] errors_q;
  logic                              perm_start_q;

  logic                              take;
  logic                              decoded;

  assign take = drain_valid_i && drain_ready_o;

  // The job fields and status are read from the drain port, whose half
  // alc_core keeps in DRAINING from the take until drain_done_i. They are
  // not copied.
  assign ctx = drain_ctx_i;

  assign decoded = (drain_status_i == ALC_ST_OK) || (drain_status_i == ALC_ST_NOT_CONVERGED);
  assign reenc = (ctx.reenc_mode != ALC_REENC_OFF);

  assign drain_ready_o = (state_q == EN_IDLE) && !lookup_busy_i;
  assign lookup_release_o = take;

  // ==========================================================================
  // Read stream
  // ==========================================================================

  logic                             perm_valid;
  alc_index_t                       perm_pos;
  alc_index_t                       perm_addr;
  logic                             perm_swap;
  logic       [      ALC_RES_W-1:0] perm_pos_res;
  logic                             issue;
  logic                             issue_last;
  logic                             issue_done_q;
  logic       [   ALC_PERIOD_W-1:0] mask_phase_q;
  logic       [ALC_NUM_STREAMS-1:0] transmit;
  logic       [     FifoCountW-1:0] fifo_count;
  logic                             room;
  logic                             passing;

  logic                             m1_valid_q;
  logic                             m1_swap_q;
  logic                             m1_last_q;
  logic       [      ALC_RES_W-1:0] m1_res_q;
  logic       [ALC_NUM_STREAMS-1:0] m1_transmit_q;
  logic                             m2_valid_q;
  logic                             m2_swap_q;
  logic                             m2_last_q;
  logic       [      ALC_RES_W-1:0] m2_res_q;
  logic       [ALC_NUM_STREAMS-1:0] m2_transmit_q;

  alc_perm u_perm (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (perm_start_q),
    .start_pos_i('0),
    .cfg_i      (ctx.perm),
    .n_i        (ctx.n_couples),
    .swap_en_i  (ctx.code.swap_en),
    .period_i   (ctx.code.period),
    .step_i     (issue),
    .valid_o    (perm_valid),
    .pos_o      (perm_pos),
    .addr_o     (perm_addr),
    .swap_o     (perm_swap),
    .pos_res_o  (perm_pos_res),
    // verilator lint_off PINCONNECTEMPTY
    .addr_res_o ()
    // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    for (int unsigned lane = 0; lane < ALC_NUM_STREAMS; lane++) begin
      transmit[lane] = ctx.mask.pattern[lane][mask_phase_q[4:0]];
    end
  end

  assign passing = (state_q == EN_PASS1) || (state_q == EN_PASS2);
  assign room       = (state_q == EN_PASS1) ||
                      (32'(fifo_count) + 32'(m1_valid_q) + 32'(m2_valid_q) < FifoDepth);
  assign issue = passing && !abort_i && !issue_done_q && perm_valid && !perm_start_q && room;
  assign issue_last = (ALC_COUNT_W'(perm_pos) == ctx.n_couples - 1'b1);

  assign drain_rd_o = issue;
  assign drain_nat_addr_o = perm_pos;
  assign drain_int_addr_o = perm_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_done_q  <= 1'b0;
      mask_phase_q  <= '0;
      m1_valid_q    <= 1'b0;
      m1_swap_q     <= 1'b0;
      m1_last_q     <= 1'b0;
      m1_res_q      <= '0;
      m1_transmit_q <= '0;
      m2_valid_q    <= 1'b0;
      m2_swap_q     <= 1'b0;
      m2_last_q     <= 1'b0;
      m2_res_q      <= '0;
      m2_transmit_q <= '0;
    end else begin
      if (perm_start_q) begin
        issue_done_q <= 1'b0;
        mask_phase_q <= '0;
      end else if (issue) begin
        issue_done_q <= issue_last;
        mask_phase_q <= (mask_phase_q == ctx.mask.period - 1'b1) ? '0 : mask_phase_q + 1'b1;
      end
      m1_valid_q    <= issue;
      m1_swap_q     <= perm_swap;
      m1_last_q     <= issue_last;
      m1_res_q      <= perm_pos_res;
      m1_transmit_q <= transmit;
      m2_valid_q    <= m1_valid_q;
      m2_swap_q     <= m1_swap_q;
      m2_last_q     <= m1_last_q;
      m2_res_q      <= m1_res_q;
      m2_transmit_q <= m1_transmit_q;
    end
  end

  // ==========================================================================
  // Pass 1 of the interleaved encoder
  // ==========================================================================

  powers_t                   power;
  logic    [ALC_STATE_W-1:0] acc1_q;
  logic    [ALC_STATE_W-1:0] acc2_q;
  logic    [            1:0] couple2;
  logic    [ALC_STATE_W-1:0] term1;
  logic    [ALC_STATE_W-1:0] term2;
  logic    [  ALC_RES_W-1:0] exponent;

  // Column c of power e is G^e applied to unit vector c. Each bit depends
  // on the three feedback taps only, so the powers are formed without flops.
  function automatic powers_t powers_of(input logic [ALC_STATE_W-1:0] fb_taps);
    powers_t                   result;
    logic    [ALC_STATE_W-1:0] vector;
    for (int unsigned column = 0; column < ALC_STATE_W; column++) begin
      vector = ALC_STATE_W'(1) << column;
      for (int unsigned step = 0; step < NumPowers; step++) begin
        result[step][column] = vector;
        vector               = alc_next_state(vector, 2'b00, fb_taps);
      end
    end
    return result;
  endfunction

  assign power = powers_of(ctx.code.fb_taps);

  function automatic logic [ALC_STATE_W-1:0] apply(input matrix_t matrix, input logic [1:0] couple);
    logic [ALC_STATE_W-1:0] vector;
    logic [ALC_STATE_W-1:0] result;
    vector = {couple[1] ^ couple[0], couple[0], couple[0]};
    result = '0;
    for (int unsigned column = 0; column < ALC_STATE_W; column++) begin
      if (vector[column]) begin
        result = result ^ matrix[column];
      end
    end
    return result;
  endfunction

  // (N - 1 - i) mod p
  always_comb begin
    logic [ALC_RES_W:0] value;
    value = {1'b0, ctx.perm.n_mod_p} + {1'b0, ctx.code.period} - (ALC_RES_W + 1)'(1) -
            {1'b0, m2_res_q};
    if (value >= {1'b0, ctx.code.period}) begin
      value = value - {1'b0, ctx.code.period};
    end
    exponent = value[ALC_RES_W-1:0];
  end

  assign couple2 = m2_swap_q ? {drain_int_dec_i[0], drain_int_dec_i[1]} : drain_int_dec_i;
  assign term1   = apply(power[exponent], drain_nat_dec_i);
  assign term2   = apply(power[exponent], couple2);

  // ==========================================================================
  // Pass 2
  // ==========================================================================

  logic    [ALC_NUM_STREAMS-1:0] code;
  logic    [ALC_NUM_STREAMS-1:0] signs;
  logic    [ALC_NUM_STREAMS-1:0] mismatch;
  logic                          mismatch_valid_q;
  logic    [ALC_NUM_STREAMS-1:0] mismatch_q;
  logic    [                2:0] mismatch_count;
  couple_t                       couple_in;
  couple_t                       couple_out;
  logic                          pass2_beat;

  assign pass2_beat = m2_valid_q && (state_q inside {EN_PASS2, EN_PASS2_WAIT});

  assign code[ALC_STREAM_A] = drain_nat_dec_i[1];
  assign code[ALC_STREAM_B] = drain_nat_dec_i[0];
  assign code[ALC_STREAM_Y1] = alc_parity(
    state1_q, drain_nat_dec_i, ctx.code.fb_taps, ctx.code.y_taps
  );
  assign code[ALC_STREAM_W1] = alc_parity(
    state1_q, drain_nat_dec_i, ctx.code.fb_taps, ctx.code.w_taps
  );
  assign code[ALC_STREAM_Y2] = alc_parity(state2_q, couple2, ctx.code.fb_taps, ctx.code.y_taps);
  assign code[ALC_STREAM_W2] = alc_parity(state2_q, couple2, ctx.code.fb_taps, ctx.code.w_taps);

  assign signs[ALC_STREAM_A] = drain_sys_i.a[ALC_CHAN_W-1];
  assign signs[ALC_STREAM_B] = drain_sys_i.b[ALC_CHAN_W-1];
  assign signs[ALC_STREAM_Y1] = drain_sys_i.y1[ALC_CHAN_W-1];
  assign signs[ALC_STREAM_W1] = drain_sys_i.w1[ALC_CHAN_W-1];
  assign signs[ALC_STREAM_Y2] = drain_par2_i.y2[ALC_CHAN_W-1];
  assign signs[ALC_STREAM_W2] = drain_par2_i.w2[ALC_CHAN_W-1];

  assign mismatch = (code ^ signs) & m2_transmit_q;

  // The mismatches are registered before they are counted, because the
  // LLR signs arrive late from the pair select of the input RAMs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_valid_q <= 1'b0;
      mismatch_q       <= '0;
    end else begin
      mismatch_valid_q <= pass2_beat && reenc;
      mismatch_q       <= mismatch;
    end
  end

  always_comb begin
    mismatch_count = '0;
    for (int unsigned lane = 0; lane < ALC_NUM_STREAMS; lane++) begin
      mismatch_count = mismatch_count + 3'(mismatch_q[lane]);
    end
  end

  always_comb begin
    couple_in.dec  = drain_nat_dec_i;
    couple_in.code = code;
    couple_in.last = m2_last_q;
    unique case (ctx.reenc_mode)
      ALC_REENC_MOTHER:   couple_in.code_en = '1;
      ALC_REENC_PUNCTURE: couple_in.code_en = m2_transmit_q;
      default:            couple_in.code_en = '0;
    endcase
  end

  alc_fifo #(
    .WIDTH($bits(couple_t)),
    .DEPTH(FifoDepth)
  ) u_couple_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (pass2_beat),
    // verilator lint_off PINCONNECTEMPTY
    .in_ready_o (),
    // verilator lint_on PINCONNECTEMPTY
    .in_data_i  (couple_in),
    .out_valid_o(cpl_valid_o),
    .out_ready_i(cpl_ready_i),
    .out_data_o (couple_out),
    .count_o    (fifo_count)
  );

  assign cpl_dec_o     = couple_out.dec;
  assign cpl_code_o    = couple_out.code;
  assign cpl_code_en_o = couple_out.code_en;
  assign cpl_last_o    = couple_out.last;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= EN_IDLE;
      pass1_q      <= 1'b0;
      s0n1_q       <= '0;
      s0n2_q       <= '0;
      circ1_q      <= '0;
      circ2_q      <= '0;
      state1_q     <= '0;
      state2_q     <= '0;
      acc1_q       <= '0;
      acc2_q       <= '0;
      end_err_q    <= 1'b0;
      errors_q     <= '0;
      perm_start_q <= 1'b0;
    end else begin
      perm_start_q <= 1'b0;
      unique case (state_q)
        EN_IDLE: begin
          if (take) begin
            pass1_q      <= !lookup_hit_i || !lookup_dec2_i || !drain_last_dec2_i;
            s0n1_q       <= lookup_s0n1_i;
            s0n2_q       <= lookup_s0n2_i;
            acc1_q       <= '0;
            acc2_q       <= '0;
            end_err_q    <= 1'b0;
            errors_q     <= '0;
            perm_start_q <= 1'b1;
            state_q      <= EN_JOB;
          end
        end

        EN_JOB: begin
          if (job_ready_i) begin
            if (!decoded) begin
              state_q <= EN_SUM;
            end else if (pass1_q && reenc) begin
              state_q <= EN_PASS1;
            end else begin
              circ1_q  <= ctx.circ_row[s0n1_q];
              circ2_q  <= ctx.circ_row[s0n2_q];
              state1_q <= ctx.circ_row[s0n1_q];
              state2_q <= ctx.circ_row[s0n2_q];
              state_q  <= EN_PASS2;
            end
          end
        end

        EN_PASS1, EN_PASS1_WAIT: begin
          if (m2_valid_q) begin
            acc1_q <= acc1_q ^ term1;
            acc2_q <= acc2_q ^ term2;
          end
          if (issue && issue_last) begin
            state_q <= EN_PASS1_WAIT;
          end
          if ((state_q == EN_PASS1_WAIT) && m2_valid_q && m2_last_q) begin
            circ1_q      <= ctx.circ_row[acc1_q^term1];
            circ2_q      <= ctx.circ_row[acc2_q^term2];
            state1_q     <= ctx.circ_row[acc1_q^term1];
            state2_q     <= ctx.circ_row[acc2_q^term2];
            perm_start_q <= 1'b1;
            state_q      <= EN_PASS2;
          end
        end

        EN_PASS2, EN_PASS2_WAIT: begin
          if (pass2_beat) begin
            state1_q <= alc_next_state(state1_q, drain_nat_dec_i, ctx.code.fb_taps);
            state2_q <= alc_next_state(state2_q, couple2, ctx.code.fb_taps);
          end
          if (issue && issue_last) begin
            state_q <= EN_PASS2_WAIT;
          end
          if ((state_q == EN_PASS2_WAIT) && pass2_beat && m2_last_q) begin
            end_err_q <= reenc && ((alc_next_state(
              state1_q, drain_nat_dec_i, ctx.code.fb_taps
            ) != circ1_q) || (alc_next_state(
              state2_q, couple2, ctx.code.fb_taps
            ) != circ2_q));
            state_q <= EN_SUM;
          end
        end

        EN_SUM: begin
          if (sum_valid_o && sum_ready_i) begin
            state_q <= EN_WAIT;
          end
        end

        EN_WAIT: begin
          if (drain_done_i) begin
            state_q <= EN_IDLE;
          end
        end

        default: begin
          state_q <= EN_IDLE;
        end
      endcase

      if (mismatch_valid_q) begin
        errors_q <= errors_q + ALC_ERRCNT_W'(mismatch_count);
      end

      // An aborted pass stops issuing and ends once its reads are back.
      if (abort_i && (state_q inside {EN_PASS1, EN_PASS1_WAIT, EN_PASS2, EN_PASS2_WAIT}) &&
          !m1_valid_q && !m2_valid_q) begin
        end_err_q <= 1'b0;
        state_q   <= EN_SUM;
      end
    end
  end

  assign job_valid_o       = (state_q == EN_JOB);
  assign job_status_o      = drain_status_i;
  assign job_half_iters_o  = drain_half_iters_i;
  assign job_write_o       = decoded;
  // The summary waits for the couple FIFO to empty, which matters only
  // after an abort, when alc_out may reach its summary early. It also waits
  // for the end of the set-up of u_perm, because the record releases the
  // half whose context u_perm reads. Only a job that is aborted or not
  // decoded can wait here, for at most the 12 cycles of the set-up.
  assign sum_valid_o       = (state_q == EN_SUM) && !cpl_valid_o && perm_valid && !mismatch_valid_q;
  assign sum_end_err_o     = end_err_q;
  assign sum_chan_errors_o = errors_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_enc_drain_hold, drain_valid_i, drain_ready_o, drain_ctx_i)
  `ALC_ASSERT_IMPLY(a_enc_ctx_stable, state_q != EN_IDLE, $stable({drain_ctx_i, drain_status_i,
                                                                   drain_half_iters_i}))
  `ALC_ASSERT_HANDSHAKE(a_enc_job_hold, job_valid_o, job_ready_i, job_status_o)
  `ALC_ASSERT_HANDSHAKE(a_enc_sum_hold, sum_valid_o, sum_ready_i, sum_chan_errors_o)
  `ALC_ASSERT_IMPLY(a_enc_fifo_room, pass2_beat, 32'(fifo_count) < FifoDepth)
  `ALC_ASSERT_IMPLY(a_enc_lookup, take && decoded && drain_last_dec2_i && reenc, lookup_hit_i)
  `ALC_ASSERT_IMPLY(a_enc_abort_no_read, abort_i, !drain_rd_o)
  `ALC_ASSERT(a_enc_done_wait, !drain_done_i || (state_q == EN_WAIT))
  `ALC_ASSERT_IMPLY(a_enc_count_in_job, mismatch_valid_q,
                    state_q inside {EN_PASS2, EN_PASS2_WAIT, EN_SUM})

endmodule
