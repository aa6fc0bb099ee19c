// ============================================================================
// alc_pkg.sv : shared widths, enums and structs
// ============================================================================

package alc_pkg;

  // ==========================================================================
  // Build limits
  // ==========================================================================

  localparam int unsigned ALC_MAX_CORES       = 16;
  localparam int unsigned ALC_MIN_COUPLES     = 48;
  localparam int unsigned ALC_ABS_MAX_COUPLES = 2048;
  localparam int unsigned ALC_NUM_RINGS       = 4;
  localparam int unsigned ALC_NUM_PROFILES    = 8;
  localparam int unsigned ALC_NUM_MASKS       = 6;
  localparam int unsigned ALC_NUM_STREAMS     = 6;
  localparam int unsigned ALC_MAX_ITER        = 16;
  localparam int unsigned ALC_MAX_REPLICAS    = 4;
  localparam int unsigned ALC_MAX_PROLOGUE    = 64;
  localparam int unsigned ALC_MAX_WINDOW      = 64;
  localparam int unsigned ALC_MAX_WINDOWS     = 64;
  localparam int unsigned ALC_MAX_PERIOD      = 7;
  localparam int unsigned ALC_MASK_LEN        = 32;
  localparam int unsigned ALC_NUM_STATES      = 8;

  // ==========================================================================
  // Bus widths
  // ==========================================================================

  localparam int unsigned ALC_ADDR_W       = 48;
  localparam int unsigned ALC_DATA_W       = 128;
  localparam int unsigned ALC_STRB_W       = ALC_DATA_W / 8;
  localparam int unsigned ALC_ID_W         = 5;
  localparam int unsigned ALC_LEN_W        = 4;
  localparam int unsigned ALC_MAX_BEATS    = 16;
  localparam int unsigned ALC_LITE_ADDR_W  = 16;
  localparam int unsigned ALC_LITE_DATA_W  = 32;
  localparam int unsigned ALC_NUM_CLIENTS  = ALC_MAX_CORES + 1;
  localparam int unsigned ALC_MAX_RD_OUT   = 16;
  localparam int unsigned ALC_MAX_WR_OUT   = 8;

  // ==========================================================================
  // Field widths
  // ==========================================================================

  localparam int unsigned ALC_COUNT_W      = 12;
  localparam int unsigned ALC_INDEX_W      = 11;
  localparam int unsigned ALC_RES_W        = 3;
  localparam int unsigned ALC_STATE_W      = 3;
  localparam int unsigned ALC_CHAN_W       = 6;
  localparam int unsigned ALC_LLR_W        = 8;
  localparam int unsigned ALC_APR_W        = 10;
  localparam int unsigned ALC_METRIC_W     = 11;
  localparam int unsigned ALC_CMETRIC_W    = 13;
  localparam int unsigned ALC_EXT_RAW_W    = 13;
  localparam int unsigned ALC_SCALE_W      = 5;
  localparam int unsigned ALC_ITER_W       = 5;
  localparam int unsigned ALC_HALF_W       = 6;
  localparam int unsigned ALC_PROLOGUE_W   = 7;
  localparam int unsigned ALC_PERIOD_W     = 6;
  localparam int unsigned ALC_TAG_W        = 32;
  localparam int unsigned ALC_SLOT_W       = 16;
  localparam int unsigned ALC_RING_W       = 2;
  localparam int unsigned ALC_PROFILE_W    = 3;
  localparam int unsigned ALC_MASK_IDX_W   = 3;
  localparam int unsigned ALC_ERRCNT_W     = 16;
  localparam int unsigned ALC_CRC_W        = 32;
  localparam int unsigned ALC_CRC_LEN_W    = 6;
  localparam int unsigned ALC_LOG2SIZE_W   = 4;
  localparam int unsigned ALC_WDOG_W       = 32;

  localparam int signed   ALC_CHAN_MAX     = 31;
  localparam int signed   ALC_LLR_MAX      = 127;
  localparam int signed   ALC_APR_CLIP     = -217;

  localparam int unsigned ALC_DESC_BYTES   = 64;
  localparam int unsigned ALC_DESC_BEATS   = 4;
  localparam int unsigned ALC_RECORD_BYTES = 16;

  typedef logic [ALC_INDEX_W-1:0]    alc_index_t;
  typedef logic [ALC_COUNT_W-1:0]    alc_count_t;
  typedef logic [ALC_ADDR_W-1:0]     alc_addr_t;
  typedef logic [ALC_DATA_W-1:0]     alc_data_t;
  typedef logic [ALC_ID_W-1:0]       alc_id_t;
  typedef logic [ALC_LEN_W-1:0]      alc_len_t;
  typedef logic signed [ALC_CHAN_W-1:0]    alc_chan_t;
  typedef logic signed [ALC_LLR_W-1:0]     alc_llr_t;
  typedef logic signed [ALC_APR_W-1:0]     alc_apr_t;
  typedef logic [ALC_METRIC_W-1:0]         alc_metric_t;
  typedef logic [ALC_NUM_STATES-1:0][ALC_METRIC_W-1:0] alc_metrics_t;

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  typedef enum logic [7:0] {
    ALC_ST_OK               = 8'h00,
    ALC_ST_NOT_CONVERGED    = 8'h01,
    ALC_ST_BAD_LENGTH       = 8'h10,
    ALC_ST_PROFILE_DISABLED = 8'h11,
    ALC_ST_BAD_MASK         = 8'h12,
    ALC_ST_BAD_ITER         = 8'h13,
    ALC_ST_BAD_REPLICA      = 8'h14,
    ALC_ST_BAD_LLR_FORMAT   = 8'h15,
    ALC_ST_BAD_MODE         = 8'h16,
    ALC_ST_BAD_CODE         = 8'h17,
    ALC_ST_BAD_PERMUTATION  = 8'h18,
    ALC_ST_BAD_CIRCULATION  = 8'h19,
    ALC_ST_BAD_ADDRESS      = 8'h1A,
    ALC_ST_DESC_READ_ERR    = 8'h20,
    ALC_ST_LLR_READ_ERR     = 8'h21,
    ALC_ST_WRITE_ERR        = 8'h22,
    ALC_ST_TIMEOUT          = 8'h23,
    ALC_ST_ABORTED          = 8'h24
  } alc_status_e;

  typedef enum logic [1:0] {
    ALC_ES_OFF    = 2'd0,
    ALC_ES_STABLE = 2'd1,
    ALC_ES_CRC    = 2'd2,
    ALC_ES_EITHER = 2'd3
  } alc_es_mode_e;

  typedef enum logic [1:0] {
    ALC_REENC_OFF      = 2'd0,
    ALC_REENC_MOTHER   = 2'd1,
    ALC_REENC_PUNCTURE = 2'd2,
    ALC_REENC_RSVD     = 2'd3
  } alc_reenc_mode_e;

  typedef enum logic [2:0] {
    ALC_HALF_FREE     = 3'd0,
    ALC_HALF_LOADING  = 3'd1,
    ALC_HALF_READY    = 3'd2,
    ALC_HALF_DECODING = 3'd3,
    ALC_HALF_DECODED  = 3'd4,
    ALC_HALF_DRAINING = 3'd5
  } alc_half_state_e;

  // stream order inside a couple of the LLR and re-encoded streams
  typedef enum logic [2:0] {
    ALC_STREAM_A  = 3'd0,
    ALC_STREAM_B  = 3'd1,
    ALC_STREAM_Y1 = 3'd2,
    ALC_STREAM_W1 = 3'd3,
    ALC_STREAM_Y2 = 3'd4,
    ALC_STREAM_W2 = 3'd5
  } alc_stream_e;

  // ==========================================================================
  // Descriptor (64 bytes, word 0 in bits 31:0)
  // ==========================================================================

  typedef struct packed {
    logic [63:0]       code_addr;
    logic [63:0]       dec_addr;
    logic [3:0][63:0]  llr_addr;
    logic [31:0]       reserved3;
    logic [31:0]       tag;
    logic [16:0]       reserved1;
    alc_reenc_mode_e   reenc_mode;
    logic [2:0]        replicas;
    logic [5:0]        lsb_scale;
    logic [3:0]        llr_width;
    logic [4:0]        reserved0b;
    alc_es_mode_e      es_mode;
    logic [4:0]        iterations;
    logic              reserved0a;
    logic [2:0]        mask;
    logic              reserved0;
    logic [2:0]        profile;
    logic [11:0]       n_couples;
  } alc_desc_t;

  // ==========================================================================
  // Completion record (16 bytes, word 0 in bits 31:0)
  // ==========================================================================

  typedef struct packed {
    logic [31:0]       crc_value;
    logic [15:0]       chan_errors;
    logic [3:0]        reserved2b;
    logic              reserved2a;
    logic              crc_checked;
    logic              enc_end_err;
    logic              crc_pass;
    logic [1:0]        reserved2;
    logic [5:0]        half_iters;
    logic [15:0]       slot;
    logic [5:0]        reserved1;
    logic [1:0]        ring;
    alc_status_e       status;
    logic [31:0]       tag;
  } alc_record_t;

  // ==========================================================================
  // Profile fields as a job carries them
  // ==========================================================================

  typedef struct packed {
    logic [2:0]  fb_taps;
    logic [3:0]  y_taps;
    logic [3:0]  w_taps;
    logic [2:0]  period;
    logic        swap_en;
    logic        window64;
    logic [6:0]  prologue;
  } alc_code_t;

  typedef struct packed {
    logic [ALC_NUM_STREAMS-1:0][ALC_MASK_LEN-1:0] pattern;
    logic [ALC_PERIOD_W-1:0]                      period;
  } alc_mask_t;

  typedef struct packed {
    logic [ALC_INDEX_W-1:0]       p0;
    logic [3:0][ALC_INDEX_W-1:0]  q;
    logic [ALC_RES_W-1:0]         p0_mod_p;
    logic [3:0][ALC_RES_W-1:0]    q_mod_p;
    logic [ALC_RES_W-1:0]         n_mod_p;
  } alc_perm_cfg_t;

  typedef struct packed {
    logic [ALC_CRC_W-1:0]     poly;
    logic [ALC_CRC_W-1:0]     init;
    logic [ALC_CRC_LEN_W-1:0] len;
  } alc_crc_cfg_t;

  // ==========================================================================
  // Job context copied into a core half at dispatch
  // ==========================================================================

  typedef struct packed {
    logic [ALC_TAG_W-1:0]                          tag;
    logic [ALC_RING_W-1:0]                         ring;
    logic [ALC_SLOT_W-1:0]                         slot;
    logic [ALC_COUNT_W-1:0]                        n_couples;
    logic [ALC_ITER_W-1:0]                         iterations;
    alc_es_mode_e                                  es_mode;
    logic [3:0]                                    llr_width;
    logic [5:0]                                    lsb_scale;
    logic [2:0]                                    replicas;
    alc_reenc_mode_e                               reenc_mode;
    logic [ALC_MAX_REPLICAS-1:0][ALC_ADDR_W-1:0]   llr_addr;
    logic [ALC_ADDR_W-1:0]                         dec_addr;
    logic [ALC_ADDR_W-1:0]                         code_addr;
    alc_code_t                                     code;
    alc_perm_cfg_t                                 perm;
    logic [ALC_MAX_ITER-1:0][ALC_SCALE_W-1:0]      scale;
    alc_mask_t                                     mask;
    logic [ALC_NUM_STATES-1:0][ALC_STATE_W-1:0]    circ_row;
    alc_crc_cfg_t                                  crc;
  } alc_job_ctx_t;

  // ==========================================================================
  // Context ports of alc_core, each with the fields its readers use
  // ==========================================================================

  // load port, read by alc_derm
  typedef struct packed {
    logic [ALC_TAG_W-1:0]                          tag;
    logic [ALC_COUNT_W-1:0]                        n_couples;
    logic [3:0]                                    llr_width;
    logic [5:0]                                    lsb_scale;
    logic [2:0]                                    replicas;
    logic [ALC_MAX_REPLICAS-1:0][ALC_ADDR_W-1:0]   llr_addr;
    alc_mask_t                                     mask;
  } alc_load_ctx_t;

  // decode port, read in alc_core and by alc_enc_acc
  typedef struct packed {
    logic [ALC_TAG_W-1:0]                          tag;
    logic [ALC_COUNT_W-1:0]                        n_couples;
    logic [ALC_ITER_W-1:0]                         iterations;
    alc_es_mode_e                                  es_mode;
    alc_code_t                                     code;
    alc_perm_cfg_t                                 perm;
    logic [ALC_MAX_ITER-1:0][ALC_SCALE_W-1:0]      scale;
    alc_crc_cfg_t                                  crc;
  } alc_dec_ctx_t;

  // code fields of the re-encoder, without the window and prologue
  typedef struct packed {
    logic [2:0]  fb_taps;
    logic [3:0]  y_taps;
    logic [3:0]  w_taps;
    logic [2:0]  period;
    logic        swap_en;
  } alc_enc_code_t;

  // drain port, read by alc_enc and alc_out
  typedef struct packed {
    logic [ALC_TAG_W-1:0]                          tag;
    logic [ALC_RING_W-1:0]                         ring;
    logic [ALC_SLOT_W-1:0]                         slot;
    logic [ALC_COUNT_W-1:0]                        n_couples;
    alc_reenc_mode_e                               reenc_mode;
    logic [ALC_ADDR_W-1:0]                         dec_addr;
    logic [ALC_ADDR_W-1:0]                         code_addr;
    alc_enc_code_t                                 code;
    alc_perm_cfg_t                                 perm;
    alc_mask_t                                     mask;
    logic [ALC_NUM_STATES-1:0][ALC_STATE_W-1:0]    circ_row;
    alc_crc_cfg_t                                  crc;
  } alc_drain_ctx_t;

  // port views of a whole context
  // verilator lint_off UNUSEDSIGNAL
  function automatic alc_load_ctx_t alc_load_view(input alc_job_ctx_t ctx);
    alc_load_ctx_t view;
    view.tag       = ctx.tag;
    view.n_couples = ctx.n_couples;
    view.llr_width = ctx.llr_width;
    view.lsb_scale = ctx.lsb_scale;
    view.replicas  = ctx.replicas;
    view.llr_addr  = ctx.llr_addr;
    view.mask      = ctx.mask;
    return view;
  endfunction

  function automatic alc_dec_ctx_t alc_dec_view(input alc_job_ctx_t ctx);
    alc_dec_ctx_t view;
    view.tag        = ctx.tag;
    view.n_couples  = ctx.n_couples;
    view.iterations = ctx.iterations;
    view.es_mode    = ctx.es_mode;
    view.code       = ctx.code;
    view.perm       = ctx.perm;
    view.scale      = ctx.scale;
    view.crc        = ctx.crc;
    return view;
  endfunction

  function automatic alc_drain_ctx_t alc_drain_view(input alc_job_ctx_t ctx);
    alc_drain_ctx_t view;
    view.tag          = ctx.tag;
    view.ring         = ctx.ring;
    view.slot         = ctx.slot;
    view.n_couples    = ctx.n_couples;
    view.reenc_mode   = ctx.reenc_mode;
    view.dec_addr     = ctx.dec_addr;
    view.code_addr    = ctx.code_addr;
    view.code.fb_taps = ctx.code.fb_taps;
    view.code.y_taps  = ctx.code.y_taps;
    view.code.w_taps  = ctx.code.w_taps;
    view.code.period  = ctx.code.period;
    view.code.swap_en = ctx.code.swap_en;
    view.perm         = ctx.perm;
    view.mask         = ctx.mask;
    view.circ_row     = ctx.circ_row;
    view.crc          = ctx.crc;
    return view;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Validation admits only aligned addresses below the manager's address
  // width, so the other address bits of a job are zero and need no flops.
  function automatic alc_job_ctx_t alc_job_kept_addrs(input alc_job_ctx_t ctx,
                                                      input int unsigned addr_width);
    alc_job_ctx_t kept_ctx;
    alc_addr_t    kept;
    kept = ALC_ADDR_W'((64'd1 << ((addr_width < ALC_ADDR_W) ? addr_width : ALC_ADDR_W)) - 64'd1) &
           ~ALC_ADDR_W'(15);
    kept_ctx = ctx;
    for (int unsigned replica = 0; replica < ALC_MAX_REPLICAS; replica++) begin
      kept_ctx.llr_addr[replica] = ctx.llr_addr[replica] & kept;
    end
    kept_ctx.dec_addr  = ctx.dec_addr & kept;
    kept_ctx.code_addr = ctx.code_addr & kept;
    return kept_ctx;
  endfunction

  // Validation admits N up to the build's MAX_COUPLES and P0 and Q0 to Q3
  // below N, so their upper bits are zero and need no flops either.
  function automatic alc_job_ctx_t alc_job_kept_sizes(input alc_job_ctx_t ctx,
                                                      input int unsigned max_couples);
    alc_job_ctx_t kept_ctx;
    alc_count_t   count_kept;
    alc_index_t   index_kept;
    count_kept = ALC_COUNT_W'((64'd1 << $clog2(max_couples + 1)) - 64'd1);
    index_kept = ALC_INDEX_W'((64'd1 << $clog2(max_couples)) - 64'd1);
    kept_ctx = ctx;
    kept_ctx.n_couples = ctx.n_couples & count_kept;
    kept_ctx.perm.p0   = ctx.perm.p0 & index_kept;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      kept_ctx.perm.q[lane] = ctx.perm.q[lane] & index_kept;
    end
    return kept_ctx;
  endfunction

  // ==========================================================================
  // Memory client ports of alc_dma
  // ==========================================================================

  typedef struct packed {
    logic [ALC_ADDR_W-1:0] addr;
    logic [ALC_LEN_W-1:0]  len;
  } alc_mem_req_t;

  typedef struct packed {
    logic [ALC_DATA_W-1:0] data;
    logic                  last;
    logic                  err;
  } alc_rd_beat_t;

  typedef struct packed {
    logic [ALC_DATA_W-1:0] data;
    logic                  last;
  } alc_wr_beat_t;

  // ==========================================================================
  // Ring registers towards alc_jobq
  // ==========================================================================

  typedef struct packed {
    logic [ALC_ADDR_W-1:0]     base;
    logic [ALC_LOG2SIZE_W-1:0] log2size;
    logic [ALC_SLOT_W-1:0]     prod;
    logic                      enable;
    logic                      abort_req;
  } alc_ring_cfg_t;

  typedef struct packed {
    logic [ALC_SLOT_W-1:0]     cons;
    logic                      active;
    logic                      halted;
    logic                      abort_busy;
  } alc_ring_stat_t;

  typedef struct packed {
    logic [ALC_ADDR_W-1:0]     base;
    logic [ALC_LOG2SIZE_W-1:0] log2size;
    logic [ALC_SLOT_W-1:0]     cons;
    logic                      enable;
  } alc_cring_cfg_t;

  // events from alc_jobq into the interrupt and error registers
  typedef struct packed {
    logic                      record_done;
    logic [ALC_NUM_RINGS-1:0]  abort_done;
    logic                      ring_halt;
    logic                      cwrite_err;
    logic                      job_err;
  } alc_irq_event_t;

  typedef struct packed {
    logic                  valid;
    alc_status_e           status;
    logic [ALC_RING_W-1:0] ring;
    logic [ALC_SLOT_W-1:0] slot;
    logic [ALC_TAG_W-1:0]  tag;
  } alc_err_event_t;

  // ==========================================================================
  // Decoder core streams
  // ==========================================================================

  // channel and a-priori inputs of one trellis step, in the decoder's own
  // couple orientation (swap already applied)
  typedef struct packed {
    alc_chan_t a;
    alc_chan_t b;
    alc_chan_t y;
    alc_chan_t w;
    alc_llr_t  la;
    alc_llr_t  lb;
    alc_llr_t  lc;
  } alc_step_in_t;

  // where the results of one step are written
  typedef struct packed {
    logic [ALC_INDEX_W-1:0] addr;
    logic                   swap;
    logic [ALC_RES_W-1:0]   nat_res;
    logic [ALC_RES_W-1:0]   ord_res;
  } alc_step_meta_t;

  // one extrinsic and decision result, still in the decoder's orientation
  typedef struct packed {
    alc_step_meta_t meta;
    alc_llr_t       la;
    alc_llr_t       lb;
    alc_llr_t       lc;
    logic [1:0]     decision;
  } alc_step_out_t;

  // input RAM words of a job half (value A in the low bits)
  typedef struct packed {
    alc_chan_t w1;
    alc_chan_t y1;
    alc_chan_t b;
    alc_chan_t a;
  } alc_sys_word_t;

  typedef struct packed {
    alc_chan_t w2;
    alc_chan_t y2;
  } alc_par2_word_t;

  // half-iteration set-up for alc_siso
  typedef struct packed {
    logic                   dec2;
    logic                   first;
    logic [ALC_COUNT_W-1:0] n_couples;
    logic                   window64;
    logic [6:0]             prologue;
    logic [ALC_SCALE_W-1:0] scale;
  } alc_hi_cfg_t;

  // ==========================================================================
  // Register map (byte offsets on the AXI4-Lite port)
  // ==========================================================================

  localparam logic [15:0] ALC_REG_ID          = 16'h0000;
  localparam logic [15:0] ALC_REG_CONFIG      = 16'h0004;
  localparam logic [15:0] ALC_REG_CTRL        = 16'h0008;
  localparam logic [15:0] ALC_REG_STATUS      = 16'h000C;
  localparam logic [15:0] ALC_REG_IRQ_ENABLE  = 16'h0010;
  localparam logic [15:0] ALC_REG_IRQ_STATUS  = 16'h0014;
  localparam logic [15:0] ALC_REG_ERR_STATUS  = 16'h0018;
  localparam logic [15:0] ALC_REG_ERR_INFO    = 16'h001C;
  localparam logic [15:0] ALC_REG_ERR_TAG     = 16'h0020;
  localparam logic [15:0] ALC_REG_WDOG_LIMIT  = 16'h0024;
  localparam logic [15:0] ALC_REG_CWERR_SLOT  = 16'h0028;
  localparam logic [15:0] ALC_REG_CWERR_TAG   = 16'h002C;
  localparam logic [15:0] ALC_REG_CORE_BUSY   = 16'h0030;

  localparam logic [15:0] ALC_REG_RING_BASE   = 16'h0100;
  localparam logic [15:0] ALC_REG_RING_STRIDE = 16'h0020;
  localparam logic [15:0] ALC_REG_CRING_BASE  = 16'h0180;

  // offsets inside one ring block
  localparam logic [15:0] ALC_RING_BASE_LO    = 16'h0000;
  localparam logic [15:0] ALC_RING_BASE_HI    = 16'h0004;
  localparam logic [15:0] ALC_RING_SIZE       = 16'h0008;
  localparam logic [15:0] ALC_RING_PROD       = 16'h000C;
  localparam logic [15:0] ALC_RING_CONS       = 16'h0010;
  localparam logic [15:0] ALC_RING_CTRL       = 16'h0014;
  localparam logic [15:0] ALC_RING_STATUS     = 16'h0018;

  localparam logic [15:0] ALC_REG_PROFILE_BASE   = 16'h1000;
  localparam logic [15:0] ALC_REG_PROFILE_STRIDE = 16'h0200;

  // offsets inside one profile block
  localparam logic [15:0] ALC_PROF_CTRL       = 16'h0000;
  localparam logic [15:0] ALC_PROF_STATUS     = 16'h0004;
  localparam logic [15:0] ALC_PROF_CODE       = 16'h0008;
  localparam logic [15:0] ALC_PROF_P0         = 16'h000C;
  localparam logic [15:0] ALC_PROF_Q0         = 16'h0010;
  localparam logic [15:0] ALC_PROF_CRC_POLY   = 16'h0020;
  localparam logic [15:0] ALC_PROF_CRC_INIT   = 16'h0024;
  localparam logic [15:0] ALC_PROF_CRC_LEN    = 16'h0028;
  localparam logic [15:0] ALC_PROF_CIRC_VALID = 16'h0030;
  localparam logic [15:0] ALC_PROF_CIRC_ROW0  = 16'h0040;
  localparam logic [15:0] ALC_PROF_SCALE0     = 16'h0060;
  localparam logic [15:0] ALC_PROF_MASK0      = 16'h0080;
  localparam logic [15:0] ALC_PROF_MASK_STRIDE = 16'h0020;
  localparam logic [15:0] ALC_PROF_TABLE_END  = 16'h0140;

  localparam logic [31:0] ALC_ID_VALUE        = 32'h414C_4331;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  typedef logic [3:0][ALC_APR_W-1:0]             alc_apr_vec_t;
  typedef logic [3:0][ALC_CHAN_W+1:0]            alc_sys_vec_t;
  typedef logic [3:0][ALC_CHAN_W:0]              alc_par_vec_t;

  // a-priori vector, normalized to a largest entry of 0 and clipped
  function automatic alc_apr_vec_t alc_apr_vector(input alc_llr_t la,
                                                  input alc_llr_t lb,
                                                  input alc_llr_t lc);
    alc_apr_t prior[4];
    alc_apr_t prior_max;
    alc_apr_t shifted;
    alc_apr_vec_t apr;
    prior[0]  = '0;
    prior[1]  = -alc_apr_t'(la);
    prior[2]  = -alc_apr_t'(lb);
    prior[3]  = -alc_apr_t'(lc);
    prior_max = prior[0];
    for (int z = 1; z < 4; z++) begin
      if (prior[z] > prior_max) begin
        prior_max = prior[z];
      end
    end
    for (int z = 0; z < 4; z++) begin
      shifted = prior[z] - prior_max;
      apr[z]  = (shifted < alc_apr_t'(ALC_APR_CLIP)) ? alc_apr_t'(ALC_APR_CLIP) : shifted;
    end
    return apr;
  endfunction

  // systematic branch term of each input z = 2A + B
  function automatic alc_sys_vec_t alc_sys_terms(input alc_chan_t a, input alc_chan_t b);
    logic signed [ALC_CHAN_W+1:0] sys;
    alc_sys_vec_t terms;
    for (int z = 0; z < 4; z++) begin
      sys = '0;
      if (z[1]) begin
        sys = sys - (ALC_CHAN_W + 2)'(a);
      end
      if (z[0]) begin
        sys = sys - (ALC_CHAN_W + 2)'(b);
      end
      terms[z] = sys;
    end
    return terms;
  endfunction

  // next state of the constituent encoder (decoder.rst, trellis)
  function automatic logic [2:0] alc_next_state(input logic [2:0] state,
                                                input logic [1:0] couple,
                                                input logic [2:0] fb_taps);
    logic s1;
    logic s2;
    logic s3;
    logic a;
    logic b;
    logic t;
    s1 = state[2];
    s2 = state[1];
    s3 = state[0];
    a  = couple[1];
    b  = couple[0];
    t  = a ^ b ^ (fb_taps[0] & s1) ^ (fb_taps[1] & s2) ^ (fb_taps[2] & s3);
    return {t, s1 ^ b, s2 ^ b};
  endfunction

  // parity bit for taps on {s3, s2, s1, t}
  function automatic logic alc_parity(input logic [2:0] state,
                                      input logic [1:0] couple,
                                      input logic [2:0] fb_taps,
                                      input logic [3:0] taps);
    logic t;
    t = couple[1] ^ couple[0] ^ (fb_taps[0] & state[2]) ^ (fb_taps[1] & state[1]) ^
        (fb_taps[2] & state[0]);
    return (taps[0] & t) ^ (taps[1] & state[2]) ^ (taps[2] & state[1]) ^ (taps[3] & state[0]);
  endfunction

  // branch selection of one transition: input A and the two parity bits
  typedef struct packed {
    logic a;
    logic y;
    logic w;
  } alc_branch_t;

  // indexed by source state, input B and the first bit t of the next state
  typedef alc_branch_t [ALC_NUM_STATES-1:0][1:0][1:0] alc_trellis_t;

  // Every transition keeps its source and next state whatever the taps, so
  // only its input A and parity bits are looked up here.
  function automatic alc_trellis_t alc_trellis_table(input logic [2:0] fb_taps,
                                                     input logic [3:0] y_taps,
                                                     input logic [3:0] w_taps);
    alc_trellis_t table_out;
    logic [2:0]   state;
    logic [1:0]   couple;
    logic         a;
    for (int s = 0; s < ALC_NUM_STATES; s++) begin
      for (int b = 0; b < 2; b++) begin
        for (int t = 0; t < 2; t++) begin
          state  = 3'(s);
          a      = 1'(t) ^ 1'(b) ^ (fb_taps[0] & state[2]) ^ (fb_taps[1] & state[1]) ^
                   (fb_taps[2] & state[0]);
          couple = {a, 1'(b)};
          table_out[s][b][t].a = a;
          table_out[s][b][t].y = alc_parity(state, couple, fb_taps, y_taps);
          table_out[s][b][t].w = alc_parity(state, couple, fb_taps, w_taps);
        end
      end
    end
    return table_out;
  endfunction

endpackage
