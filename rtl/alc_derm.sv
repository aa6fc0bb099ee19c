// ============================================================================
// alc_derm.sv : LLR fetch, replica sum, scale and depuncture
// ============================================================================

`include "alc_assert.svh"

// A chunk holds 384 values, so it starts on a beat boundary at every width
// from 4 to 8 bits and needs 3 beats per bit of width. Each chunk is read
// from every replica in turn and summed in the chunk accumulator.
module alc_derm
  import alc_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // load port of alc_core, one couple pair per write
  input  logic                 load_valid_i,
  output logic                 load_ready_o,
  input  alc_load_ctx_t        load_ctx_i,
  output logic                 load_we_o,
  output alc_index_t           load_addr_o,
  output alc_sys_word_t  [1:0] load_sys_o,
  output alc_par2_word_t [1:0] load_par2_o,
  output logic                 load_done_o,
  output alc_status_e          load_status_o,
  input  logic                 abort_i,
  // read client of alc_dma
  output logic                 rd_req_valid_o,
  input  logic                 rd_req_ready_i,
  output alc_mem_req_t         rd_req_o,
  input  logic                 rd_valid_i,
  output logic                 rd_ready_o,
  input  alc_rd_beat_t         rd_beat_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Lanes = ALC_NUM_STREAMS;
  localparam int unsigned MaxWidth = 8;
  localparam int unsigned ChunkValues = 384;
  localparam int unsigned ChunkRows = ChunkValues / Lanes;
  localparam int unsigned RowIndexW = $clog2(ChunkRows);
  localparam int unsigned ValueW = 15;
  localparam int unsigned MagW = 8;
  localparam int unsigned BeatCountW = 11;
  localparam int unsigned ChunkBeatsW = 5;
  localparam int unsigned RowFifoDepth = 5;
  localparam int unsigned CreditW = $clog2(RowFifoDepth + 1);
  localparam int unsigned PhaseW = $clog2(ALC_MASK_LEN);

  // ==========================================================================
  // Links between the units
  // ==========================================================================

  // Every unit reads its job fields straight from load_ctx_i, which alc_core
  // holds from the load handshake until load_done_o.

  logic                                   scan;
  logic                                   run_start;
  logic                                   run;
  logic                                   halt;
  logic [     ValueW-1:0]                 values;
  logic [ BeatCountW-1:0]                 beats;
  logic [ChunkBeatsW-1:0]                 chunk_beats;
  logic [       MagW-1:0]                 limit;
  logic [            2:0]                 need;
  logic [     PhaseW-1:0]                 phase;
  logic                                   couples_done;
  logic                                   drained;

  logic                                   extract;
  logic                                   pass_first;
  logic                                   pass_final;
  logic [  RowIndexW-1:0]                 pass_row;
  logic [      Lanes-1:0][  MaxWidth-1:0] row_values;
  logic [    CreditW-1:0]                 credit;

  logic                                   row_valid;
  logic                                   row_pop;
  logic [      Lanes-1:0][ALC_CHAN_W-1:0] row;

  // ==========================================================================
  // Job control and read requests
  // ==========================================================================

  alc_derm_ctrl u_ctrl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .load_valid_i  (load_valid_i),
    .load_ready_o  (load_ready_o),
    .load_ctx_i    (load_ctx_i),
    .load_done_o   (load_done_o),
    .load_status_o (load_status_o),
    .abort_i       (abort_i),
    .rd_req_valid_o(rd_req_valid_o),
    .rd_req_ready_i(rd_req_ready_i),
    .rd_req_o      (rd_req_o),
    .rd_valid_i    (rd_valid_i),
    .rd_ready_i    (rd_ready_o),
    .rd_last_i     (rd_beat_i.last),
    .rd_err_i      (rd_beat_i.err),
    .scan_o        (scan),
    .start_o       (run_start),
    .run_o         (run),
    .halt_o        (halt),
    .values_o      (values),
    .beats_o       (beats),
    .chunk_beats_o (chunk_beats),
    .limit_o       (limit),
    .need_i        (need),
    .phase_i       (phase),
    .load_we_i     (load_we_o),
    .couples_done_i(couples_done),
    .drained_i     (drained)
  );

  // ==========================================================================
  // Unpacking
  // ==========================================================================

  alc_derm_unpack u_unpack (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (run_start),
    .run_i        (run),
    .halt_i       (halt),
    .llr_width_i  (load_ctx_i.llr_width),
    .replicas_i   (load_ctx_i.replicas),
    .values_i     (values),
    .beats_i      (beats),
    .chunk_beats_i(chunk_beats),
    .rd_valid_i   (rd_valid_i),
    .rd_ready_o   (rd_ready_o),
    .rd_data_i    (rd_beat_i.data),
    .rd_err_i     (rd_beat_i.err),
    .extract_o    (extract),
    .pass_first_o (pass_first),
    .pass_final_o (pass_final),
    .pass_row_o   (pass_row),
    .row_values_o (row_values),
    .credit_i     (credit)
  );

  // ==========================================================================
  // Replica sum and scale
  // ==========================================================================

  alc_derm_sum u_sum (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lsb_scale_i (load_ctx_i.lsb_scale),
    .limit_i     (limit),
    .extract_i   (extract),
    .pass_first_i(pass_first),
    .pass_final_i(pass_final),
    .pass_row_i  (pass_row),
    .row_values_i(row_values),
    .credit_o    (credit),
    .row_valid_o (row_valid),
    .row_pop_i   (row_pop),
    .row_o       (row),
    .drained_o   (drained)
  );

  // ==========================================================================
  // Depuncture and couple writes
  // ==========================================================================

  alc_derm_depuncture u_depuncture (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .idle_i        (load_ready_o),
    .scan_i        (scan),
    .start_i       (run_start),
    .run_i         (run),
    .halt_i        (halt),
    .n_couples_i   (load_ctx_i.n_couples),
    .mask_i        (load_ctx_i.mask),
    .need_o        (need),
    .phase_o       (phase),
    .row_valid_i   (row_valid),
    .row_pop_o     (row_pop),
    .row_i         (row),
    .load_we_o     (load_we_o),
    .load_addr_o   (load_addr_o),
    .load_sys_o    (load_sys_o),
    .load_par2_o   (load_par2_o),
    .couples_done_o(couples_done)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_derm_idle_quiet, load_ready_o, !load_we_o && !rd_req_valid_o && !rd_ready_o)

endmodule
