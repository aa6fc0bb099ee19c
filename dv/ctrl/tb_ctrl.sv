// ============================================================================
// tb_ctrl.sv : register, ring and record tests of csr and jobq
// ============================================================================

`timescale 1ns / 1ps

module tb_ctrl;
  import alc_pkg::*;
  import tb_ctrl_axil_pkg::*;
  import tb_stream_pkg::*;

  localparam int unsigned NUM_CORES   = 4;
  localparam int unsigned MAX_COUPLES = 2048;
  localparam int unsigned ADDR_WIDTH  = 40;
  localparam int unsigned ProfAddrWidth = ALC_PROFILE_W + 7;

  localparam longint unsigned RingArea  = 64'h10_0000;
  localparam longint unsigned CringArea = 64'h20_0000;
  localparam longint unsigned DataArea  = 64'h40_0000;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  longint unsigned cycle_limit = 400000;
  string           test_name;
  axil_drv_c       driver;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("FAIL %s: watchdog expired after %0d cycles", test_name, cycle);
      $fatal(1);
    end
  end

  function automatic void check(bit condition, string message);
    driver.check(condition, message);
  endfunction

  // ==========================================================================
  // Design
  // ==========================================================================

  tb_axil_if axil (.clk_i(clk));
  logic                                 irq;

  alc_ring_cfg_t  [ALC_NUM_RINGS-1:0]   ring_cfg;
  alc_ring_stat_t [ALC_NUM_RINGS-1:0]   ring_stat;
  logic           [ALC_NUM_RINGS-1:0]   ring_reads_pending;
  logic           [ALC_NUM_RINGS-1:0]   ring_clear;
  alc_cring_cfg_t                       cring_cfg;
  logic           [ALC_SLOT_W-1:0]      cring_prod;
  logic                                 cring_clear;
  logic                                 cring_writing;
  logic                                 dispatch_hold;
  logic                                 prof_rd_valid;
  logic                                 prof_rd_ready;
  logic [ProfAddrWidth-1:0]             prof_rd_addr;
  logic                                 prof_rd_data_valid;
  logic [31:0]                          prof_rd_data;
  logic [ALC_NUM_PROFILES-1:0]          prof_enabled;
  logic                                 prof_take;
  logic [ALC_PROFILE_W-1:0]             prof_take_idx;
  logic                                 prof_drop;
  logic [ALC_PROFILE_W-1:0]             prof_drop_idx;
  logic [31:0]                          wdog_limit;
  alc_irq_event_t                       irq_event;
  alc_err_event_t                       err_event;
  logic                                 cwerr_clear;
  logic [NUM_CORES-1:0]                 core_busy;

  logic                                 rd_req_valid;
  logic                                 rd_req_ready;
  alc_mem_req_t                         rd_req;
  logic                                 rd_valid;
  logic                                 rd_ready;
  alc_rd_beat_t                         rd_beat;
  logic                                 wr_req_valid;
  logic                                 wr_req_ready;
  alc_mem_req_t                         wr_req;
  logic                                 wr_valid;
  logic                                 wr_ready;
  alc_wr_beat_t                         wr_beat;
  logic                                 wr_rsp_valid;
  logic                                 wr_rsp_err;

  logic        [NUM_CORES-1:0]          disp_valid;
  logic        [NUM_CORES-1:0]          disp_ready;
  alc_job_ctx_t                         disp_ctx;
  logic        [NUM_CORES-1:0]          core_idle;
  logic        [NUM_CORES-1:0]          rec_valid;
  logic        [NUM_CORES-1:0]          rec_ready;
  alc_record_t [NUM_CORES-1:0]          rec;
  logic        [ALC_NUM_RINGS-1:0]      abort_ring;
  int unsigned                          core_delay = 100;
  logic        [NUM_CORES-1:0]          core_stall = '0;

  alc_csr #(
    .NUM_CORES  (NUM_CORES),
    .MAX_COUPLES(MAX_COUPLES),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_csr (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .s_axil_awvalid_i    (axil.awvalid),
    .s_axil_awready_o    (axil.awready),
    .s_axil_awaddr_i     (axil.awaddr),
    .s_axil_awprot_i     (3'd0),
    .s_axil_wvalid_i     (axil.wvalid),
    .s_axil_wready_o     (axil.wready),
    .s_axil_wdata_i      (axil.wdata),
    .s_axil_wstrb_i      (axil.wstrb),
    .s_axil_bvalid_o     (axil.bvalid),
    .s_axil_bready_i     (axil.bready),
    .s_axil_bresp_o      (axil.bresp),
    .s_axil_arvalid_i    (axil.arvalid),
    .s_axil_arready_o    (axil.arready),
    .s_axil_araddr_i     (axil.araddr),
    .s_axil_arprot_i     (3'd0),
    .s_axil_rvalid_o     (axil.rvalid),
    .s_axil_rready_i     (axil.rready),
    .s_axil_rdata_o      (axil.rdata),
    .s_axil_rresp_o      (axil.rresp),
    .ring_cfg_o          (ring_cfg),
    .ring_stat_i         (ring_stat),
    .ring_reads_pending_i(ring_reads_pending),
    .ring_clear_o        (ring_clear),
    .cring_cfg_o         (cring_cfg),
    .cring_prod_i        (cring_prod),
    .cring_writing_i     (cring_writing),
    .cring_clear_o       (cring_clear),
    .dispatch_hold_o     (dispatch_hold),
    .prof_rd_valid_i     (prof_rd_valid),
    .prof_rd_ready_o     (prof_rd_ready),
    .prof_rd_addr_i      (prof_rd_addr),
    .prof_rd_data_valid_o(prof_rd_data_valid),
    .prof_rd_data_o      (prof_rd_data),
    .prof_enabled_o      (prof_enabled),
    .prof_take_i         (prof_take),
    .prof_take_idx_i     (prof_take_idx),
    .prof_drop_i         (prof_drop),
    .prof_drop_idx_i     (prof_drop_idx),
    .wdog_limit_o        (wdog_limit),
    .irq_event_i         (irq_event),
    .err_event_i         (err_event),
    .cwerr_clear_o       (cwerr_clear),
    .core_busy_i         (core_busy),
    .irq_o               (irq)
  );

  alc_jobq #(
    .NUM_CORES  (NUM_CORES),
    .MAX_COUPLES(MAX_COUPLES),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_jobq (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .ring_cfg_i          (ring_cfg),
    .ring_stat_o         (ring_stat),
    .ring_reads_pending_o(ring_reads_pending),
    .ring_clear_i        (ring_clear),
    .cring_cfg_i         (cring_cfg),
    .cring_prod_o        (cring_prod),
    .cring_writing_o     (cring_writing),
    .cring_clear_i       (cring_clear),
    .dispatch_hold_i     (dispatch_hold),
    .cwerr_clear_i       (cwerr_clear),
    .irq_event_o         (irq_event),
    .err_event_o         (err_event),
    .prof_rd_valid_o     (prof_rd_valid),
    .prof_rd_ready_i     (prof_rd_ready),
    .prof_rd_addr_o      (prof_rd_addr),
    .prof_rd_data_valid_i(prof_rd_data_valid),
    .prof_rd_data_i      (prof_rd_data),
    .prof_enabled_i      (prof_enabled),
    .prof_take_o         (prof_take),
    .prof_take_idx_o     (prof_take_idx),
    .prof_drop_o         (prof_drop),
    .prof_drop_idx_o     (prof_drop_idx),
    .rd_req_valid_o      (rd_req_valid),
    .rd_req_ready_i      (rd_req_ready),
    .rd_req_o            (rd_req),
    .rd_valid_i          (rd_valid),
    .rd_ready_o          (rd_ready),
    .rd_beat_i           (rd_beat),
    .wr_req_valid_o      (wr_req_valid),
    .wr_req_ready_i      (wr_req_ready),
    .wr_req_o            (wr_req),
    .wr_valid_o          (wr_valid),
    .wr_ready_i          (wr_ready),
    .wr_beat_o           (wr_beat),
    .wr_rsp_valid_i      (wr_rsp_valid),
    .wr_rsp_err_i        (wr_rsp_err),
    .disp_valid_o        (disp_valid),
    .disp_ready_i        (disp_ready),
    .disp_ctx_o          (disp_ctx),
    .idle_i              (core_idle),
    .rec_valid_i         (rec_valid),
    .rec_ready_o         (rec_ready),
    .rec_i               (rec),
    .abort_ring_o        (abort_ring)
  );

  tb_ctrl_mem u_mem (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .rd_req_valid_i(rd_req_valid),
    .rd_req_ready_o(rd_req_ready),
    .rd_req_i      (rd_req),
    .rd_valid_o    (rd_valid),
    .rd_ready_i    (rd_ready),
    .rd_beat_o     (rd_beat),
    .wr_req_valid_i(wr_req_valid),
    .wr_req_ready_o(wr_req_ready),
    .wr_req_i      (wr_req),
    .wr_valid_i    (wr_valid),
    .wr_ready_o    (wr_ready),
    .wr_beat_i     (wr_beat),
    .wr_rsp_valid_o(wr_rsp_valid),
    .wr_rsp_err_o  (wr_rsp_err)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    tb_ctrl_core u_core (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .disp_valid_i(disp_valid[core]),
      .disp_ready_o(disp_ready[core]),
      .disp_ctx_i  (disp_ctx),
      .idle_o      (core_idle[core]),
      .busy_o      (core_busy[core]),
      .rec_valid_o (rec_valid[core]),
      .rec_ready_i (rec_ready[core]),
      .rec_o       (rec[core]),
      .abort_ring_i(abort_ring),
      .delay_i     (core_delay),
      .stall_i     (core_stall[core])
    );
  end

  // ==========================================================================
  // Profile model
  // ==========================================================================

  class profile_c;
    bit [2:0]  fb_taps;
    bit [3:0]  y_taps;
    bit [3:0]  w_taps;
    bit [2:0]  period;
    bit        swap_en;
    bit        window64;
    bit [6:0]  prologue;
    bit [10:0] p0;
    bit [10:0] q [4];
    bit [31:0] crc_poly;
    bit [31:0] crc_init;
    bit [5:0]  crc_len;
    bit [6:0]  circ_valid;
    bit [2:0]  rows [7][8];
    bit [4:0]  scale [16];
    bit [5:0]  mask_period [6];
    bit [31:0] pattern [6][6];

    // DVB-RCS as the decoder specification gives it
    function void dvb(int unsigned n, int unsigned p0_value, int unsigned p1, int unsigned p2,
                      int unsigned p3);
      int unsigned table_rows [6][8] = '{'{0, 6, 4, 2, 7, 1, 3, 5}, '{0, 3, 7, 4, 5, 6, 2, 1},
                                         '{0, 5, 3, 6, 2, 7, 1, 4}, '{0, 4, 1, 5, 6, 2, 7, 3},
                                         '{0, 2, 5, 7, 1, 3, 4, 6}, '{0, 7, 6, 1, 3, 4, 5, 2}};
      fb_taps  = 3'b101;
      y_taps   = 4'b1101;
      w_taps   = 4'b1001;
      period   = 3'd7;
      swap_en  = 1'b1;
      window64 = 1'b0;
      prologue = 7'd64;
      p0       = 11'(p0_value);
      q[0]     = 11'(1 % n);
      q[1]     = 11'((1 + n / 2 + p1) % n);
      q[2]     = 11'((1 + p2) % n);
      q[3]     = 11'((1 + n / 2 + p3) % n);
      crc_poly = 32'h0000_1021;
      crc_init = 32'h0000_FFFF;
      crc_len  = 6'd16;
      circ_valid = 7'b111_1110;
      for (int row = 0; row < 7; row++) begin
        for (int state = 0; state < 8; state++) begin
          rows[row][state] = (row == 0) ? 3'(state) : 3'(table_rows[row-1][state]);
        end
      end
      for (int entry = 0; entry < 16; entry++) begin
        scale[entry] = 5'(10 + entry % 4);
      end
      for (int mask = 0; mask < 6; mask++) begin
        mask_period[mask] = 6'(1 + 3 * mask);
        for (int stream = 0; stream < 6; stream++) begin
          pattern[mask][stream] = {8'(mask), 8'(stream), 16'hA5C3};
        end
      end
    endfunction

    function bit [31:0] word(int unsigned index);
      bit [31:0] value;
      value = '0;
      if (index == 2) begin
        value = {1'b0, prologue, 6'd0, window64, swap_en, 1'b0, period, w_taps, y_taps, 1'b0,
                 fb_taps};
      end else if (index == 3) begin
        value = 32'(p0);
      end else if (index >= 4 && index <= 7) begin
        value = 32'(q[index-4]);
      end else if (index == 8) begin
        value = crc_poly;
      end else if (index == 9) begin
        value = crc_init;
      end else if (index == 10) begin
        value = 32'(crc_len);
      end else if (index == 12) begin
        value = 32'(circ_valid);
      end else if (index >= 16 && index <= 22) begin
        for (int state = 0; state < 8; state++) begin
          value[3*state+:3] = rows[index-16][state];
        end
      end else if (index >= 24 && index <= 27) begin
        for (int entry = 0; entry < 4; entry++) begin
          value[8*entry+:5] = scale[4*(index-24)+entry];
        end
      end else if (index >= 32 && index < 80) begin
        int unsigned mask;
        int unsigned offset;
        mask   = (index - 32) / 8;
        offset = (index - 32) % 8;
        if (offset == 0) begin
          value = 32'(mask_period[mask]);
        end else if (offset <= 6) begin
          value = pattern[mask][offset-1];
        end
      end
      return value;
    endfunction

    function profile_c copy();
      profile_c other;
      other = new();
      other.fb_taps = fb_taps;
      other.y_taps = y_taps;
      other.w_taps = w_taps;
      other.period = period;
      other.swap_en = swap_en;
      other.window64 = window64;
      other.prologue = prologue;
      other.p0 = p0;
      other.q = q;
      other.crc_poly = crc_poly;
      other.crc_init = crc_init;
      other.crc_len = crc_len;
      other.circ_valid = circ_valid;
      other.rows = rows;
      other.scale = scale;
      other.mask_period = mask_period;
      other.pattern = pattern;
      return other;
    endfunction
  endclass

  function automatic bit table_word(int unsigned index);
    /*verilator no_inline_task*/
    if (index >= 2 && index <= 10) return 1;
    if (index == 12) return 1;
    if (index >= 16 && index <= 22) return 1;
    if (index >= 24 && index <= 27) return 1;
    if (index >= 32 && index < 80 && ((index - 32) % 8) <= 6) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp, input logic [3:0] strb = 4'hF);
    driver.write(addr, data, strb, resp);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    driver.read(addr, data, resp);
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    driver.wr(addr, data);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    driver.rd(addr, data);
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value);
    driver.expect_reg(addr, value);
  endtask

  function automatic logic [15:0] ring_reg(int unsigned ring, logic [15:0] offset);
    /*verilator no_inline_task*/
    return ALC_REG_RING_BASE + 16'(ring) * ALC_REG_RING_STRIDE + offset;
  endfunction

  function automatic logic [15:0] cring_reg(logic [15:0] offset);
    /*verilator no_inline_task*/
    return ALC_REG_CRING_BASE + offset;
  endfunction

  function automatic logic [15:0] prof_reg(int unsigned profile, logic [15:0] offset);
    /*verilator no_inline_task*/
    return ALC_REG_PROFILE_BASE + 16'(profile) * ALC_REG_PROFILE_STRIDE + offset;
  endfunction

  task automatic load_profile(int unsigned profile, profile_c model);
    for (int unsigned index = 2; index < 80; index++) begin
      if (table_word(index)) begin
        wr(prof_reg(profile, 16'(4 * index)), model.word(index));
      end
    end
  endtask

  // ==========================================================================
  // Expected outcomes, from the interface specification
  // ==========================================================================

  profile_c    profiles [8];
  bit          prof_on [8];
  int unsigned ring_size [4];
  int unsigned sw_prod [4];
  int unsigned cring_size_log;
  int unsigned sw_cons;
  int unsigned tag_counter = 32'h100;

  // per tag
  alc_desc_t    sent_desc [int unsigned];
  int unsigned  sent_ring [int unsigned];
  int unsigned  sent_slot [int unsigned];
  int           exp_status [int unsigned];
  int           alt_status [int unsigned];
  profile_c     exp_profile [int unsigned];
  profile_c     alt_profile [int unsigned];
  int unsigned  got_count [int unsigned];
  int unsigned  disp_count [int unsigned];
  alc_job_ctx_t disp_seen [int unsigned];
  int unsigned  records_total;
  int unsigned  disp_ring_log [$];
  alc_record_t  record_log [$];

  function automatic int unsigned gcd(int unsigned a, int unsigned b);
    /*verilator no_inline_task*/
    while (b != 0) begin
      int unsigned t;
      t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic int expected_status(alc_desc_t desc, profile_c prof, bit enabled);
    /*verilator no_inline_task*/
    int unsigned n;
    bit          bijective;
    n = desc.n_couples;
    if (n < 48 || n > MAX_COUPLES) return 'h10;
    if (!enabled) return 'h11;
    if (desc.mask > 5) return 'h12;
    if (prof.mask_period[desc.mask] == 0 || prof.mask_period[desc.mask] > 32) return 'h12;
    if (desc.iterations == 0 || desc.iterations > 16) return 'h13;
    if (desc.replicas == 0 || desc.replicas > 4) return 'h14;
    if (desc.llr_width < 4 || desc.llr_width > 8) return 'h15;
    if (desc.reenc_mode == 3 || (desc.es_mode >= 2 && prof.crc_len == 0) || prof.crc_len > 32)
      return 'h16;
    if (prof.period == 0 || prof.prologue > 64) return 'h17;
    if (prof.p0 >= n || prof.q[0] >= n || prof.q[1] >= n || prof.q[2] >= n || prof.q[3] >= n)
      return 'h18;
    if (n % 4 == 0) begin
      int unsigned residue [4];
      bijective = (gcd(prof.p0, n / 4) == 1);
      for (int r = 0; r < 4; r++) residue[r] = (prof.p0 * r + prof.q[r]) % 4;
      for (int a = 0; a < 4; a++)
        for (int b = a + 1; b < 4; b++)
          if (residue[a] == residue[b]) bijective = 0;
    end else begin
      bijective = (gcd(prof.p0, n) == 1) && (prof.q[0] == prof.q[1]) &&
                  (prof.q[0] == prof.q[2]) && (prof.q[0] == prof.q[3]);
    end
    if (!bijective) return 'h18;
    if (!prof.circ_valid[n % prof.period]) return 'h19;
    for (int r = 0; r < 6; r++) begin
      bit used;
      logic [63:0] addr;
      used = (r < 4) ? (r < desc.replicas) : ((r == 4) || (desc.reenc_mode != 0));
      addr = (r < 4) ? desc.llr_addr[r] : ((r == 4) ? desc.dec_addr : desc.code_addr);
      if (used && ((addr[3:0] != 0) || ((addr >> ADDR_WIDTH) != 0))) return 'h1A;
      if (used && (addr + 16 * stream_beats(desc, prof, r) > (64'd1 << ADDR_WIDTH))) return 'h1A;
    end
    return 'h00;
  endfunction

  // stream length in beats: replicas 0 to 3, then decisions and codeword
  function automatic longint unsigned stream_beats(alc_desc_t desc, profile_c prof, int stream);
    /*verilator no_inline_task*/
    longint unsigned values;
    int unsigned     period;
    values = 0;
    period = prof.mask_period[desc.mask];
    for (int unsigned k = 0; k < desc.n_couples; k++) begin
      for (int s = 0; s < 6; s++) begin
        values += prof.pattern[desc.mask][s][k%period];
      end
    end
    if (stream < 4) return (values * desc.llr_width + 127) / 128;
    if (stream == 4) return (2 * desc.n_couples + 127) / 128;
    if (desc.reenc_mode == ALC_REENC_MOTHER) return (6 * desc.n_couples + 127) / 128;
    return (values + 127) / 128;
  endfunction

  // the context a core must receive, compared on the fields the job uses
  function automatic alc_job_ctx_t expected_ctx(alc_desc_t desc, int unsigned ring,
                                                int unsigned slot, profile_c prof);
    /*verilator no_inline_task*/
    alc_job_ctx_t ctx;
    int unsigned  n;
    n   = desc.n_couples;
    ctx = '0;
    ctx.tag        = desc.tag;
    ctx.ring       = 2'(ring);
    ctx.slot       = 16'(slot);
    ctx.n_couples  = desc.n_couples;
    ctx.iterations = desc.iterations;
    ctx.es_mode    = desc.es_mode;
    ctx.llr_width  = desc.llr_width;
    ctx.lsb_scale  = desc.lsb_scale;
    ctx.replicas   = desc.replicas;
    ctx.reenc_mode = desc.reenc_mode;
    for (int r = 0; r < 4; r++) begin
      ctx.llr_addr[r] = (r < desc.replicas) ? desc.llr_addr[r][ALC_ADDR_W-1:0] : '0;
    end
    ctx.dec_addr  = desc.dec_addr[ALC_ADDR_W-1:0];
    ctx.code_addr = (desc.reenc_mode != 0) ? desc.code_addr[ALC_ADDR_W-1:0] : '0;
    ctx.code.fb_taps  = prof.fb_taps;
    ctx.code.y_taps   = prof.y_taps;
    ctx.code.w_taps   = prof.w_taps;
    ctx.code.period   = prof.period;
    ctx.code.swap_en  = prof.swap_en;
    ctx.code.window64 = prof.window64;
    ctx.code.prologue = prof.prologue;
    ctx.perm.p0       = prof.p0;
    ctx.perm.p0_mod_p = 3'(prof.p0 % prof.period);
    ctx.perm.n_mod_p  = 3'(n % prof.period);
    for (int r = 0; r < 4; r++) begin
      ctx.perm.q[r]       = prof.q[r];
      ctx.perm.q_mod_p[r] = 3'(prof.q[r] % prof.period);
    end
    for (int entry = 0; entry < 16; entry++) ctx.scale[entry] = prof.scale[entry];
    for (int stream = 0; stream < 6; stream++) begin
      ctx.mask.pattern[stream] = prof.pattern[desc.mask][stream];
    end
    ctx.mask.period = prof.mask_period[desc.mask];
    for (int state = 0; state < 8; state++) ctx.circ_row[state] = prof.rows[n % prof.period][state];
    ctx.crc.poly = prof.crc_poly;
    ctx.crc.init = prof.crc_init;
    ctx.crc.len  = prof.crc_len;
    return ctx;
  endfunction

  function automatic alc_job_ctx_t used_fields(alc_job_ctx_t ctx);
    /*verilator no_inline_task*/
    alc_job_ctx_t result;
    result = ctx;
    for (int r = 0; r < 4; r++) begin
      if (r >= ctx.replicas) result.llr_addr[r] = '0;
    end
    if (ctx.reenc_mode == ALC_REENC_OFF) result.code_addr = '0;
    return result;
  endfunction

  // ==========================================================================
  // Fetch monitor
  // ==========================================================================

  // cycle of the last beat of every descriptor read, by tag
  longint unsigned                        fetch_cycle [int unsigned];
  logic            [ALC_DESC_BEATS-1:0][ALC_DATA_W-1:0] fetch_beats;
  int unsigned                            fetch_beat;
  int unsigned                            prio_checked;
  int unsigned                            prio_worst;

  // jobs that overtook the one waiting for a core
  int unsigned                            direct_count;

  always @(posedge clk) begin
    if (rst_n && u_jobq.direct && u_jobq.dispatch) direct_count++;
  end

  // dispatch history for the priority rule
  longint unsigned                        disp_cycle_log [$];
  int unsigned                            disp_tag_log [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_beat = 0;
    end else if (rd_valid && rd_ready) begin
      fetch_beats[fetch_beat] = rd_beat.data;
      fetch_beat++;
      if (rd_beat.last) begin
        alc_desc_t desc;
        desc = alc_desc_t'(fetch_beats);
        if (!rd_beat.err) fetch_cycle[desc.tag] = cycle;
        fetch_beat = 0;
      end
    end
  end

  // Once the last beat of a descriptor has been accepted, at most two jobs of
  // higher-numbered rings are dispatched before it, and both were fetched
  // earlier.
  function automatic void check_priority(int unsigned tag, int unsigned ring);
    int unsigned overtaken;
    if (!fetch_cycle.exists(tag)) begin
      check(0, $sformatf("dispatch of tag 0x%0x that was never fetched", tag));
      return;
    end
    overtaken = 0;
    for (int index = disp_cycle_log.size() - 1; index >= 0; index--) begin
      int unsigned other;
      if (disp_cycle_log[index] <= fetch_cycle[tag]) break;
      other = disp_tag_log[index];
      if (disp_seen.exists(other) && disp_seen[other].ring > ring) begin
        overtaken++;
        check(fetch_cycle.exists(other) && fetch_cycle[other] < fetch_cycle[tag],
              $sformatf("ring %0d tag 0x%0x fetched after ring %0d tag 0x%0x went first",
                        disp_seen[other].ring, other, ring, tag));
      end
    end
    check(overtaken <= 2, $sformatf("%0d higher-ring jobs overtook ring %0d tag 0x%0x",
                                    overtaken, ring, tag));
    if (overtaken > prio_worst) prio_worst = overtaken;
    prio_checked++;
  endfunction

  // ==========================================================================
  // Profile reference monitor
  // ==========================================================================

  // references taken and held, and those held when the profile was disabled
  int unsigned                 prof_takes [8];
  int unsigned                 prof_refs [8];
  int unsigned                 prof_refs_at_disable [8];
  logic [ALC_NUM_PROFILES-1:0] prof_enabled_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      prof_refs         = '{default: 0};
      prof_enabled_last = '0;
    end else begin
      for (int profile = 0; profile < ALC_NUM_PROFILES; profile++) begin
        if (prof_enabled_last[profile] && !prof_enabled[profile]) begin
          prof_refs_at_disable[profile] = prof_refs[profile];
        end
      end
      if (prof_take) begin
        prof_takes[prof_take_idx]++;
        prof_refs[prof_take_idx]++;
      end
      if (prof_drop) begin
        prof_refs[prof_drop_idx]--;
      end
      prof_enabled_last = prof_enabled;
    end
  end

  // ==========================================================================
  // Dispatch monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      logic [NUM_CORES-1:0] expect_target;
      expect_target = '0;
      for (int core = NUM_CORES - 1; core >= 0; core--) begin
        if (disp_ready[core]) expect_target = NUM_CORES'(1) << core;
      end
      for (int core = NUM_CORES - 1; core >= 0; core--) begin
        if (disp_ready[core] && core_idle[core]) expect_target = NUM_CORES'(1) << core;
      end
      if (|(disp_valid & disp_ready)) begin
        int unsigned tag;
        tag = disp_ctx.tag;
        check(disp_valid == expect_target,
              $sformatf("dispatch to %b, expected %b", disp_valid, expect_target));
        check(!dispatch_hold, "dispatch while DISPATCH_HOLD is set");
        disp_count[tag] = disp_count.exists(tag) ? disp_count[tag] + 1 : 1;
        disp_seen[tag]  = disp_ctx;
        disp_ring_log.push_back(disp_ctx.ring);
        check_priority(tag, disp_ctx.ring);
        disp_cycle_log.push_back(cycle);
        disp_tag_log.push_back(tag);
        if (!exp_profile.exists(tag)) begin
          check(0, $sformatf("dispatch of unknown tag 0x%0x", tag));
        end else begin
          alc_job_ctx_t got;
          alc_job_ctx_t want;
          alc_job_ctx_t want_alt;
          bit           match;
          got   = used_fields(disp_ctx);
          want  = expected_ctx(sent_desc[tag], sent_ring[tag], sent_slot[tag], exp_profile[tag]);
          match = (got == want);
          if (!match && alt_profile.exists(tag)) begin
            want_alt = expected_ctx(sent_desc[tag], sent_ring[tag], sent_slot[tag],
                                    alt_profile[tag]);
            match    = (got == want_alt);
          end
          check(match, $sformatf("context of tag 0x%0x differs from its profile", tag));
        end
      end
    end
  end

  // ==========================================================================
  // Software side of the rings
  // ==========================================================================

  task automatic setup_ring(int unsigned ring, int unsigned log2size);
    longint unsigned base;
    base = RingArea + 64'(ring) * 64'h1_0000;
    wr(ring_reg(ring, ALC_RING_CTRL), 0);
    wr(ring_reg(ring, ALC_RING_BASE_LO), base[31:0]);
    wr(ring_reg(ring, ALC_RING_BASE_HI), base[63:32]);
    wr(ring_reg(ring, ALC_RING_SIZE), log2size);
    wr(ring_reg(ring, ALC_RING_CTRL), 1);
    ring_size[ring] = 1 << log2size;
    sw_prod[ring]   = 0;
  endtask

  task automatic setup_cring(int unsigned log2size);
    wr(cring_reg(ALC_RING_CTRL), 0);
    wr(cring_reg(ALC_RING_BASE_LO), CringArea[31:0]);
    wr(cring_reg(ALC_RING_BASE_HI), 0);
    wr(cring_reg(ALC_RING_SIZE), log2size);
    wr(cring_reg(ALC_RING_CTRL), 1);
    cring_size_log = log2size;
    sw_cons = 0;
  endtask

  function automatic alc_desc_t base_desc(int unsigned n, int unsigned profile);
    /*verilator no_inline_task*/
    alc_desc_t desc;
    desc = '0;
    desc.n_couples  = 12'(n);
    desc.profile    = 3'(profile);
    desc.mask       = 3'($urandom_range(5));
    desc.iterations = 5'($urandom_range(1, 16));
    desc.es_mode    = alc_es_mode_e'($urandom_range(3));
    desc.llr_width  = 4'($urandom_range(4, 8));
    desc.lsb_scale  = 6'($urandom_range(63));
    desc.replicas   = 3'($urandom_range(1, 4));
    desc.reenc_mode = alc_reenc_mode_e'($urandom_range(2));
    for (int r = 0; r < 4; r++) begin
      desc.llr_addr[r] = DataArea + 64'h1_0000 * r + 64'h10 * $urandom_range(100);
    end
    desc.dec_addr  = DataArea + 64'h8_0000;
    desc.code_addr = DataArea + 64'h9_0000 + 64'h10 * $urandom_range(100);
    desc.reserved0b = 5'h1F;
    desc.reserved3  = 32'hDEAD_BEEF;
    return desc;
  endfunction

  // fill the slot, remember the expectation, ring the doorbell
  task automatic submit(int unsigned ring, alc_desc_t desc, bit doorbell = 1);
    longint unsigned addr;
    int unsigned     slot;
    int unsigned     tag;
    tag       = tag_counter++;
    desc.tag  = tag;
    slot      = sw_prod[ring];
    addr      = RingArea + 64'(ring) * 64'h1_0000 + 64'(slot) * 64;
    for (int beat = 0; beat < 4; beat++) begin
      u_mem.write_beat(addr + 16 * beat, desc[128*beat+:128]);
    end
    sent_desc[tag]   = desc;
    sent_ring[tag]   = ring;
    sent_slot[tag]   = slot;
    exp_profile[tag] = profiles[desc.profile].copy();
    exp_status[tag]  = expected_status(desc, profiles[desc.profile], prof_on[desc.profile]);
    sw_prod[ring]    = (slot + 1) % ring_size[ring];
    if (doorbell) begin
      wr(ring_reg(ring, ALC_RING_PROD), sw_prod[ring]);
    end
  endtask

  task automatic wait_ring_room(int unsigned ring);
    logic [31:0] cons;
    do begin
      rd(ring_reg(ring, ALC_RING_CONS), cons);
    end while (((sw_prod[ring] + 1) % ring_size[ring]) == cons);
  endtask

  // read every record up to PROD, as a driver would
  task automatic drain_records(int unsigned limit = 1000);
    logic [31:0] prod;
    int unsigned taken;
    rd(cring_reg(ALC_RING_PROD), prod);
    taken = 0;
    while (sw_cons != prod && taken < limit) begin
      alc_record_t record;
      int unsigned tag;
      record = alc_record_t'(u_mem.read_beat(CringArea + 64'(sw_cons) * 16));
      tag    = record.tag;
      if (record.status == ALC_ST_DESC_READ_ERR) begin
        tag = 0;
        foreach (sent_ring[key]) begin
          if (sent_ring[key] == record.ring && sent_slot[key] == record.slot &&
              !got_count.exists(key) && exp_status[key] == 'h20) begin
            tag = key;
          end
        end
      end
      check_record(tag, record);
      record_log.push_back(record);
      sw_cons = (sw_cons + 1) % (1 << cring_size_log);
      taken++;
    end
    wr(cring_reg(ALC_RING_CONS), sw_cons);
  endtask

  function automatic void check_record(int unsigned tag, alc_record_t record);
    int status;
    records_total++;
    if (!exp_status.exists(tag)) begin
      check(0, $sformatf("record with unknown tag 0x%0x status 0x%0x", tag, record.status));
      return;
    end
    got_count[tag] = got_count.exists(tag) ? got_count[tag] + 1 : 1;
    check(got_count[tag] == 1, $sformatf("tag 0x%0x completed %0d times", tag, got_count[tag]));
    status = int'(record.status);
    check(status == exp_status[tag] || (alt_status.exists(tag) && status == alt_status[tag]),
          $sformatf("tag 0x%0x status 0x%02x, expected 0x%02x", tag, status, exp_status[tag]));
    check(record.ring == sent_ring[tag] && record.slot == sent_slot[tag],
          $sformatf("tag 0x%0x ring %0d slot %0d, expected %0d %0d", tag, record.ring,
                    record.slot, sent_ring[tag], sent_slot[tag]));
    if (status == 'h00) begin
      check(disp_count.exists(tag) && disp_count[tag] == 1,
            $sformatf("tag 0x%0x was not dispatched exactly once", tag));
      check(record.half_iters == 6'(2 * sent_desc[tag].iterations) &&
            record.crc_value == (tag ^ 32'hC0DE_0000) && record.chan_errors == sent_slot[tag],
            $sformatf("tag 0x%0x record words 2 and 3 differ from the core's", tag));
    end else if (status != 'h24) begin
      check(!disp_count.exists(tag), $sformatf("rejected tag 0x%0x touched a core", tag));
      check(record[127:64] == '0, $sformatf("rejected tag 0x%0x has words 2 and 3 set", tag));
      if (status == 'h20) begin
        check(record.tag == 0, "DESC_READ_ERR record carries a tag");
      end
    end
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic collect(int unsigned expected, int unsigned max_cycles = 100000);
    longint unsigned start;
    start = cycle;
    while (records_total < expected && cycle - start < max_cycles) begin
      drain_records();
      wait_cycles(20);
    end
    check(records_total == expected,
          $sformatf("%0d records collected, expected %0d", records_total, expected));
  endtask

  task automatic wait_dispatches(int unsigned count, int unsigned max_cycles = 20000);
    longint unsigned start;
    start = cycle;
    while (disp_ring_log.size() < count && cycle - start < max_cycles) begin
      wait_cycles(1);
    end
    check(disp_ring_log.size() >= count, $sformatf("%0d dispatches, expected %0d",
                                                   disp_ring_log.size(), count));
  endtask

  // Let exactly one record out of a stalled core. The stall is set again at
  // the falling edge before the record is taken, so the stub offers no second.
  task automatic release_record(int unsigned core, int unsigned max_cycles = 2000);
    longint unsigned start;
    start = cycle;
    core_stall[core] = 1'b0;
    do begin
      @(negedge clk);
    end while (!(rec_valid[core] && rec_ready[core]) && cycle - start < max_cycles);
    core_stall[core] = 1'b1;
    check(rec_valid[core] && rec_ready[core], $sformatf("core %0d released no record", core));
    @(negedge clk);
  endtask

  function automatic void check_all_done();
    foreach (exp_status[tag]) begin
      check(got_count.exists(tag), $sformatf("tag 0x%0x never completed", tag));
    end
  endfunction

  task automatic load_standard_profiles();
    profiles[0].dvb(48, 11, 24, 0, 24);
    profiles[1].dvb(752, 19, 376, 224, 600);
    load_profile(0, profiles[0]);
    load_profile(1, profiles[1]);
    wr(prof_reg(0, ALC_PROF_CTRL), 1);
    wr(prof_reg(1, ALC_PROF_CTRL), 1);
    prof_on[0] = 1;
    prof_on[1] = 1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_ctrl_tests.svh"

  initial begin
    tb_seed_process("test");
    axil.awvalid = 0;
    axil.wvalid  = 0;
    axil.bready  = 0;
    axil.arvalid = 0;
    axil.rready  = 0;
    axil.awaddr  = 0;
    axil.wdata   = 0;
    axil.wstrb   = 0;
    axil.araddr  = 0;
    driver = new(axil);
    cycle   = 0;
    for (int p = 0; p < 8; p++) begin
      profiles[p] = new();
      profiles[p].dvb(48, 11, 24, 0, 24);
      prof_on[p] = 0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "ring0";
    end
    driver.name = test_name;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    check(!axil.awready && !axil.wready && !axil.arready && !axil.bvalid && !axil.rvalid,
          "a ready or valid output is high in reset");
    if (test_name == "regs") begin
      // a write presented in the first cycle after reset
      axil.awvalid = 1'b1;
      axil.awaddr  = ALC_REG_WDOG_LIMIT;
      axil.wvalid  = 1'b1;
      axil.wdata   = 32'h0BAD_F00D;
      axil.wstrb   = 4'hF;
    end
    rst_n = 1'b1;
    #0.1;
    check(!axil.awready && !axil.wready && !axil.arready,
          "a ready output is high in the first cycle after reset");

    case (test_name)
      "regs":     test_regs();
      "ring0":    test_ring0();
      "reject":   test_reject();
      "addrend":  test_addrend();
      "profswap": test_profswap();
      "cfull":    test_cfull();
      "cwerr":    test_cwerr();
      "descerr":  test_descerr();
      "abort":    test_abort();
      "abortdone": test_abortdone();
      "prio":     test_prio();
      "midreset": test_midreset();
      "stale":    test_stale();
      default: begin
        check(0, "unknown test");
      end
    endcase

    wait_cycles(10);
    if (driver.errors == 0) begin
      $display("PASS %s (%0d cycles)", test_name, cycle);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, driver.errors);
      $fatal(1);
    end
  end

endmodule
