// ============================================================================
// tb_encout.sv : re-encoder and output testbench against the model
// ============================================================================

`timescale 1ns / 1ps

module tb_encout;
  import alc_pkg::*;
  import alc_dpi_pkg::*;

  import "DPI-C" function int tb_chan_get(
    input chandle h,
    input int k,
    input int stream
  );
  import "DPI-C" function void tb_prof_dvbrcs(
    input chandle h,
    input int n,
    input int p0,
    input int p1,
    input int p2,
    input int p3
  );
  import "DPI-C" function int tb_prof_get(
    input chandle h,
    input string field,
    input int index
  );
  import "DPI-C" function int tb_perm_addr(
    input chandle h,
    input int j
  );
  import "DPI-C" function int tb_perm_swap(
    input chandle h,
    input int j
  );

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  localparam int unsigned CaseCycles     = 200000;
  localparam int unsigned WatchdogCycles = 100000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $display("FAIL tb_encout: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Devices under test
  // ==========================================================================

  logic                              hi_start;
  logic                              hi_dec2;
  logic                              hi_end;
  logic                              hi_last;
  logic                              dw_valid;
  logic           [             1:0] dw_bits;
  logic                              dw_swap;
  logic           [   ALC_RES_W-1:0] dw_nat_res;
  logic           [   ALC_RES_W-1:0] dw_ord_res;
  alc_dec_ctx_t                      dec_ctx;

  logic                              drain_valid;
  logic                              drain_ready;
  alc_drain_ctx_t                    drain_ctx;
  alc_status_e                       drain_status;
  logic           [  ALC_HALF_W-1:0] drain_half_iters;
  logic                              drain_last_dec2;
  logic                              drain_rd;
  alc_index_t                        drain_nat_addr;
  alc_index_t                        drain_int_addr;
  logic           [             1:0] drain_nat_dec;
  logic           [             1:0] drain_int_dec;
  alc_sys_word_t                     drain_sys;
  alc_par2_word_t                    drain_par2;
  logic                              drain_done;

  logic                              job_half;
  logic                              lookup_hit;
  logic           [ ALC_STATE_W-1:0] lookup_s0n1;
  logic           [ ALC_STATE_W-1:0] lookup_s0n2;
  logic                              lookup_dec2;
  logic                              lookup_busy;
  logic                              lookup_release;

  logic                              job_valid;
  logic                              job_ready;
  alc_status_e                       job_status;
  logic           [  ALC_HALF_W-1:0] job_half_iters;
  logic                              job_write;
  logic                              cpl_valid;
  logic                              cpl_ready;
  logic           [             1:0] cpl_dec;
  logic           [             5:0] cpl_code;
  logic           [             5:0] cpl_code_en;
  logic                              cpl_last;
  logic                              sum_valid;
  logic                              sum_ready;
  logic                              sum_end_err;
  logic           [ALC_ERRCNT_W-1:0] sum_chan_errors;

  logic                              wr_req_valid;
  logic                              wr_req_ready;
  alc_mem_req_t                      wr_req;
  logic                              wr_valid;
  logic                              wr_ready;
  alc_wr_beat_t                      wr_beat;
  logic                              wr_rsp_valid;
  logic                              wr_rsp_err;
  logic                              rec_valid;
  logic                              rec_ready;
  logic                              abort;
  alc_status_e                       abort_status;
  alc_record_t                       rec;

  alc_enc_acc u_acc (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .hi_start_i      (hi_start),
    .hi_dec2_i       (hi_dec2),
    .hi_end_i        (hi_end),
    .hi_last_i       (hi_last),
    .dw_valid_i      (dw_valid),
    .dw_bits_i       (dw_bits),
    .dw_swap_i       (dw_swap),
    .dw_nat_res_i    (dw_nat_res),
    .dw_ord_res_i    (dw_ord_res),
    .dec_ctx_i       (dec_ctx),
    .dec_half_i      (job_half),
    .lookup_half_i   (job_half),
    .lookup_hit_o    (lookup_hit),
    .lookup_s0n1_o   (lookup_s0n1),
    .lookup_s0n2_o   (lookup_s0n2),
    .lookup_dec2_o   (lookup_dec2),
    .lookup_busy_o   (lookup_busy),
    .lookup_release_i(lookup_release)
  );

  alc_enc u_enc (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .drain_valid_i     (drain_valid),
    .drain_ready_o     (drain_ready),
    .drain_ctx_i       (drain_ctx),
    .drain_status_i    (drain_status),
    .drain_half_iters_i(drain_half_iters),
    .drain_last_dec2_i (drain_last_dec2),
    .drain_rd_o        (drain_rd),
    .drain_nat_addr_o  (drain_nat_addr),
    .drain_int_addr_o  (drain_int_addr),
    .drain_nat_dec_i   (drain_nat_dec),
    .drain_int_dec_i   (drain_int_dec),
    .drain_sys_i       (drain_sys),
    .drain_par2_i      (drain_par2),
    .drain_done_i      (drain_done),
    .lookup_hit_i      (lookup_hit),
    .lookup_s0n1_i     (lookup_s0n1),
    .lookup_s0n2_i     (lookup_s0n2),
    .lookup_dec2_i     (lookup_dec2),
    .lookup_busy_i     (lookup_busy),
    .lookup_release_o  (lookup_release),
    .job_valid_o       (job_valid),
    .job_ready_i       (job_ready),
    .job_status_o      (job_status),
    .job_half_iters_o  (job_half_iters),
    .job_write_o       (job_write),
    .cpl_valid_o       (cpl_valid),
    .cpl_ready_i       (cpl_ready),
    .cpl_dec_o         (cpl_dec),
    .cpl_code_o        (cpl_code),
    .cpl_code_en_o     (cpl_code_en),
    .cpl_last_o        (cpl_last),
    .sum_valid_o       (sum_valid),
    .sum_ready_i       (sum_ready),
    .sum_end_err_o     (sum_end_err),
    .sum_chan_errors_o (sum_chan_errors),
    .abort_i           (abort)
  );

  alc_out u_out (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .drain_take_i     (drain_valid && drain_ready),
    .drain_ctx_i      (drain_ctx),
    .job_valid_i      (job_valid),
    .job_ready_o      (job_ready),
    .job_status_i     (job_status),
    .job_half_iters_i (job_half_iters),
    .job_write_i      (job_write),
    .cpl_valid_i      (cpl_valid),
    .cpl_ready_o      (cpl_ready),
    .cpl_dec_i        (cpl_dec),
    .cpl_code_i       (cpl_code),
    .cpl_code_en_i    (cpl_code_en),
    .cpl_last_i       (cpl_last),
    .sum_valid_i      (sum_valid),
    .sum_ready_o      (sum_ready),
    .sum_end_err_i    (sum_end_err),
    .sum_chan_errors_i(sum_chan_errors),
    .wr_req_valid_o   (wr_req_valid),
    .wr_req_ready_i   (wr_req_ready),
    .wr_req_o         (wr_req),
    .wr_valid_o       (wr_valid),
    .wr_ready_i       (wr_ready),
    .wr_beat_o        (wr_beat),
    .wr_rsp_valid_i   (wr_rsp_valid),
    .wr_rsp_err_i     (wr_rsp_err),
    .rec_valid_o      (rec_valid),
    .rec_ready_i      (rec_ready),
    .rec_o            (rec),
    .drain_done_o     (drain_done),
    .abort_i          (abort),
    .abort_status_i   (abort_status)
  );

  // ==========================================================================
  // Core stub: decisions and channel values of the draining half
  // ==========================================================================

  int         final_dec[ALC_ABS_MAX_COUPLES];
  int         info     [ALC_ABS_MAX_COUPLES];
  int         chan     [ALC_ABS_MAX_COUPLES] [6];
  logic       p1_valid;
  logic       p2_valid;
  alc_index_t p1_nat;
  alc_index_t p1_int;
  alc_index_t p2_nat;
  alc_index_t p2_int;

  always @(posedge clk) begin
    p1_valid <= drain_rd;
    p1_nat   <= drain_nat_addr;
    p1_int   <= drain_int_addr;
    p2_valid <= p1_valid;
    p2_nat   <= p1_nat;
    p2_int   <= p1_int;
  end

  always_comb begin
    drain_nat_dec = 2'(final_dec[p2_nat]);
    drain_int_dec = 2'(final_dec[p2_int]);
    drain_sys.a   = 6'(chan[p2_nat][0]);
    drain_sys.b   = 6'(chan[p2_nat][1]);
    drain_sys.y1  = 6'(chan[p2_nat][2]);
    drain_sys.w1  = 6'(chan[p2_nat][3]);
    drain_par2.y2 = 6'(chan[p2_nat][4]);
    drain_par2.w2 = 6'(chan[p2_nat][5]);
  end

  // ==========================================================================
  // Memory model of the write client
  // ==========================================================================

  logic         [7:0] mem          [longint];
  alc_mem_req_t       granted      [$];
  int                 rsp_delay    [$];
  int                 beat_index;
  int                 wr_err_burst;
  int                 bursts;
  int                 ready_pct;
  int                 requests_after_abort;

  always @(posedge clk) begin
    wr_req_ready <= ($urandom_range(99) < ready_pct);
    wr_ready     <= ($urandom_range(99) < ready_pct);
    wr_rsp_valid <= 1'b0;
    wr_rsp_err   <= 1'b0;
    if (!rst_n) begin
      granted.delete();
      rsp_delay.delete();
      beat_index = 0;
    end else if (wr_req_valid && wr_req_ready) begin
      longint first;
      longint last;
      first = longint'(wr_req.addr);
      last  = first + 16 * (int'(wr_req.len) + 1) - 1;
      if ((first >> 12) != (last >> 12) || first[3:0] != 0) begin
        $display("ERROR: write %h len %0d crosses 4 KB or is unaligned", first, wr_req.len);
        errors++;
      end
      granted.push_back(wr_req);
      if (abort) begin
        requests_after_abort++;
      end
    end
    if (!rst_n) begin
    end else if (wr_valid && wr_ready) begin
      if (granted.size() == 0) begin
        $display("ERROR: write beat without a granted burst");
        errors++;
      end else begin
        for (int byte_index = 0; byte_index < 16; byte_index++) begin
          mem[longint'(granted[0].addr)+16*beat_index+byte_index] = wr_beat.data[8*byte_index+:8];
        end
        if (wr_beat.last != (beat_index == int'(granted[0].len))) begin
          $display("ERROR: write last flag at beat %0d of %0d", beat_index, granted[0].len);
          errors++;
        end
        if (beat_index == int'(granted[0].len)) begin
          void'(granted.pop_front());
          rsp_delay.push_back(cycle + $urandom_range(30));
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
    end
    if (rst_n && rsp_delay.size() != 0 && rsp_delay[0] <= cycle) begin
      void'(rsp_delay.pop_front());
      wr_rsp_valid <= 1'b1;
      wr_rsp_err   <= (bursts == wr_err_burst);
      bursts++;
    end
  end

  // a burst, once started, has no gap
  logic in_burst;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
    end else begin
      if (in_burst && !wr_valid) begin
        $display("ERROR: gap inside a write burst");
        errors++;
      end
      if (wr_valid && wr_ready) begin
        in_burst <= !wr_beat.last;
      end
    end
  end

  // ==========================================================================
  // Decision-write stimulus
  // ==========================================================================

  task automatic half_iteration(input chandle h, input int n, input int period, input bit dec2,
                                input bit last, input bit writes, input bit random_values);
    @(posedge clk);
    hi_start <= 1'b1;
    hi_dec2  <= dec2;
    @(posedge clk);
    hi_start <= 1'b0;
    repeat (12) @(posedge clk);
    if (writes) begin
      for (int i = 0; i < n; i++) begin
        int k;
        k = dec2 ? tb_perm_addr(h, i) : (i ^ 1) % n;
        if (!dec2 && (n % 2 == 1) && i == n - 1) k = n - 1;
        dw_valid   <= 1'b1;
        dw_bits    <= random_values ? 2'($urandom_range(3)) : 2'(final_dec[k]);
        dw_swap    <= dec2 && tb_perm_swap(h, i) != 0;
        dw_nat_res <= 3'(k % period);
        dw_ord_res <= 3'(i % period);
        @(posedge clk);
        if ($urandom_range(99) < 20) begin
          dw_valid <= 1'b0;
          @(posedge clk);
        end
      end
      dw_valid <= 1'b0;
    end
    repeat (2) @(posedge clk);
    hi_end  <= 1'b1;
    hi_last <= last;
    @(posedge clk);
    hi_end  <= 1'b0;
    hi_last <= 1'b0;
  endtask

  // ==========================================================================
  // One job
  // ==========================================================================

  // A hung job leaves the block in an unknown state, so the run stops here.
  task automatic hung(input string name, input string what);
    $display("ERROR: %s hung, %s within %0d cycles", name, what, CaseCycles);
    $display("FAIL tb_encout: %s hung", name);
    $fatal(1);
  endtask

  task automatic run_case(input int n, input int p0, input int p1, input int p2, input int p3,
                          input int mask, input int reenc, input int crc_len, input int flips,
                          input int last_dec2, input int write_err, input alc_status_e status,
                          input string name, input int reset_after = 0,
                          input int abort_after = 0, input alc_status_e kill = ALC_ST_ABORTED);
    chandle       h;
    alc_job_ctx_t ctx;
    int           start;
    int           case_errors;
    int           period;
    int           half_iters;
    int           row;
    longint       dec_base;
    longint       code_base;
    int           bytes;
    int           in_flight;
    bit           killed;
    bit           drained_at_record;

    case_errors = errors;
    job_half    = !job_half;
    h = alc_dpi_new();
    tb_prof_dvbrcs(h, n, p0, p1, p2, p3);
    alc_dpi_prof_set(h, "crc_len", 0, crc_len);
    alc_dpi_prof_set(h, "crc_poly", 0, (crc_len == 32) ? 32'h04C1_1DB7 : 32'h0080_1021);
    alc_dpi_prof_set(h, "crc_init", 0, 32'hFFFF_FFFF);
    alc_dpi_desc_set(h, "n", n);
    alc_dpi_desc_set(h, "mask", mask);
    alc_dpi_desc_set(h, "iterations", 2);
    alc_dpi_desc_set(h, "es_mode", 0);
    alc_dpi_desc_set(h, "llr_width", 6);
    alc_dpi_desc_set(h, "lsb_scale", 8);
    alc_dpi_desc_set(h, "replicas", 1);
    alc_dpi_desc_set(h, "reenc_mode", reenc);
    alc_dpi_desc_set(h, "tag", 32'h5EED_0000 + n);

    // information couples, a passing CRC appended when flips is zero
    for (int k = 0; k < n; k++) begin
      info[k] = $urandom_range(3);
    end
    if (flips == 0 && crc_len != 0) begin
      logic [31:0] register;
      logic [31:0] poly;
      int          bit_count;
      poly      = (crc_len == 32) ? 32'h04C1_1DB7 : 32'h0080_1021;
      register  = 32'hFFFF_FFFF;
      bit_count = 2 * n - crc_len;
      for (int i = 0; i < bit_count; i++) begin
        logic value;
        logic feedback;
        value    = (i % 2 == 0) ? 1'(info[i/2] >> 1) : 1'(info[i/2]);
        feedback = value ^ register[crc_len-1];
        register = register << 1;
        if (feedback) register = register ^ poly;
      end
      for (int i = 0; i < crc_len; i++) begin
        int index;
        index = bit_count + i;
        if (index % 2 == 0) begin
          info[index/2] = (info[index/2] & 1) | (int'(register[crc_len-1-i]) << 1);
        end else begin
          info[index/2] = (info[index/2] & 2) | int'(register[crc_len-1-i]);
        end
      end
    end
    for (int k = 0; k < n; k++) begin
      alc_dpi_info_set(h, k, info[k]);
    end
    if (alc_dpi_encode(h) != 0) begin
      $display("ERROR: %s model encode failed", name);
      errors++;
    end
    for (int k = 0; k < n; k++) begin
      for (int s = 0; s < 6; s++) begin
        int value;
        value = 4 + $urandom_range(27);
        if (alc_dpi_cw(h, k, s) != 0) value = -value;
        if ($urandom_range(999) < flips) value = -value;
        alc_dpi_chan_set(h, k, s, value);
      end
    end
    void'(alc_dpi_decode(h));
    half_iters = alc_dpi_result(h, "half_iters");
    for (int k = 0; k < n; k++) begin
      final_dec[k] = alc_dpi_dec(h, half_iters, k);
      for (int s = 0; s < 6; s++) begin
        chan[k][s] = tb_chan_get(h, k, s);
      end
    end

    // job context as alc_jobq would copy it
    period            = tb_prof_get(h, "period", 0);
    row               = n % period;
    dec_base          = 64'h2_0000_0F00 + 64'h10 * $urandom_range(15);
    code_base         = 64'h3_0000_0E00 + 64'h10 * $urandom_range(31);
    ctx               = '0;
    ctx.tag           = 32'h5EED_0000 + n;
    ctx.ring          = 2'($urandom_range(3));
    ctx.slot          = 16'($urandom_range(65535));
    ctx.n_couples     = ALC_COUNT_W'(n);
    ctx.iterations    = 5'd2;
    ctx.llr_width     = 4'd6;
    ctx.lsb_scale     = 6'd8;
    ctx.replicas      = 3'd1;
    ctx.reenc_mode    = alc_reenc_mode_e'(reenc);
    ctx.dec_addr      = ALC_ADDR_W'(dec_base);
    ctx.code_addr     = ALC_ADDR_W'(code_base);
    ctx.code.fb_taps  = 3'(tb_prof_get(h, "fb_taps", 0));
    ctx.code.y_taps   = 4'(tb_prof_get(h, "y_taps", 0));
    ctx.code.w_taps   = 4'(tb_prof_get(h, "w_taps", 0));
    ctx.code.period   = 3'(period);
    ctx.code.swap_en  = 1'(tb_prof_get(h, "swap_en", 0));
    ctx.perm.p0       = ALC_INDEX_W'(tb_prof_get(h, "p0", 0));
    ctx.perm.p0_mod_p = 3'(tb_prof_get(h, "p0", 0) % period);
    ctx.perm.n_mod_p  = 3'(row);
    for (int r = 0; r < 4; r++) begin
      ctx.perm.q[r]       = ALC_INDEX_W'(tb_prof_get(h, "q", r));
      ctx.perm.q_mod_p[r] = 3'(tb_prof_get(h, "q", r) % period);
    end
    ctx.mask.period = ALC_PERIOD_W'(tb_prof_get(h, "mask_period", mask));
    for (int s = 0; s < 6; s++) begin
      ctx.mask.pattern[s] = tb_prof_get(h, "mask_bits", mask * 6 + s);
    end
    for (int s = 0; s < 8; s++) begin
      ctx.circ_row[s] = 3'(tb_prof_get(h, "circ", row * 8 + s));
    end
    ctx.crc.len  = ALC_CRC_LEN_W'(crc_len);
    ctx.crc.poly = (crc_len == 32) ? 32'h04C1_1DB7 : 32'h0080_1021;
    ctx.crc.init = 32'hFFFF_FFFF;

    // decode seen through the decision-write port
    mem.delete();
    bursts       = 0;
    wr_err_burst = write_err ? $urandom_range(2) : -1;
    dec_ctx      = alc_dec_view(ctx);
    if (status == ALC_ST_OK) begin
      half_iteration(h, n, period, 1'b1, 1'b0, 1'b1, 1'b1);
      half_iteration(h, n, period, last_dec2 != 0, last_dec2 == 2, 1'b1, 1'b0);
      if (last_dec2 != 2) begin
        half_iteration(h, n, period, 1'b1, 1'b1, 1'b0, 1'b0);
      end
    end

    // drain, offered in the cycle after the last hi_end
    start = cycle;
    if (status != ALC_ST_OK) @(posedge clk);
    drain_ctx        <= alc_drain_view(ctx);
    drain_status     <= status;
    drain_half_iters <= 6'(half_iters);
    drain_last_dec2  <= (last_dec2 != 0);
    drain_valid      <= 1'b1;
    @(posedge clk);
    while (!drain_ready && cycle - start < CaseCycles) @(posedge clk);
    if (!drain_ready) begin
      hung(name, "never took the drain");
    end
    if (reset_after != 0) begin
      drain_valid <= 1'b0;
      repeat (reset_after) @(posedge clk);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      repeat (3) @(posedge clk);
      $display("ok   %s: reset after %0d cycles", name, reset_after);
      alc_dpi_free(h);
      return;
    end
    if (reenc != 0 && status == ALC_ST_OK && (!lookup_hit || lookup_s0n1 != 3'(alc_dpi_result(
        h, "s0n1"
      )) || (last_dec2 != 0 && lookup_s0n2 != 3'(alc_dpi_result(
        h, "s0n2"
      ))))) begin
      $display("ERROR: %s pass 1 states %0d %0d, model %0d %0d", name, lookup_s0n1, lookup_s0n2,
               alc_dpi_result(h, "s0n1"), alc_dpi_result(h, "s0n2"));
      errors++;
    end
    drain_valid <= 1'b0;

    // abort held from the drain until the half is free, with writes in
    // flight when the job writes at all
    killed               = 1'b0;
    in_flight            = 0;
    requests_after_abort = 0;
    if (abort_after != 0) begin
      repeat (abort_after - 1) @(posedge clk);
      if (abort_after > 20) begin
        while (granted.size() == 0 && rsp_delay.size() == 0 && !rec_valid &&
               cycle - start < CaseCycles) begin
          @(posedge clk);
        end
      end
      in_flight = granted.size() + rsp_delay.size();
      killed = !rec_valid;
      abort_status <= kill;
      abort <= 1'b1;
    end

    drained_at_record = 1'b1;
    while (!(rec_valid && rec_ready) && cycle - start < CaseCycles) @(posedge clk);
    drained_at_record = (granted.size() == 0) && (rsp_delay.size() == 0);
    if (!(rec_valid && rec_ready)) begin
      hung(name, "gave no record");
    end else if (killed) begin
      if (rec.status != kill || rec.tag != ctx.tag || rec.ring != ctx.ring ||
          rec.slot != ctx.slot) begin
        $display("ERROR: %s record ids %h %h %h %h", name, rec.status, rec.tag, rec.ring, rec.slot);
        errors++;
      end
      if (rec.half_iters != 0 || rec.crc_checked || rec.crc_pass || rec.enc_end_err ||
          rec.chan_errors != 0 || rec.crc_value != 0) begin
        $display("ERROR: %s aborted record carries words 2 and 3", name);
        errors++;
      end
      if (!drained_at_record) begin
        $display("ERROR: %s record before every write response", name);
        errors++;
      end
      if (requests_after_abort > 1) begin
        $display("ERROR: %s %0d write bursts after the abort", name, requests_after_abort);
        errors++;
      end
      if (abort_after > 20 && in_flight == 0) begin
        $display("ERROR: %s no write in flight at the abort", name);
        errors++;
      end
      $display("     %s: %0d bursts in flight at the abort", name, in_flight);
    end else begin
      alc_status_e expected_status;
      expected_status = write_err ? ALC_ST_WRITE_ERR : status;
      if (rec.status != expected_status || rec.tag != ctx.tag || rec.ring != ctx.ring ||
          rec.slot != ctx.slot) begin
        $display("ERROR: %s record ids %h %h %h %h", name, rec.status, rec.tag, rec.ring, rec.slot);
        errors++;
      end
      if (status == ALC_ST_OK) begin
        if (rec.half_iters != 6'(half_iters) || rec.crc_checked != 1'(alc_dpi_result(
            h, "crc_checked"
          )) || rec.crc_pass != 1'(alc_dpi_result(
            h, "crc_pass"
          )) || rec.crc_value != 32'(alc_dpi_result(
            h, "crc_value"
          )) || rec.chan_errors != 16'(alc_dpi_result(
            h, "chan_errors"
          )) || rec.enc_end_err != 1'(alc_dpi_result(
            h, "enc_end_err"
          ))) begin
          $display("ERROR: %s record %0d %0d %0d %h %0d %0d, model %0d %0d %0d %h %0d %0d", name,
                   rec.half_iters, rec.crc_checked, rec.crc_pass, rec.crc_value, rec.chan_errors,
                   rec.enc_end_err, half_iters, alc_dpi_result(h, "crc_checked"), alc_dpi_result(
                   h, "crc_pass"), alc_dpi_result(h, "crc_value"), alc_dpi_result(h, "chan_errors"
                   ), alc_dpi_result(h, "enc_end_err"));
          errors++;
        end
        if (rec.enc_end_err) begin
          $display("ERROR: %s encoder did not end in its circulation state", name);
          errors++;
        end
        for (int which = 0; which < 2; which++) begin
          longint base;
          base  = (which == 0) ? dec_base : code_base;
          bytes = alc_dpi_out_bytes(h, which);
          for (int i = 0; i < bytes; i++) begin
            if (!mem.exists(base + i) || mem[base+i] != 8'(alc_dpi_out_byte(h, which, i))) begin
              if (errors - case_errors < 8) begin
                $display("ERROR: %s stream %0d byte %0d got %h expected %h", name, which, i,
                         mem.exists(base + i) ? mem[base+i] : 8'hXX, 8'(alc_dpi_out_byte(
                         h, which, i)));
              end
              errors++;
            end
          end
          if (mem.exists(base + bytes) || mem.exists(base - 1)) begin
            $display("ERROR: %s stream %0d written outside its %0d bytes", name, which, bytes);
            errors++;
          end
        end
        if (reenc == 0 && mem.exists(code_base)) begin
          $display("ERROR: %s re-encoded stream written with re-encoding off", name);
          errors++;
        end
      end else if (mem.size() != 0 || rec.half_iters != 0 || rec.crc_value != 0) begin
        $display("ERROR: %s job without decode wrote output or record fields", name);
        errors++;
      end
    end
    while (!drain_done && cycle - start < CaseCycles) @(posedge clk);
    if (!drain_done) begin
      hung(name, "never freed the half");
    end
    abort <= 1'b0;
    if (granted.size() != 0 || rsp_delay.size() != 0) begin
      $display("ERROR: %s record before every write response", name);
      errors++;
    end
    $display(
      "%s %s: n %0d mask %0d reenc %0d crc %0d pass %0d half-iterations %0d errors %0d cycles %0d",
      (errors == case_errors) ? "ok  " : "FAIL", name, n, mask, reenc, crc_len, rec.crc_pass,
      half_iters, alc_dpi_result(h, "chan_errors"), cycle - start);
    alc_dpi_free(h);
    repeat (3) @(posedge clk);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  always @(posedge clk) begin
    rec_ready <= ($urandom_range(99) < 50);
  end

  initial begin
    int unsigned seed;

    errors       = 0;
    cycle        = 0;
    hi_start     = 1'b0;
    hi_dec2      = 1'b0;
    hi_end       = 1'b0;
    hi_last      = 1'b0;
    dw_valid     = 1'b0;
    dw_bits      = '0;
    dw_swap      = 1'b0;
    dw_nat_res   = '0;
    dw_ord_res   = '0;
    dec_ctx      = '0;
    drain_valid  = 1'b0;
    drain_ctx    = '0;
    job_half     = 1'b0;
    drain_status = ALC_ST_OK;
    abort        = 1'b0;
    abort_status = ALC_ST_ABORTED;
    beat_index   = 0;
    ready_pct    = 70;
    rst_n        = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // last half-iteration of decoder 2, so both pass 1 results come from writes
    run_case(48, 11, 24, 0, 24, 0, 1, 16, 0, 2, 0, ALC_ST_OK, "n48_mother");
    run_case(752, 19, 376, 224, 600, 0, 1, 32, 40, 2, 0, ALC_ST_OK, "n752_mother_noisy");
    run_case(752, 19, 376, 224, 600, 1, 2, 16, 40, 2, 0, ALC_ST_OK, "n752_rate45");
    run_case(752, 19, 376, 224, 600, 2, 2, 24, 40, 2, 0, ALC_ST_OK, "n752_rate67");
    run_case(48, 11, 24, 0, 24, 2, 0, 0, 20, 2, 0, ALC_ST_OK, "n48_reenc_off");

    // noiseless codewords with a passing CRC
    run_case(752, 19, 376, 224, 600, 0, 1, 16, 0, 2, 0, ALC_ST_OK, "n752_crc16_pass");
    run_case(48, 11, 24, 0, 24, 1, 2, 32, 0, 2, 0, ALC_ST_OK, "n48_crc32_pass");

    // decoder 1 last, the interleaved pass 1 runs in alc_enc
    run_case(48, 11, 24, 0, 24, 0, 1, 16, 30, 0, 0, ALC_ST_OK, "n48_dec1_last");
    run_case(752, 19, 376, 224, 600, 1, 2, 32, 30, 0, 0, ALC_ST_OK, "n752_dec1_last");

    // cancelled half-iteration after the last one that wrote
    run_case(752, 19, 376, 224, 600, 0, 1, 16, 10, 1, 0, ALC_ST_OK, "n752_cancelled");

    // back-pressure, write error, jobs without decode
    ready_pct = 25;
    run_case(752, 19, 376, 224, 600, 0, 1, 16, 10, 2, 0, ALC_ST_OK, "n752_slow_bus");
    ready_pct = 70;
    run_case(752, 19, 376, 224, 600, 0, 1, 16, 10, 2, 1, ALC_ST_OK, "n752_write_err");
    run_case(48, 11, 24, 0, 24, 0, 1, 16, 0, 2, 0, ALC_ST_LLR_READ_ERR, "llr_read_err");
    run_case(48, 11, 24, 0, 24, 0, 1, 16, 0, 2, 0, ALC_ST_ABORTED, "aborted");
    run_case(48, 11, 24, 0, 24, 1, 2, 32, 5, 2, 0, ALC_ST_OK, "n48_after");

    // aborts with writes in flight, in pass 1, and of a job already aborted
    ready_pct = 25;
    run_case(752, 19, 376, 224, 600, 0, 1, 16, 10, 2, 0, ALC_ST_OK, "abort_writes", 0, 100);
    run_case(752, 19, 376, 224, 600, 1, 2, 16, 10, 2, 0, ALC_ST_OK, "timeout_writes", 0, 300,
             ALC_ST_TIMEOUT);
    ready_pct = 70;
    run_case(752, 19, 376, 224, 600, 0, 1, 16, 10, 0, 0, ALC_ST_OK, "abort_pass1", 0, 5);
    run_case(48, 11, 24, 0, 24, 0, 1, 16, 0, 2, 0, ALC_ST_ABORTED, "timeout_of_aborted", 0, 1,
             ALC_ST_TIMEOUT);
    run_case(752, 19, 376, 224, 600, 1, 2, 32, 10, 2, 0, ALC_ST_OK, "after_abort");

    // reset in mid-drain, then a clean job
    ready_pct = 40;
    run_case(752, 19, 376, 224, 600, 0, 1, 16, 10, 2, 0, ALC_ST_OK, "reset_mid", 300);
    ready_pct = 70;
    run_case(752, 19, 376, 224, 600, 2, 2, 32, 10, 2, 0, ALC_ST_OK, "after_reset");

    if (errors == 0) begin
      $display("PASS tb_encout in %0d cycles", cycle);
      $finish;
    end else begin
      $display("FAIL tb_encout: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
