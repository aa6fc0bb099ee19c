// ============================================================================
// alc_core.sv : job halves, decoder RAMs and half-iteration loop
// ============================================================================

`include "alc_assert.svh"

module alc_core
  import alc_pkg::*;
#(
  parameter int unsigned MAX_COUPLES = 2048
) (
  input logic clk_i,
  input logic rst_ni,

  // dispatch
  input  logic         disp_valid_i,
  output logic         disp_ready_o,
  input  alc_job_ctx_t disp_ctx_i,
  output logic         idle_o,
  output logic         busy_o,

  // loading, one couple pair per write
  output logic                 load_valid_o,
  input  logic                 load_ready_i,
  output alc_load_ctx_t        load_ctx_o,
  input  logic                 load_we_i,
  input  alc_index_t           load_addr_i,
  input  alc_sys_word_t  [1:0] load_sys_i,
  input  alc_par2_word_t [1:0] load_par2_i,
  input  logic                 load_done_i,
  input  alc_status_e          load_status_i,

  // abort, one level per half
  input logic [1:0] abort_i,

  // half owners
  output alc_half_state_e [1:0] half_state_o,
  output logic                  load_ptr_o,
  output logic                  dec_ptr_o,
  output logic                  drain_ptr_o,

  // decision writes
  output logic                         hi_start_o,
  output logic                         hi_dec2_o,
  output logic                         hi_end_o,
  output logic                         hi_last_o,
  output logic                         dw_valid_o,
  output logic         [          1:0] dw_bits_o,
  output logic                         dw_swap_o,
  output logic         [ALC_RES_W-1:0] dw_nat_res_o,
  output logic         [ALC_RES_W-1:0] dw_ord_res_o,
  output alc_dec_ctx_t                 dec_ctx_o,

  // draining
  output logic                            drain_valid_o,
  input  logic                            drain_ready_i,
  output alc_drain_ctx_t                  drain_ctx_o,
  output alc_status_e                     drain_status_o,
  output logic           [ALC_HALF_W-1:0] drain_half_iters_o,
  output logic                            drain_last_dec2_o,
  input  logic                            drain_rd_i,
  input  alc_index_t                      drain_nat_addr_i,
  input  alc_index_t                      drain_int_addr_i,
  output logic           [           1:0] drain_nat_dec_o,
  output logic           [           1:0] drain_int_dec_o,
  output alc_sys_word_t                   drain_sys_o,
  output alc_par2_word_t                  drain_par2_o,
  input  logic                            drain_done_i,

  // monitor
  output logic                         mon_ext_we_o,
  output alc_index_t                   mon_ext_addr_o,
  output logic       [3*ALC_LLR_W-1:0] mon_ext_data_o,
  output logic                         mon_dec_we_o,
  output alc_index_t                   mon_dec_addr_o,
  output logic       [            1:0] mon_dec_bits_o,
  output logic       [ ALC_HALF_W-1:0] mon_half_iter_o,
  output logic       [  ALC_TAG_W-1:0] mon_tag_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumHalves = 2;
  localparam int unsigned AddrWidth = $clog2(MAX_COUPLES);
  localparam int unsigned ExtWidth = 3 * ALC_LLR_W;
  localparam int unsigned DecWidth = 2;
  localparam int unsigned RowCouples = 8;
  localparam int unsigned RowDepth = MAX_COUPLES / RowCouples;
  localparam int unsigned RowWidth = $clog2(RowDepth);
  localparam int unsigned BankWidth = $clog2(RowCouples);
  localparam int unsigned PairDepth = MAX_COUPLES / 2;
  localparam int unsigned PairWidth = $clog2(PairDepth);
  localparam int unsigned CrcCouples = 16;
  localparam int unsigned CrcDepth = MAX_COUPLES / CrcCouples;
  localparam int unsigned CrcRowWidth = $clog2(CrcDepth);
  localparam int unsigned CrcBankWidth = $clog2(CrcCouples);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [ExtWidth-1:0] ext_word_t;
  typedef logic [DecWidth-1:0] dec_bits_t;
  typedef logic [ALC_HALF_W-1:0] half_iter_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [2*RowCouples-1:0] row_bits_t;
  typedef logic [PairWidth-1:0] pair_t;
  typedef logic [CrcRowWidth-1:0] crc_row_t;
  typedef logic [CrcBankWidth-1:0] crc_bank_t;
  typedef logic [2*CrcCouples-1:0] crc_bits_t;

  // ==========================================================================
  // Half ownership and sequencing
  // ==========================================================================

  alc_half_state_e [NumHalves-1:0] half_state;
  logic                            load_ptr;
  logic                            dec_ptr;
  logic                            drain_ptr;
  alc_dec_ctx_t                    dec_ctx;
  logic                            hi_start;
  logic                            hi_end;
  logic                            hi_last;
  logic                            hi_dec2;
  half_iter_t                      half_iter;
  logic                            siso_done;
  logic                            siso_out_valid;
  logic                            wb_valid_q;
  logic                            check_valid_q;
  logic                            changed_q;
  logic                            hi_cancel;
  logic                            hi_hold;
  logic                            siso_idle;
  logic                            fetch_busy;
  logic                            fetch_idle;
  logic                            crc_begin;
  logic                            crc_last;
  logic                            crc_stop;
  logic                            crc_busy;
  logic                            crc_hold;
  logic                            crc_done;
  logic                            crc_pass;

  alc_core_ctrl #(
    .MAX_COUPLES(MAX_COUPLES)
  ) u_ctrl (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .disp_valid_i      (disp_valid_i),
    .disp_ready_o      (disp_ready_o),
    .disp_ctx_i        (disp_ctx_i),
    .idle_o            (idle_o),
    .busy_o            (busy_o),
    .load_valid_o      (load_valid_o),
    .load_ready_i      (load_ready_i),
    .load_ctx_o        (load_ctx_o),
    .load_we_i         (load_we_i),
    .load_done_i       (load_done_i),
    .load_status_i     (load_status_i),
    .abort_i           (abort_i),
    .drain_valid_o     (drain_valid_o),
    .drain_ready_i     (drain_ready_i),
    .drain_ctx_o       (drain_ctx_o),
    .drain_status_o    (drain_status_o),
    .drain_half_iters_o(drain_half_iters_o),
    .drain_last_dec2_o (drain_last_dec2_o),
    .drain_done_i      (drain_done_i),
    .half_state_o      (half_state),
    .load_ptr_o        (load_ptr),
    .dec_ptr_o         (dec_ptr),
    .drain_ptr_o       (drain_ptr),
    .dec_ctx_o         (dec_ctx),
    .hi_start_o        (hi_start),
    .hi_end_o          (hi_end),
    .hi_last_o         (hi_last),
    .hi_dec2_o         (hi_dec2),
    .half_iter_o       (half_iter),
    .hi_cancel_o       (hi_cancel),
    .hi_hold_o         (hi_hold),
    .siso_done_i       (siso_done),
    .engine_idle_i     (siso_idle && fetch_idle),
    .pipe_busy_i       (siso_out_valid || wb_valid_q || check_valid_q),
    .pipe_tail_i       (check_valid_q && !wb_valid_q && !siso_out_valid),
    .changed_i         (changed_q),
    .crc_begin_o       (crc_begin),
    .crc_last_o        (crc_last),
    .crc_stop_o        (crc_stop),
    .crc_busy_i        (crc_busy),
    .crc_hold_i        (crc_hold),
    .crc_done_i        (crc_done),
    .crc_pass_i        (crc_pass)
  );

  // ==========================================================================
  // Step fetch
  // ==========================================================================

  alc_hi_cfg_t    hi_cfg;
  logic           zero_apr;
  logic           fetch_sys_rd;
  alc_index_t     fetch_sys_addr;
  logic           fetch_par2_rd;
  alc_index_t     fetch_par2_addr;
  logic           fetch_ext_rd;
  alc_index_t     fetch_ext_addr;
  alc_sys_word_t  fetch_sys_rdata;
  alc_par2_word_t fetch_par2_rdata;
  ext_word_t      fetch_ext_rdata;

  logic           siso_in_valid;
  logic           siso_in_ready;
  alc_step_in_t   siso_in_step;
  alc_step_meta_t siso_in_meta;
  alc_step_out_t  siso_out;

  assign zero_apr         = (half_iter == half_iter_t'(1));

  assign hi_cfg.dec2      = hi_dec2;
  assign hi_cfg.first     = (half_iter <= half_iter_t'(2));
  assign hi_cfg.n_couples = dec_ctx.n_couples;
  assign hi_cfg.window64  = dec_ctx.code.window64;
  assign hi_cfg.prologue  = dec_ctx.code.prologue;
  assign hi_cfg.scale     = dec_ctx.scale[4'((half_iter-1'b1)>>1)];

  alc_core_fetch u_fetch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (hi_start),
    .cancel_i    (hi_cancel),
    .dec2_i      (hi_dec2),
    .first_i     (hi_cfg.first),
    .zero_apr_i  (zero_apr),
    .n_i         (dec_ctx.n_couples),
    .swap_en_i   (dec_ctx.code.swap_en),
    .period_i    (dec_ctx.code.period),
    .prologue_i  (dec_ctx.code.prologue),
    .perm_i      (dec_ctx.perm),
    .sys_rd_o    (fetch_sys_rd),
    .sys_addr_o  (fetch_sys_addr),
    .par2_rd_o   (fetch_par2_rd),
    .par2_addr_o (fetch_par2_addr),
    .ext_rd_o    (fetch_ext_rd),
    .ext_addr_o  (fetch_ext_addr),
    .sys_rdata_i (fetch_sys_rdata),
    .par2_rdata_i(fetch_par2_rdata),
    .ext_rdata_i (fetch_ext_rdata),
    .in_valid_o  (siso_in_valid),
    .in_ready_i  (siso_in_ready),
    .in_step_o   (siso_in_step),
    .in_meta_o   (siso_in_meta),
    .busy_o      (fetch_busy),
    .idle_o      (fetch_idle)
  );

  // ==========================================================================
  // SISO
  // ==========================================================================

  alc_siso u_siso (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .code_i     (dec_ctx.code),
    .hi_start_i (hi_start),
    .hi_cfg_i   (hi_cfg),
    .hi_hold_i  (hi_hold),
    .hi_cancel_i(hi_cancel),
    .hi_done_o  (siso_done),
    .idle_o     (siso_idle),
    .in_valid_i (siso_in_valid),
    .in_ready_o (siso_in_ready),
    .in_step_i  (siso_in_step),
    .in_meta_i  (siso_in_meta),
    .out_valid_o(siso_out_valid),
    .out_ready_i(1'b1),
    .out_o      (siso_out)
  );

  // ==========================================================================
  // Write-back
  // ==========================================================================

  // Results return to natural orientation before they are written, and the
  // old decision is read in the same cycle as the new one is written.
  ext_word_t      wb_ext_q;
  dec_bits_t      wb_bits_q;
  alc_step_meta_t wb_meta_q;
  dec_bits_t      check_bits_q;
  dec_bits_t      check_old;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q    <= 1'b0;
      wb_ext_q      <= '0;
      wb_bits_q     <= '0;
      wb_meta_q     <= '0;
      check_valid_q <= 1'b0;
      check_bits_q  <= '0;
      changed_q     <= 1'b0;
    end else begin
      wb_valid_q <= siso_out_valid;
      if (siso_out_valid) begin
        wb_meta_q <= siso_out.meta;
        if (siso_out.meta.swap) begin
          wb_ext_q  <= {siso_out.lc, siso_out.la, siso_out.lb};
          wb_bits_q <= {siso_out.decision[0], siso_out.decision[1]};
        end else begin
          wb_ext_q  <= {siso_out.lc, siso_out.lb, siso_out.la};
          wb_bits_q <= siso_out.decision;
        end
      end

      check_valid_q <= wb_valid_q;
      if (wb_valid_q) begin
        check_bits_q <= wb_bits_q;
      end

      if (hi_start) begin
        changed_q <= 1'b0;
      end else if (check_valid_q && (check_old != check_bits_q)) begin
        changed_q <= 1'b1;
      end
    end
  end

  assign hi_start_o      = hi_start;
  assign hi_dec2_o       = hi_dec2;
  assign hi_end_o        = hi_end;
  assign hi_last_o       = hi_last;
  assign dw_valid_o      = wb_valid_q;
  assign dw_bits_o       = wb_bits_q;
  assign dw_swap_o       = wb_meta_q.swap;
  assign dw_nat_res_o    = wb_meta_q.nat_res;
  assign dw_ord_res_o    = wb_meta_q.ord_res;
  assign dec_ctx_o       = dec_ctx;

  assign mon_ext_we_o    = wb_valid_q;
  assign mon_ext_addr_o  = wb_meta_q.addr;
  assign mon_ext_data_o  = wb_ext_q;
  assign mon_dec_we_o    = wb_valid_q;
  assign mon_dec_addr_o  = wb_meta_q.addr;
  assign mon_dec_bits_o  = wb_bits_q;
  assign mon_half_iter_o = half_iter;
  assign mon_tag_o       = dec_ctx.tag;

  // ==========================================================================
  // Extrinsic RAMs
  // ==========================================================================

  // E1 is written by decoder 1 and read by decoder 2, E2 the reverse, so
  // neither single port sees a read and a write in one half-iteration.
  logic      e1_req;
  logic      e1_we;
  addr_t     e1_addr;
  ext_word_t e1_rdata;
  logic      e2_req;
  logic      e2_we;
  addr_t     e2_addr;
  ext_word_t e2_rdata;

  assign e1_we           = wb_valid_q && !hi_dec2;
  assign e1_req          = e1_we || (fetch_ext_rd && hi_dec2);
  assign e1_addr         = addr_t'(hi_dec2 ? fetch_ext_addr : wb_meta_q.addr);
  assign e2_we           = wb_valid_q && hi_dec2;
  assign e2_req          = e2_we || (fetch_ext_rd && !hi_dec2);
  assign e2_addr         = addr_t'(hi_dec2 ? wb_meta_q.addr : fetch_ext_addr);

  assign fetch_ext_rdata = hi_dec2 ? e1_rdata : e2_rdata;

  alc_ram_1rw #(
    .DEPTH(MAX_COUPLES),
    .WIDTH(ExtWidth)
  ) u_ext1_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (e1_req),
    .we_i   (e1_we),
    .addr_i (e1_addr),
    .wdata_i(wb_ext_q),
    .rdata_o(e1_rdata)
  );

  alc_ram_1rw #(
    .DEPTH(MAX_COUPLES),
    .WIDTH(ExtWidth)
  ) u_ext2_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (e2_req),
    .we_i   (e2_we),
    .addr_i (e2_addr),
    .wdata_i(wb_ext_q),
    .rdata_o(e2_rdata)
  );

  // ==========================================================================
  // Half RAMs
  // ==========================================================================

  // Each half has one input RAM pair and two decision copies. Both copies
  // take every decision write. Copy 0 serves the change count and the
  // natural drain stream, and copy 1 the CRC pass and the interleaved drain
  // stream. Both are RAMs of rows written through the bit mask. Copy 1 has
  // rows of CrcCouples couples, so the CRC pass reads a whole row per cycle
  // on a port that no decision write needs.
  logic       drain_rd_q;
  alc_index_t drain_nat_addr_q;
  addr_t      drain_int_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_rd_q       <= 1'b0;
      drain_nat_addr_q <= '0;
      drain_int_addr_q <= '0;
    end else begin
      drain_rd_q <= drain_rd_i;
      if (drain_rd_i) begin
        drain_nat_addr_q <= drain_nat_addr_i;
        drain_int_addr_q <= addr_t'(drain_int_addr_i);
      end
    end
  end

  alc_sys_word_t  sys_rdata [NumHalves];
  alc_par2_word_t par2_rdata[NumHalves];
  dec_bits_t      nat_rdata [NumHalves];
  dec_bits_t      int_rdata [NumHalves];
  row_bits_t      row_rdata [NumHalves];
  crc_bits_t      crc_rdata [NumHalves];
  logic           crc_rd;
  crc_row_t       crc_row;

  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    logic loading;
    logic decoding;
    logic draining;
    logic load_access;
    logic drain_access;
    logic sys_req;
    logic par2_req;
    addr_t sys_addr;
    addr_t par2_addr;
    alc_sys_word_t [1:0] sys_pair;
    alc_par2_word_t [1:0] par2_pair;
    logic sys_odd_q;
    logic par2_odd_q;
    logic dec_we;
    logic crc_access;
    addr_t nat_raddr;
    logic row_re;
    row_t row_raddr;
    row_t row_waddr;
    row_bits_t row_wdata;
    row_bits_t row_wmask;
    bank_t bank_sel;
    bank_t bank_sel_q;
    logic int_re;
    crc_row_t int_raddr;
    crc_row_t int_waddr;
    crc_bits_t int_wdata;
    crc_bits_t int_wmask;
    crc_bank_t int_bank_q;

    assign loading      = (half_state[half] == ALC_HALF_LOADING) && (load_ptr == 1'(half));
    assign decoding     = (half_state[half] == ALC_HALF_DECODING);
    assign draining     = (half_state[half] == ALC_HALF_DRAINING);

    // input words
    assign load_access  = loading && load_we_i;
    assign drain_access = draining && drain_rd_q;
    assign sys_req      = load_access || (decoding && fetch_sys_rd) || drain_access;
    assign par2_req     = load_access || (decoding && fetch_par2_rd) || drain_access;

    always_comb begin
      if (loading) begin
        sys_addr  = addr_t'(load_addr_i);
        par2_addr = addr_t'(load_addr_i);
      end else if (decoding) begin
        sys_addr  = addr_t'(fetch_sys_addr);
        par2_addr = addr_t'(fetch_par2_addr);
      end else begin
        sys_addr  = addr_t'(drain_nat_addr_q);
        par2_addr = addr_t'(drain_nat_addr_q);
      end
    end

    // A word holds the couple pair 2r and 2r + 1, so a load writes two
    // couples per cycle. Reads take one couple, picked by the low address
    // bit of the read.
    alc_ram_1rw #(
      .DEPTH(PairDepth),
      .WIDTH(2 * $bits(alc_sys_word_t))
    ) u_sys_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sys_req),
      .we_i   (loading),
      .addr_i (pair_t'(sys_addr >> 1)),
      .wdata_i(load_sys_i),
      .rdata_o(sys_pair)
    );

    alc_ram_1rw #(
      .DEPTH(PairDepth),
      .WIDTH(2 * $bits(alc_par2_word_t))
    ) u_par2_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (par2_req),
      .we_i   (loading),
      .addr_i (pair_t'(par2_addr >> 1)),
      .wdata_i(load_par2_i),
      .rdata_o(par2_pair)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sys_odd_q  <= 1'b0;
        par2_odd_q <= 1'b0;
      end else begin
        if (sys_req && !loading) begin
          sys_odd_q <= sys_addr[0];
        end
        if (par2_req && !loading) begin
          par2_odd_q <= par2_addr[0];
        end
      end
    end

    assign sys_rdata[half]  = sys_pair[sys_odd_q];
    assign par2_rdata[half] = par2_pair[par2_odd_q];

    // decisions
    assign dec_we           = decoding && wb_valid_q;
    assign crc_access       = decoding && crc_rd;
    assign nat_raddr        = addr_t'(decoding ? wb_meta_q.addr : drain_nat_addr_q);
    assign row_re           = dec_we || drain_access;
    assign row_waddr        = row_t'(addr_t'(wb_meta_q.addr) >> BankWidth);
    assign row_raddr        = row_t'(nat_raddr >> BankWidth);
    assign bank_sel         = bank_t'(nat_raddr);

    // A row holds couple 8r + b at bits 2b (A) and 2b + 1 (B), which is
    // the CRC order, and each write touches its couple's two bits only.
    for (genvar bank = 0; bank < RowCouples; bank++) begin : g_lane
      assign row_wdata[2*bank+:2] = {wb_bits_q[0], wb_bits_q[1]};
      assign row_wmask[2*bank+:2] = {2{bank_t'(wb_meta_q.addr) == bank_t'(bank)}};
    end

    alc_ram_1r1w #(
      .DEPTH(RowDepth),
      .WIDTH(2 * RowCouples)
    ) u_nat_dec_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (row_re),
      .raddr_i(row_raddr),
      .rdata_o(row_rdata[half]),
      .we_i   (dec_we),
      .waddr_i(row_waddr),
      .wdata_i(row_wdata),
      .wmask_i(row_wmask)
    );

    always_ff @(posedge clk_i) begin
      if (dec_we || drain_access) begin
        bank_sel_q <= bank_sel;
      end
    end

    assign nat_rdata[half] = {row_rdata[half][2*bank_sel_q], row_rdata[half][2*bank_sel_q+1]};

    // copy 1, same layout with CrcCouples couples a row
    assign int_re    = crc_access || drain_access;
    assign int_raddr = decoding ? crc_row : crc_row_t'(drain_int_addr_q >> CrcBankWidth);
    assign int_waddr = crc_row_t'(addr_t'(wb_meta_q.addr) >> CrcBankWidth);

    for (genvar bank = 0; bank < CrcCouples; bank++) begin : g_crc_lane
      assign int_wdata[2*bank+:2] = {wb_bits_q[0], wb_bits_q[1]};
      assign int_wmask[2*bank+:2] = {2{crc_bank_t'(wb_meta_q.addr) == crc_bank_t'(bank)}};
    end

    alc_ram_1r1w #(
      .DEPTH(CrcDepth),
      .WIDTH(2 * CrcCouples)
    ) u_int_dec_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (int_re),
      .raddr_i(int_raddr),
      .rdata_o(crc_rdata[half]),
      .we_i   (dec_we),
      .waddr_i(int_waddr),
      .wdata_i(int_wdata),
      .wmask_i(int_wmask)
    );

    always_ff @(posedge clk_i) begin
      if (drain_access) begin
        int_bank_q <= crc_bank_t'(drain_int_addr_q);
      end
    end

    assign int_rdata[half] = {crc_rdata[half][2*int_bank_q], crc_rdata[half][2*int_bank_q+1]};

    `ALC_ASSERT(a_half_one_owner, $onehot0(
                {load_access, decoding && (fetch_sys_rd || dec_we || crc_rd), drain_access}))
    `ALC_ASSERT_IMPLY(a_half_load_owner, load_we_i && (load_ptr == 1'(half)),
                      half_state[half] == ALC_HALF_LOADING)
    `ALC_ASSERT_IMPLY(a_half_drain_owner, drain_rd_q && (drain_ptr == 1'(half)),
                      half_state[half] == ALC_HALF_DRAINING)
  end

  assign fetch_sys_rdata  = sys_rdata[dec_ptr];
  assign fetch_par2_rdata = par2_rdata[dec_ptr];
  assign check_old        = nat_rdata[dec_ptr];

  // ==========================================================================
  // CRC pass
  // ==========================================================================

  alc_core_crc #(
    .MAX_COUPLES(MAX_COUPLES),
    .ROW_COUPLES(CrcCouples)
  ) u_crc_pass (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .setup_i   (hi_start && zero_apr),
    .begin_i   (crc_begin),
    .last_i    (crc_last),
    .stop_i    (crc_stop),
    .write_i   (wb_valid_q),
    .trail_i   (!hi_dec2),
    .window64_i(dec_ctx.code.window64),
    .n_i       (dec_ctx.n_couples),
    .cfg_i     (dec_ctx.crc),
    .rd_o      (crc_rd),
    .row_o     (crc_row),
    .rdata_i   (crc_rdata[dec_ptr]),
    .busy_o    (crc_busy),
    .hold_o    (crc_hold),
    .done_o    (crc_done),
    .pass_o    (crc_pass)
  );

  assign drain_nat_dec_o = nat_rdata[drain_ptr];
  assign drain_int_dec_o = int_rdata[drain_ptr];
  assign drain_sys_o     = sys_rdata[drain_ptr];
  assign drain_par2_o    = par2_rdata[drain_ptr];

  assign half_state_o    = half_state;
  assign load_ptr_o      = load_ptr;
  assign dec_ptr_o       = dec_ptr;
  assign drain_ptr_o     = drain_ptr;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_write_decoding, wb_valid_q, half_state[dec_ptr] == ALC_HALF_DECODING)
  `ALC_ASSERT_IMPLY(a_siso_out_decoding, siso_out_valid, half_state[dec_ptr] == ALC_HALF_DECODING)
  `ALC_ASSERT_KNOWN(a_known_pipe, {wb_valid_q, siso_in_valid})
  `ALC_ASSERT_IMPLY(a_load_addr_range, load_we_i, int'(load_addr_i) < MAX_COUPLES)
  `ALC_ASSERT_IMPLY(a_load_pair_even, load_we_i, !load_addr_i[0])
  `ALC_ASSERT_IMPLY(a_fetch_sys_range, fetch_sys_rd, int'(fetch_sys_addr) < MAX_COUPLES)
  `ALC_ASSERT_IMPLY(a_fetch_par2_range, fetch_par2_rd, int'(fetch_par2_addr) < MAX_COUPLES)
  `ALC_ASSERT_IMPLY(a_drain_nat_range, drain_rd_i, int'(drain_nat_addr_i) < MAX_COUPLES)
  `ALC_ASSERT_IMPLY(a_drain_int_range, drain_rd_i, int'(drain_int_addr_i) < MAX_COUPLES)
  `ALC_ASSERT_IMPLY(a_drain_rd_owner, drain_rd_i, half_state[drain_ptr] == ALC_HALF_DRAINING)
  `ALC_ASSERT_IMPLY(a_hi_start_idle, hi_start, !fetch_busy && siso_idle)
  `ALC_ASSERT_IMPLY(a_hold_no_output, hi_hold, !siso_out_valid)
  `ALC_ASSERT_NEXT(a_cancel_quiet, hi_cancel, !wb_valid_q)
  `ALC_ASSERT(a_row_split, (MAX_COUPLES % RowCouples) == 0)
  `ALC_ASSERT(a_crc_row_split, (MAX_COUPLES % CrcCouples) == 0)
  `ALC_ASSERT_IMPLY(a_crc_write_held, wb_valid_q, !crc_hold)
  `ALC_ASSERT_IMPLY(a_crc_write_ahead, wb_valid_q,
                    crc_row_t'(addr_t'(wb_meta_q.addr) >> CrcBankWidth) >= crc_row)
  `ALC_ASSERT_IMPLY(a_crc_write_unread, wb_valid_q && crc_rd,
                    crc_row_t'(addr_t'(wb_meta_q.addr) >> CrcBankWidth) != crc_row)
  `ALC_ASSERT_NEXT(a_siso_in_hold, siso_in_valid && !siso_in_ready,
                   hi_cancel || (siso_in_valid && $stable({siso_in_step, siso_in_meta})))

`ifndef SYNTHESIS
  // every couple written exactly once per half-iteration
  logic       [MAX_COUPLES-1:0] written_q;
  alc_count_t                   written_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q       <= '0;
      written_count_q <= '0;
    end else if (hi_start) begin
      written_q       <= '0;
      written_count_q <= '0;
    end else if (wb_valid_q) begin
      written_q[addr_t'(wb_meta_q.addr)] <= 1'b1;
      written_count_q                    <= written_count_q + 1'b1;
    end
  end

  `ALC_ASSERT_IMPLY(a_write_once, wb_valid_q, !written_q[addr_t'(wb_meta_q.addr)])
  `ALC_ASSERT_IMPLY(a_write_range, wb_valid_q, alc_count_t'(wb_meta_q.addr) < dec_ctx.n_couples)
  `ALC_ASSERT_IMPLY(a_write_all, hi_end && !hi_cancel, written_count_q == dec_ctx.n_couples)
  `ALC_ASSERT_IMPLY(a_cancel_none, hi_end && hi_cancel, written_count_q == '0)
`endif

endmodule
