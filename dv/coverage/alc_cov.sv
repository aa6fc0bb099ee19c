// ============================================================================
// alc_cov.sv : functional cover groups bound into the design
// ============================================================================

// ============================================================================
// AXI4 manager port of alc_top
// ============================================================================

module alc_cov_top (
  input logic clk_i,
  input logic rst_ni,
  input logic m_axi_awvalid_o,
  input logic m_axi_awready_i,
  input logic m_axi_wvalid_o,
  input logic m_axi_wready_i,
  input logic m_axi_wlast_o,
  input logic m_axi_bvalid_i,
  input logic m_axi_bready_o,
  input logic m_axi_arvalid_o,
  input logic m_axi_arready_i,
  input logic m_axi_rvalid_i,
  input logic m_axi_rready_o,
  input logic m_axi_rlast_i
);
  logic       ar_fire;
  logic       r_done;
  logic       aw_fire;
  logic       w_fire;
  logic       w_done;
  logic       b_fire;
  logic [5:0] reads_q;
  logic [5:0] writes_q;
  logic [5:0] addr_ahead_q;
  logic       rst_seen_q;

  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign r_done  = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o && m_axi_wready_i;
  assign w_done  = w_fire && m_axi_wlast_o;
  assign b_fire  = m_axi_bvalid_i && m_axi_bready_o;

  // Outstanding counts
  // The counters clear one edge after rst_ni falls, so the reset bin still
  // sees the traffic that the reset cut off.
  always_ff @(posedge clk_i) begin
    rst_seen_q <= rst_ni;
    if (!rst_ni) begin
      reads_q      <= '0;
      writes_q     <= '0;
      addr_ahead_q <= '0;
    end else begin
      reads_q      <= reads_q + 6'(ar_fire) - 6'(r_done);
      writes_q     <= writes_q + 6'(aw_fire) - 6'(b_fire);
      addr_ahead_q <= addr_ahead_q + 6'(aw_fire) - 6'(w_done);
    end
  end

  covergroup cg_axi @(posedge clk_i iff rst_ni);
    cp_reads_outstanding: coverpoint reads_q {
      bins one       = {1};
      bins several   = {[2:15]};
      bins limit     = {16};
    }
    cp_writes_outstanding: coverpoint writes_q {
      bins one     = {1};
      bins several = {[2:7]};
      bins limit   = {8};
    }
    cp_w_before_aw: coverpoint (w_fire && !aw_fire && addr_ahead_q == '0) {
      bins seen = {1'b1};
    }
  endgroup

  covergroup cg_reset @(posedge clk_i iff (!rst_ni && rst_seen_q));
    cp_reset_with_reads: coverpoint (reads_q != '0) {
      bins in_flight = {1'b1};
    }
  endgroup

  cg_axi   axi_cov   = new();
  cg_reset reset_cov = new();
endmodule

// ============================================================================
// Completion records handed to alc_jobq_cmpl
// ============================================================================

module alc_cov_cmpl
  import alc_pkg::*;
#(
  parameter int unsigned NUM_CORES = 16
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic        [ NUM_CORES-1:0] rec_valid_i,
  input logic        [ NUM_CORES-1:0] rec_ready_o,
  input alc_record_t [ NUM_CORES-1:0] rec_i,
  input logic                         local_valid_i,
  input logic                         local_ready_o,
  input alc_record_t                  local_i
);
  logic        core_taken;
  logic        local_taken;
  alc_record_t taken;

  // Record selection
  // alc_jobq_cmpl grants one source per cycle, so at most one record moves.
  always_comb begin
    core_taken  = 1'b0;
    local_taken = local_valid_i && local_ready_o;
    taken       = local_i;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (rec_valid_i[core] && rec_ready_o[core]) begin
        core_taken = 1'b1;
        taken      = rec_i[core];
      end
    end
  end

  covergroup cg_record @(posedge clk_i iff (rst_ni && (core_taken || local_taken)));
    cp_status: coverpoint taken.status {
      bins ok               = {ALC_ST_OK};
      bins not_converged    = {ALC_ST_NOT_CONVERGED};
      bins bad_length       = {ALC_ST_BAD_LENGTH};
      bins profile_disabled = {ALC_ST_PROFILE_DISABLED};
      bins bad_mask         = {ALC_ST_BAD_MASK};
      bins bad_iter         = {ALC_ST_BAD_ITER};
      bins bad_replica      = {ALC_ST_BAD_REPLICA};
      bins bad_llr_format   = {ALC_ST_BAD_LLR_FORMAT};
      bins bad_mode         = {ALC_ST_BAD_MODE};
      bins bad_code         = {ALC_ST_BAD_CODE};
      bins bad_permutation  = {ALC_ST_BAD_PERMUTATION};
      bins bad_circulation  = {ALC_ST_BAD_CIRCULATION};
      bins bad_address      = {ALC_ST_BAD_ADDRESS};
      bins desc_read_err    = {ALC_ST_DESC_READ_ERR};
      bins llr_read_err     = {ALC_ST_LLR_READ_ERR};
      bins write_err        = {ALC_ST_WRITE_ERR};
      bins timeout          = {ALC_ST_TIMEOUT};
      bins aborted          = {ALC_ST_ABORTED};
    }
    cp_ring: coverpoint taken.ring {
      bins ring[] = {[0:ALC_NUM_RINGS-1]};
    }
  endgroup

  // Rejections come from the job queue itself, never from a core.
  covergroup cg_reject @(posedge clk_i iff (rst_ni && local_taken));
    cp_cause: coverpoint local_i.status {
      bins bad_length       = {ALC_ST_BAD_LENGTH};
      bins profile_disabled = {ALC_ST_PROFILE_DISABLED};
      bins bad_mask         = {ALC_ST_BAD_MASK};
      bins bad_iter         = {ALC_ST_BAD_ITER};
      bins bad_replica      = {ALC_ST_BAD_REPLICA};
      bins bad_llr_format   = {ALC_ST_BAD_LLR_FORMAT};
      bins bad_mode         = {ALC_ST_BAD_MODE};
      bins bad_code         = {ALC_ST_BAD_CODE};
      bins bad_permutation  = {ALC_ST_BAD_PERMUTATION};
      bins bad_circulation  = {ALC_ST_BAD_CIRCULATION};
      bins bad_address      = {ALC_ST_BAD_ADDRESS};
    }
  endgroup

  cg_record record_cov = new();
  cg_reject reject_cov = new();
endmodule

// ============================================================================
// Job formats taken by alc_derm
// ============================================================================

module alc_cov_derm
  import alc_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input logic          load_valid_i,
  input logic          load_ready_o,
  input alc_load_ctx_t load_ctx_i
);
  covergroup cg_format @(posedge clk_i iff (rst_ni && load_valid_i && load_ready_o));
    cp_llr_width: coverpoint load_ctx_i.llr_width {
      bins width[] = {[4:8]};
    }
    cp_replicas: coverpoint load_ctx_i.replicas {
      bins count[] = {[1:4]};
    }
    cp_mask_period: coverpoint load_ctx_i.mask.period {
      bins single       = {1};
      bins power_of_two = {2, 4, 8, 16};
      bins other        = {3, 5, 6, 7, [9:15], [17:31]};
      bins longest      = {32};
    }
  endgroup

  cg_format format_cov = new();
