// ============================================================================
// alc_jobq_valid.sv : descriptor validation and profile copy
// ============================================================================

`include "alc_assert.svh"

module alc_jobq_valid
  import alc_pkg::*;
#(
  parameter  int unsigned MAX_COUPLES   = 2048,
  parameter  int unsigned ADDR_WIDTH    = 40,
  localparam int unsigned ProfAddrWidth = ALC_PROFILE_W + 7,
  localparam int unsigned BeatWidth     = $clog2(ALC_DESC_BEATS)
) (
  input logic clk_i,
  input logic rst_ni,

  // descriptors from the fetch stage
  input  logic                          desc_valid_i,
  output logic                          desc_ready_o,
  input  alc_desc_t                     desc_i,
  input  logic      [   ALC_RING_W-1:0] desc_ring_i,
  input  logic      [   ALC_SLOT_W-1:0] desc_slot_i,
  input  logic                          desc_err_i,
  input  logic      [ALC_NUM_RINGS-1:0] ring_abort_i,
  input  logic                          desc_beat_valid_i,
  input  logic      [    BeatWidth-1:0] desc_beat_index_i,
  input  logic      [   ALC_DATA_W-1:0] desc_beat_i,

  // profile references and table reads
  input  logic [ALC_NUM_PROFILES-1:0] prof_enabled_i,
  output logic                        prof_take_o,
  output logic [   ALC_PROFILE_W-1:0] prof_take_idx_o,
  output logic                        prof_drop_o,
  output logic [   ALC_PROFILE_W-1:0] prof_drop_idx_o,
  output logic                        prof_rd_valid_o,
  input  logic                        prof_rd_ready_i,
  output logic [   ProfAddrWidth-1:0] prof_rd_addr_o,
  input  logic                        prof_rd_data_valid_i,
  input  logic [ ALC_LITE_DATA_W-1:0] prof_rd_data_i,

  // accepted jobs
  output logic         job_valid_o,
  input  logic         job_ready_i,
  output alc_job_ctx_t job_o,

  // rejection records
  output logic        rej_valid_o,
  input  logic        rej_ready_i,
  output alc_record_t rej_o
);

  // ==========================================================================
  // Profile words in read order
  // ==========================================================================

  // The mask period is read first, so that N mod period is known when the
  // patterns are read for the second time.
  localparam int unsigned StepMaskPer = 0;
  localparam int unsigned StepCode = 1;
  localparam int unsigned StepP0 = 2;
  localparam int unsigned StepQ0 = 3;
  localparam int unsigned StepCrcPoly = 7;
  localparam int unsigned StepCrcInit = 8;
  localparam int unsigned StepCrcLen = 9;
  localparam int unsigned StepCircValid = 10;
  localparam int unsigned StepScale0 = 11;
  localparam int unsigned StepPattern0 = 15;
  localparam int unsigned StepCircRow = 21;
  localparam int unsigned StepHead0 = 22;
  localparam int unsigned NumSteps = 28;
  localparam int unsigned StepWidth = $clog2(NumSteps + 1);

  localparam int unsigned MaskWordStride = int'(ALC_PROF_MASK_STRIDE) >> 2;
  localparam int unsigned MinCouples = ALC_MIN_COUPLES;
  localparam int unsigned AddrBits = 64;
  localparam int unsigned NumAddrs = ALC_MAX_REPLICAS + 2;

  // beat of the descriptor that carries address field index, llr_addr first
  function automatic logic [BeatWidth-1:0] addr_beat(input int unsigned index);
    return BeatWidth'(1 + (index >> 1));
  endfunction

  function automatic logic [6:0] step_word(input logic [StepWidth-1:0] step,
                                           input logic [ALC_MASK_IDX_W-1:0] mask,
                                           input logic [ALC_RES_W-1:0] row);
    logic [6:0] word;
    logic [6:0] mask_base;
    mask_base = 7'(ALC_PROF_MASK0 >> 2) + 7'(MaskWordStride) * 7'(mask);
    if (step == StepWidth'(StepMaskPer)) begin
      word = mask_base;
    end else if (step < StepWidth'(StepCrcPoly)) begin
      word = 7'(ALC_PROF_CODE >> 2) + 7'(step - StepWidth'(StepCode));
    end else if (step < StepWidth'(StepCircValid)) begin
      word = 7'(ALC_PROF_CRC_POLY >> 2) + 7'(step - StepWidth'(StepCrcPoly));
    end else if (step == StepWidth'(StepCircValid)) begin
      word = 7'(ALC_PROF_CIRC_VALID >> 2);
    end else if (step < StepWidth'(StepPattern0)) begin
      word = 7'(ALC_PROF_SCALE0 >> 2) + 7'(step - StepWidth'(StepScale0));
    end else if (step < StepWidth'(StepCircRow)) begin
      word = mask_base + 7'(step - StepWidth'(StepPattern0)) + 7'd1;
    end else if (step == StepWidth'(StepCircRow)) begin
      word = 7'(ALC_PROF_CIRC_ROW0 >> 2) + 7'(row);
    end else begin
      word = mask_base + 7'(step - StepWidth'(StepHead0)) + 7'd1;
    end
    return word;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  typedef enum logic [2:0] {
    V_IDLE,
    V_READ,
    V_CHECK,
    V_JOB,
    V_REJECT
  } state_e;

  typedef struct packed {
    logic iter_bad;
    logic replica_bad;
    logic llr_bad;
    logic reenc_bad;
    logic addr_bad;
    logic mask_idx_bad;
  } static_t;

  state_e                            state_q;
  logic                              addrs_done_q;
  alc_job_ctx_t                      ctx_q;
  static_t                           static_q;
  logic         [ ALC_PROFILE_W-1:0] profile_q;
  logic         [ALC_MASK_IDX_W-1:0] mask_idx_q;
  logic         [     StepWidth-1:0] req_step_q;
  logic         [     StepWidth-1:0] ret_step_q;
  logic         [               6:0] circ_valid_q;
  alc_status_e                       status_q;
  logic                              desc_take;
  logic                              read_done;

  // ==========================================================================
  // Checks on the descriptor alone
  // ==========================================================================

  static_t                           entry_static;
  logic                              entry_n_bad;

  always_comb begin
    entry_n_bad              = (desc_i.n_couples < ALC_COUNT_W'(MinCouples)) ||
                               (desc_i.n_couples > ALC_COUNT_W'(MAX_COUPLES));
    entry_static.iter_bad = (desc_i.iterations == '0) || (desc_i.iterations > 5'(ALC_MAX_ITER));
    entry_static.replica_bad = (desc_i.replicas == '0) || (desc_i.replicas > 3'(ALC_MAX_REPLICAS));
    entry_static.llr_bad = (desc_i.llr_width < 4'd4) || (desc_i.llr_width > 4'd8);
    entry_static.reenc_bad = (desc_i.reenc_mode == ALC_REENC_RSVD);
    entry_static.mask_idx_bad = (desc_i.mask >= 3'(ALC_NUM_MASKS));
    entry_static.addr_bad = 1'b0;
  end

  // ==========================================================================
  // Address checks
  // ==========================================================================

  localparam int unsigned MaxValues = ALC_NUM_STREAMS * MAX_COUPLES;
  localparam int unsigned SpanWidth = $clog2((ALC_LLR_W * MaxValues + ALC_DATA_W - 1) / ALC_DATA_W);

  alc_desc_t                              beat_view;
  logic      [NumAddrs-1:0][AddrBits-1:0] beat_addrs;
  logic      [NumAddrs-1:0]               beat_addr_used;
  logic                                   beat_addr_bad;
  logic      [NumAddrs-1:0]               beat_top;
  logic      [NumAddrs-1:0]               top_q;

  // The beat is repeated across a whole descriptor, so each address field
  // can be named in place and is valid in the beat that carries it.
  always_comb begin
    beat_view = alc_desc_t'({ALC_DESC_BEATS{desc_beat_i}});
    for (int unsigned replica = 0; replica < ALC_MAX_REPLICAS; replica++) begin
      beat_addrs[replica]     = beat_view.llr_addr[replica];
      beat_addr_used[replica] = (replica < int'(ctx_q.replicas));
    end
    beat_addrs[ALC_MAX_REPLICAS] = beat_view.dec_addr;
    beat_addr_used[ALC_MAX_REPLICAS] = 1'b1;
    beat_addrs[ALC_MAX_REPLICAS+1] = beat_view.code_addr;
    beat_addr_used[ALC_MAX_REPLICAS+1] = (ctx_q.reenc_mode != ALC_REENC_OFF);

    // No stream is longer than 2^SpanWidth beats, so only a stream that
    // starts in the last block of that size below the top can run past it.
    for (int unsigned index = 0; index < NumAddrs; index++) begin
      beat_top[index] = &beat_addrs[index][ADDR_WIDTH-1:4+SpanWidth];
    end

    beat_addr_bad = 1'b0;
    for (int unsigned index = 0; index < NumAddrs; index++) begin
      if (beat_addr_used[index] && (desc_beat_index_i == addr_beat(index))) begin
        if ((beat_addrs[index][3:0] != '0) || ((beat_addrs[index] >> ADDR_WIDTH) != '0)) begin
          beat_addr_bad = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Remainders and gcd
  // ==========================================================================

  localparam int unsigned NumRems = 6;
  localparam int unsigned ValueWidth = $clog2(MAX_COUPLES + 1);

  logic                                  rem_start;
  logic [   NumRems-1:0][ValueWidth-1:0] rem_value;
  logic                                  rem_busy;
  logic                                  rem_done;
  logic [   NumRems-1:0][ ALC_RES_W-1:0] rem_result;
  logic                                  gcd_start;
  logic [ValueWidth-1:0]                 gcd_modulus;
  logic                                  gcd_busy;
  logic                                  gcd_done;
  logic                                  gcd_coprime;
  logic                                  ret_take;

  assign ret_take  = (state_q == V_READ) && prof_rd_data_valid_i;
  assign rem_start = ret_take && (ret_step_q == StepWidth'(StepQ0 + 3));
  assign gcd_start = ret_take && (ret_step_q == StepWidth'(StepP0));

  // N, P0 and Q0 to Q3 modulo the trellis period. N is at most MAX_COUPLES
  // here, and a P0 or Q that does not fit fails the range check anyway, so
  // the operands are cut to the width of MAX_COUPLES. Q3 is written with the
  // start, and the unit reads its operands from the context only after it.
  always_comb begin
    rem_value[0] = ValueWidth'(ctx_q.n_couples);
    rem_value[1] = ValueWidth'(ctx_q.perm.p0);
    for (int unsigned index = 0; index < 4; index++) begin
      rem_value[2+index] = ValueWidth'(ctx_q.perm.q[index]);
    end
  end

  alc_rem #(
    .NUM_VALUES   (NumRems),
    .VALUE_WIDTH  (ValueWidth),
    .DIVISOR_WIDTH(ALC_RES_W)
  ) u_rem (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (rem_start),
    .value_i  (rem_value),
    .divisor_i(ctx_q.code.period),
    .busy_o   (rem_busy),
    .done_o   (rem_done),
    .rem_o    (rem_result)
  );

  assign gcd_modulus = (ctx_q.n_couples[1:0] == 2'd0) ? ValueWidth'(ctx_q.n_couples >> 2) :
                                                         ValueWidth'(ctx_q.n_couples);

  alc_gcd #(
    .WIDTH(ValueWidth)
  ) u_gcd (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (gcd_start),
    .a_i      (ValueWidth'(prof_rd_data_i[ALC_INDEX_W-1:0])),
    .b_i      (gcd_modulus),
    .busy_o   (gcd_busy),
    .done_o   (gcd_done),
    .coprime_o(gcd_coprime)
  );

  // ==========================================================================
  // Stream ends
  // ==========================================================================

  logic                               period_take;
  logic                               pattern_take;
  logic                               head_pass;
  logic                               head_take;
  logic [NumAddrs-1:0][SpanWidth-1:0] stream_base;
  logic                               ends_done;
  logic                               ends_bad;

  // returned words that the end check counts
  assign period_take = ret_take && (ret_step_q == StepWidth'(StepMaskPer));
  assign pattern_take = ret_take && (ret_step_q >= StepWidth'(StepPattern0)) &&
                        (ret_step_q < StepWidth'(StepCircRow));
  assign head_pass = (ret_step_q >= StepWidth'(StepHead0));
  assign head_take = ret_take && head_pass;

  // stream starts inside their top block, llr_addr first
  always_comb begin
    for (int unsigned replica = 0; replica < ALC_MAX_REPLICAS; replica++) begin
      stream_base[replica] = ctx_q.llr_addr[replica][4+:SpanWidth];
    end
    stream_base[ALC_MAX_REPLICAS]   = ctx_q.dec_addr[4+:SpanWidth];
    stream_base[ALC_MAX_REPLICAS+1] = ctx_q.code_addr[4+:SpanWidth];
  end

  alc_jobq_valid_ends #(
    .MAX_COUPLES(MAX_COUPLES)
  ) u_ends (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .take_i        (desc_take),
    .period_take_i (period_take),
    .pattern_take_i(pattern_take),
    .head_take_i   (head_take),
    .head_pass_i   (head_pass),
    .word_i        (prof_rd_data_i[ALC_MASK_LEN-1:0]),
    .read_done_i   (read_done),
    .addrs_done_i  (addrs_done_q),
    .n_couples_i   (ctx_q.n_couples),
    .period_i      (ctx_q.mask.period),
    .llr_width_i   (ctx_q.llr_width),
    .replicas_i    (ctx_q.replicas),
    .reenc_mode_i  (ctx_q.reenc_mode),
    .base_i        (stream_base),
    .top_i         (top_q),
    .done_o        (ends_done),
    .bad_o         (ends_bad)
  );

  // ==========================================================================
  // Verdict
  // ==========================================================================

  logic                               rems_ready;
  logic        [ALC_COUNT_W-1:0]      n_value;
  logic                               perm_range_bad;
  logic        [            3:0][1:0] residue;
  logic                               residues_distinct;
  logic                               q_equal;
  logic                               perm_bad;
  logic                               mask_bad;
  logic                               mode_bad;
  logic                               code_bad;
  logic                               circ_bad;
  alc_status_e                        verdict;

  assign rems_ready = rem_done && !rem_busy;
  assign n_value    = ctx_q.n_couples;

  always_comb begin
    perm_range_bad = (ALC_COUNT_W'(ctx_q.perm.p0) >= n_value);
    for (int unsigned index = 0; index < 4; index++) begin
      if (ALC_COUNT_W'(ctx_q.perm.q[index]) >= n_value) begin
        perm_range_bad = 1'b1;
      end
    end

    // (P0 r + Q[r]) mod 4 without a multiplier
    residue[0]        = ctx_q.perm.q[0][1:0];
    residue[1]        = ctx_q.perm.p0[1:0] + ctx_q.perm.q[1][1:0];
    residue[2]        = {ctx_q.perm.p0[0], 1'b0} + ctx_q.perm.q[2][1:0];
    residue[3]        = ctx_q.perm.p0[1:0] + {ctx_q.perm.p0[0], 1'b0} + ctx_q.perm.q[3][1:0];
    residues_distinct = 1'b1;
    for (int unsigned first = 0; first < 4; first++) begin
      for (int unsigned second = first + 1; second < 4; second++) begin
        if (residue[first] == residue[second]) begin
          residues_distinct = 1'b0;
        end
      end
    end
    q_equal = (ctx_q.perm.q[0] == ctx_q.perm.q[1]) && (ctx_q.perm.q[0] == ctx_q.perm.q[2]) &&
              (ctx_q.perm.q[0] == ctx_q.perm.q[3]);

    if (n_value[1:0] == 2'd0) begin
      perm_bad = perm_range_bad || !gcd_coprime || !residues_distinct;
    end else begin
      perm_bad = perm_range_bad || !gcd_coprime || !q_equal;
    end

    mask_bad = static_q.mask_idx_bad || (ctx_q.mask.period == '0) ||
               (ctx_q.mask.period > ALC_PERIOD_W'(ALC_MASK_LEN));
    mode_bad = static_q.reenc_bad || (ctx_q.crc.len > ALC_PERIOD_W'(ALC_CRC_W)) ||
               (ctx_q.es_mode[1] && (ctx_q.crc.len == '0));
    code_bad = (ctx_q.code.period == '0) || (ctx_q.code.prologue > 7'(ALC_MAX_PROLOGUE));
    circ_bad = !circ_valid_q[ctx_q.perm.n_mod_p];

    // fixed check order, the first failure names the cause
    if (ring_abort_i[ctx_q.ring]) begin
      verdict = ALC_ST_ABORTED;
    end else if (mask_bad) begin
      verdict = ALC_ST_BAD_MASK;
    end else if (static_q.iter_bad) begin
      verdict = ALC_ST_BAD_ITER;
    end else if (static_q.replica_bad) begin
      verdict = ALC_ST_BAD_REPLICA;
    end else if (static_q.llr_bad) begin
      verdict = ALC_ST_BAD_LLR_FORMAT;
    end else if (mode_bad) begin
      verdict = ALC_ST_BAD_MODE;
    end else if (code_bad) begin
      verdict = ALC_ST_BAD_CODE;
    end else if (perm_bad) begin
      verdict = ALC_ST_BAD_PERMUTATION;
    end else if (circ_bad) begin
      verdict = ALC_ST_BAD_CIRCULATION;
    end else if (static_q.addr_bad || ends_bad) begin
      verdict = ALC_ST_BAD_ADDRESS;
    end else begin
      verdict = ALC_ST_OK;
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic              entry_enabled;
  logic              entry_reject;
  alc_status_e       entry_status;
  logic              req_fire;
  logic              verdict_ready;
  logic        [1:0] q_index;
  logic        [1:0] scale_index;
  logic        [2:0] pattern_index;

  // positions inside each group of returned words
  assign q_index       = 2'(ret_step_q - StepWidth'(StepQ0));
  assign scale_index   = 2'(ret_step_q - StepWidth'(StepScale0));
  assign pattern_index = 3'(ret_step_q - StepWidth'(StepPattern0));

  assign desc_ready_o  = (state_q == V_IDLE);
  assign desc_take     = desc_valid_i && desc_ready_o;
  assign entry_enabled = prof_enabled_i[desc_i.profile];

  always_comb begin
    entry_reject = 1'b1;
    if (desc_err_i) begin
      entry_status = ALC_ST_DESC_READ_ERR;
    end else if (ring_abort_i[desc_ring_i]) begin
      entry_status = ALC_ST_ABORTED;
    end else if (entry_n_bad) begin
      entry_status = ALC_ST_BAD_LENGTH;
    end else if (!entry_enabled) begin
      entry_status = ALC_ST_PROFILE_DISABLED;
    end else begin
      entry_status = ALC_ST_OK;
      entry_reject = 1'b0;
    end
  end

  // the reference is taken in the cycle that saw the profile enabled
  assign prof_take_o = desc_take && !entry_reject;
  assign prof_take_idx_o = desc_i.profile;

  // the circulation row waits for N mod p
  assign prof_rd_valid_o = (state_q == V_READ) && (req_step_q < StepWidth'(NumSteps)) &&
                           ((req_step_q != StepWidth'(StepCircRow)) ||
                            (rems_ready && (ret_step_q > StepWidth'(StepQ0 + 3))));
  assign prof_rd_addr_o = {profile_q, step_word(req_step_q, mask_idx_q, rem_result[0])};
  assign req_fire = prof_rd_valid_o && prof_rd_ready_i;
  assign read_done = ret_take && (ret_step_q == StepWidth'(NumSteps - 1));
  assign verdict_ready = (state_q == V_CHECK) && gcd_done && !gcd_busy && addrs_done_q && ends_done;

  // dropped once the last table word sits in the context
  assign prof_drop_o = read_done;
  assign prof_drop_idx_o = profile_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= V_IDLE;
      req_step_q   <= '0;
      ret_step_q   <= '0;
      addrs_done_q <= 1'b0;
    end else begin
      unique case (state_q)
        V_IDLE: begin
          if (desc_take) begin
            req_step_q <= '0;
            ret_step_q <= '0;
            state_q    <= entry_reject ? V_REJECT : V_READ;
          end
        end

        V_READ: begin
          if (req_fire) begin
            req_step_q <= req_step_q + 1'b1;
          end
          if (ret_take) begin
            ret_step_q <= ret_step_q + 1'b1;
          end
          if (read_done) begin
            state_q <= V_CHECK;
          end
        end

        V_CHECK: begin
          if (verdict_ready) begin
            state_q <= (verdict == ALC_ST_OK) ? V_JOB : V_REJECT;
          end
        end

        V_JOB: begin
          if (job_ready_i) begin
            state_q <= V_IDLE;
          end
        end

        default: begin
          if (rej_ready_i) begin
            state_q <= V_IDLE;
          end
        end
      endcase

      // address beats arrive in any state after the take
      if (desc_take) begin
        addrs_done_q <= 1'b0;
      end else if (desc_beat_valid_i && (desc_beat_index_i == BeatWidth'(ALC_DESC_BEATS - 1))) begin
        addrs_done_q <= 1'b1;
      end
    end
  end

  // The checks, the profile reference and the outcome are payload behind
  // state_q and carry no reset.
  always_ff @(posedge clk_i) begin
    if (desc_take) begin
      static_q   <= entry_static;
      profile_q  <= desc_i.profile;
      mask_idx_q <= desc_i.mask;
      status_q   <= entry_status;
    end else if (desc_beat_valid_i) begin
      static_q.addr_bad <= static_q.addr_bad || beat_addr_bad;
    end

    if (desc_beat_valid_i) begin
      for (int unsigned index = 0; index < NumAddrs; index++) begin
        if (desc_beat_index_i == addr_beat(index)) begin
          top_q[index] <= beat_top[index];
        end
      end
    end

    if (ret_take && (ret_step_q == StepWidth'(StepCircValid))) begin
      circ_valid_q <= prof_rd_data_i[6:0];
    end

    if (verdict_ready) begin
      status_q <= verdict;
    end
  end

  // The job fields are payload behind state_q and carry no reset.
  always_ff @(posedge clk_i) begin
    if (desc_take) begin
      ctx_q.tag        <= desc_err_i ? '0 : desc_i.tag;
      ctx_q.ring       <= desc_ring_i;
      ctx_q.slot       <= desc_slot_i;
      ctx_q.n_couples  <= desc_i.n_couples;
      ctx_q.iterations <= desc_i.iterations;
      ctx_q.es_mode    <= desc_i.es_mode;
      ctx_q.llr_width  <= desc_i.llr_width;
      ctx_q.lsb_scale  <= desc_i.lsb_scale;
      ctx_q.replicas   <= desc_i.replicas;
      ctx_q.reenc_mode <= desc_i.reenc_mode;
    end

    if (desc_beat_valid_i) begin
      for (int unsigned replica = 0; replica < ALC_MAX_REPLICAS; replica++) begin
        if (desc_beat_index_i == addr_beat(replica)) begin
          ctx_q.llr_addr[replica] <= beat_view.llr_addr[replica][ALC_ADDR_W-1:0];
        end
      end
      if (desc_beat_index_i == addr_beat(ALC_MAX_REPLICAS)) begin
        ctx_q.dec_addr  <= beat_view.dec_addr[ALC_ADDR_W-1:0];
        ctx_q.code_addr <= beat_view.code_addr[ALC_ADDR_W-1:0];
      end
    end

    if (ret_take) begin
      if (ret_step_q == StepWidth'(StepMaskPer)) begin
        ctx_q.mask.period <= prof_rd_data_i[ALC_PERIOD_W-1:0];
      end else if (ret_step_q == StepWidth'(StepCode)) begin
        ctx_q.code <= alc_code_t'({
          prof_rd_data_i[2:0],
          prof_rd_data_i[7:4],
          prof_rd_data_i[11:8],
          prof_rd_data_i[14:12],
          prof_rd_data_i[16],
          prof_rd_data_i[17],
          prof_rd_data_i[30:24]
        });
      end else if (ret_step_q == StepWidth'(StepP0)) begin
        ctx_q.perm.p0 <= prof_rd_data_i[ALC_INDEX_W-1:0];
      end else if (ret_step_q < StepWidth'(StepCrcPoly)) begin
        ctx_q.perm.q[q_index] <= prof_rd_data_i[ALC_INDEX_W-1:0];
      end else if (ret_step_q == StepWidth'(StepCrcPoly)) begin
        ctx_q.crc.poly <= prof_rd_data_i;
      end else if (ret_step_q == StepWidth'(StepCrcInit)) begin
        ctx_q.crc.init <= prof_rd_data_i;
      end else if (ret_step_q == StepWidth'(StepCrcLen)) begin
        ctx_q.crc.len <= prof_rd_data_i[ALC_CRC_LEN_W-1:0];
      end else if ((ret_step_q >= StepWidth'(StepScale0)) &&
                   (ret_step_q < StepWidth'(StepPattern0))) begin
        for (int unsigned entry = 0; entry < 4; entry++) begin
          ctx_q.scale[{scale_index, 2'(entry)}] <= prof_rd_data_i[8*entry+:ALC_SCALE_W];
        end
      end else if ((ret_step_q >= StepWidth'(StepPattern0)) &&
                   (ret_step_q < StepWidth'(StepCircRow))) begin
        ctx_q.mask.pattern[pattern_index] <= prof_rd_data_i;
      end else if (ret_step_q == StepWidth'(StepCircRow)) begin
        for (int unsigned state = 0; state < ALC_NUM_STATES; state++) begin
          ctx_q.circ_row[state] <= prof_rd_data_i[3*state+:ALC_STATE_W];
        end
      end
    end

    if (read_done) begin
      ctx_q.perm.n_mod_p  <= rem_result[0];
      ctx_q.perm.p0_mod_p <= rem_result[1];
      for (int unsigned index = 0; index < 4; index++) begin
        ctx_q.perm.q_mod_p[index] <= rem_result[2+index];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign job_valid_o = (state_q == V_JOB);

  assign job_o       = alc_job_kept_addrs(ctx_q, ADDR_WIDTH);
  assign rej_valid_o = (state_q == V_REJECT);

  always_comb begin
    rej_o        = '0;
    rej_o.tag    = ctx_q.tag;
    rej_o.status = status_q;
    rej_o.ring   = ctx_q.ring;
    rej_o.slot   = ctx_q.slot;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_valid_job_hold, job_valid_o, job_ready_i, job_o)
  `ALC_ASSERT_HANDSHAKE(a_valid_rej_hold, rej_valid_o, rej_ready_i, rej_o)
  `ALC_ASSERT_HANDSHAKE(a_valid_prof_hold, prof_rd_valid_o, prof_rd_ready_i, prof_rd_addr_o)
  `ALC_ASSERT_IMPLY(a_valid_data_expected, prof_rd_data_valid_i, state_q == V_READ)
  `ALC_ASSERT_IMPLY(a_valid_returns_behind, ret_take, ret_step_q < req_step_q)
  `ALC_ASSERT_IMPLY(a_valid_one_outcome, job_valid_o, !rej_valid_o)
  `ALC_ASSERT_IMPLY(a_valid_job_ok, job_valid_o, status_q == ALC_ST_OK)
  `ALC_ASSERT_IMPLY(a_valid_check_steps, state_q == V_CHECK, rems_ready)
  `ALC_ASSERT_IMPLY(a_valid_beat_after_take, desc_beat_valid_i, !desc_take)
  `ALC_ASSERT_IMPLY(a_valid_beat_address, desc_beat_valid_i, desc_beat_index_i != '0)
  `ALC_ASSERT_IMPLY(a_valid_ends_checked, verdict_ready, ends_done)

  // the checks use none of these bits
  logic unused_bits;
  assign unused_bits = ^{desc_i.reserved0, desc_i.reserved0a, desc_i.reserved0b,
                         desc_i.reserved1, desc_i.reserved3, desc_i.llr_addr, desc_i.dec_addr,
                         desc_i.code_addr, beat_view[ALC_DATA_W-1:0],
                         prof_rd_data_i[31:ALC_INDEX_W]};

endmodule