endmodule

// ============================================================================
// Half states, half-iterations and drained jobs of alc_core
// ============================================================================

module alc_cov_core
  import alc_pkg::*;
(
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic            [           1:0] abort_i,
  input alc_half_state_e [           1:0] half_state_o,
  input logic                             hi_start_o,
  input alc_dec_ctx_t                     dec_ctx_o,
  input logic                             drain_valid_o,
  input logic                             drain_ready_i,
  input alc_drain_ctx_t                   drain_ctx_o,
  input alc_status_e                      drain_status_o,
  input logic            [ALC_HALF_W-1:0] drain_half_iters_o
);
  logic            [           1:0] abort_q;
  logic            [           1:0] abort_rise;
  alc_half_state_e                  abort_state;
  logic                             drained;
  logic            [ALC_HALF_W-1:0] half_limit;
  logic                             stopped;
  alc_es_mode_e                     drain_es_mode;
  logic           [ALC_ITER_W-1:0]  drain_iterations;

  // The drain port carries only the fields the output units read, so the
  // early-stop mode and iteration count are kept by tag from the decode port.
  alc_es_mode_e                     es_mode_by_tag   [logic [ALC_TAG_W-1:0]];
  logic           [ALC_ITER_W-1:0]  iterations_by_tag[logic [ALC_TAG_W-1:0]];

  always @(posedge clk_i) begin
    if (rst_ni && hi_start_o) begin
      es_mode_by_tag[dec_ctx_o.tag]    = dec_ctx_o.es_mode;
      iterations_by_tag[dec_ctx_o.tag] = dec_ctx_o.iterations;
    end
  end

  always_comb begin
    drain_es_mode    = ALC_ES_OFF;
    drain_iterations = '0;
    if (es_mode_by_tag.exists(drain_ctx_o.tag)) begin
      drain_es_mode    = es_mode_by_tag[drain_ctx_o.tag];
      drain_iterations = iterations_by_tag[drain_ctx_o.tag];
    end
  end

  // Abort edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_i;
    end
  end

  assign abort_rise  = abort_i & ~abort_q;
  assign abort_state = abort_rise[0] ? half_state_o[0] : half_state_o[1];

  // Early-stop outcome
  assign drained    = drain_valid_o && drain_ready_i;
  assign half_limit = ALC_HALF_W'({drain_iterations, 1'b0});
  assign stopped    = (drain_status_o == ALC_ST_OK) && (drain_es_mode != ALC_ES_OFF);

  // A FREE half holds no job, so alc_slice never aborts it.
  covergroup cg_abort @(posedge clk_i iff (rst_ni && abort_rise != '0));
    cp_half_state: coverpoint abort_state {
      bins loading  = {ALC_HALF_LOADING};
      bins ready    = {ALC_HALF_READY};
      bins decoding = {ALC_HALF_DECODING};
      bins decoded  = {ALC_HALF_DECODED};
      bins draining = {ALC_HALF_DRAINING};
    }
  endgroup

  covergroup cg_overlap @(posedge clk_i iff rst_ni);
    cp_load_beside_decode: coverpoint
        ((half_state_o[0] == ALC_HALF_LOADING && half_state_o[1] == ALC_HALF_DECODING) ||
         (half_state_o[1] == ALC_HALF_LOADING && half_state_o[0] == ALC_HALF_DECODING)) {
      bins seen = {1'b1};
    }
  endgroup

  // The stability rule compares two half-iterations, so its first chance is
  // the second half-iteration.
  covergroup cg_stop @(posedge clk_i iff (rst_ni && drained && stopped));
    cp_crc_first: coverpoint (drain_es_mode == ALC_ES_CRC && drain_half_iters_o == 6'd1) {
      bins seen = {1'b1};
    }
    cp_crc_last: coverpoint (drain_es_mode == ALC_ES_CRC && half_limit > 6'd1 &&
                             drain_half_iters_o == half_limit) {
      bins seen = {1'b1};
    }
    cp_stable_first: coverpoint (drain_es_mode == ALC_ES_STABLE && half_limit > 6'd2 &&
                                 drain_half_iters_o == 6'd2) {
      bins seen = {1'b1};
    }
    cp_stable_last: coverpoint (drain_es_mode == ALC_ES_STABLE && half_limit > 6'd2 &&
                                drain_half_iters_o == half_limit) {
      bins seen = {1'b1};
    }
  endgroup

  covergroup cg_unconverged @(posedge clk_i iff (rst_ni && drained));
    cp_not_converged: coverpoint (drain_status_o == ALC_ST_NOT_CONVERGED &&
                                  drain_half_iters_o == half_limit) {
      bins seen = {1'b1};
    }
  endgroup

  // A 64-couple prologue on a 48-couple block runs past the whole circle.
  covergroup cg_prologue @(posedge clk_i iff (rst_ni && hi_start_o));
    cp_wrap_n48: coverpoint (dec_ctx_o.n_couples == ALC_COUNT_W'(48) &&
                             dec_ctx_o.code.prologue > 7'd48) {
      bins seen = {1'b1};
    }
  endgroup

  cg_abort       abort_cov       = new();
  cg_overlap     overlap_cov     = new();
  cg_stop        stop_cov        = new();
  cg_unconverged unconverged_cov = new();
  cg_prologue    prologue_cov    = new();
endmodule

// ============================================================================
// Binds
// ============================================================================

bind alc_top alc_cov_top u_cov_top (.*);
bind alc_jobq_cmpl alc_cov_cmpl #(.NUM_CORES(NUM_CORES)) u_cov_cmpl (.*);
bind alc_derm alc_cov_derm u_cov_derm (.*);
bind alc_core alc_cov_core u_cov_core (.*);
