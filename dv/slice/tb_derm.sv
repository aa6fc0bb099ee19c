// ============================================================================
// tb_derm.sv : alc_derm testbench against the bit-true model
// ============================================================================

`timescale 1ns / 1ps

module tb_derm;
  import alc_pkg::*;
  import alc_dpi_pkg::*;

  import "DPI-C" function int tb_chan_get(
    input chandle h,
    input int k,
    input int stream
  );

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  localparam int unsigned CaseCycles     = 400000;
  localparam int unsigned WatchdogCycles = 120000;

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
      $display("FAIL tb_derm: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic           load_valid;
  logic           load_ready;
  alc_load_ctx_t  load_ctx;
  logic           load_we;
  alc_index_t     load_addr;
  alc_sys_word_t  [1:0] load_sys;
  alc_par2_word_t [1:0] load_par2;
  logic           load_done;
  alc_status_e    load_status;
  logic           abort;
  logic           rd_req_valid;
  logic           rd_req_ready;
  alc_mem_req_t   rd_req;
  logic           rd_valid;
  logic           rd_ready;
  alc_rd_beat_t   rd_beat;

  alc_derm u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .load_valid_i  (load_valid),
    .load_ready_o  (load_ready),
    .load_ctx_i    (load_ctx),
    .load_we_o     (load_we),
    .load_addr_o   (load_addr),
    .load_sys_o    (load_sys),
    .load_par2_o   (load_par2),
    .load_done_o   (load_done),
    .load_status_o (load_status),
    .abort_i       (abort),
    .rd_req_valid_o(rd_req_valid),
    .rd_req_ready_i(rd_req_ready),
    .rd_req_o      (rd_req),
    .rd_valid_i    (rd_valid),
    .rd_ready_o    (rd_ready),
    .rd_beat_i     (rd_beat)
  );

  // ==========================================================================
  // Memory model of the read client
  // ==========================================================================

  logic         [7:0] mem                [longint];
  alc_mem_req_t       pending            [               $];
  int                 beat_index;
  int                 beats_taken;
  int                 err_beat;
  int                 ready_pct;
  int                 valid_pct;
  int                 requests_after_err;
  int                 requests_after_abort;
  int                 writes_after_abort;
  logic               err_sent;
  longint             stream_base        [ALC_MAX_REPLICAS];
  longint             stream_bytes       [ALC_MAX_REPLICAS];
  int                 stream_beats_read  [ALC_MAX_REPLICAS];
  int                 replicas;
  int                 latency;
  int                 last_beat_cycle;
  int                 pending_due        [               $];

  always_comb begin
    rd_beat = '0;
    if (pending.size() != 0) begin
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        longint address;
        address = longint'(pending[0].addr) + 16 * beat_index + byte_index;
        rd_beat.data[8*byte_index+:8] = mem.exists(address) ? mem[address] : 8'hA5;
      end
      rd_beat.last = (beat_index == int'(pending[0].len));
      rd_beat.err  = (beats_taken == err_beat);
    end
  end

  // the memory port is reset together with the block
  always @(posedge clk) begin
    rd_req_ready <= ($urandom_range(99) < ready_pct);
    if (!rst_n) begin
      pending.delete();
      pending_due.delete();
      beat_index <= 0;
      rd_valid   <= 1'b0;
    end else if (rd_req_valid && rd_req_ready) begin
      int replica;
      longint first;
      longint last;
      first   = longint'(rd_req.addr);
      last    = first + 16 * (int'(rd_req.len) + 1) - 1;
      replica = -1;
      for (int r = 0; r < replicas; r++) begin
        if (first >= stream_base[r] && first < stream_base[r] + stream_bytes[r]) begin
          replica = r;
        end
      end
      if (replica < 0 || last >= stream_base[replica] + stream_bytes[replica]) begin
        $display("ERROR: read %h len %0d outside every stream", first, rd_req.len);
        errors++;
      end else begin
        stream_beats_read[replica] += int'(rd_req.len) + 1;
      end
      if ((first >> 12) != (last >> 12)) begin
        $display("ERROR: read %h len %0d crosses 4 KB", first, rd_req.len);
        errors++;
      end
      if (err_sent) begin
        requests_after_err++;
      end
      if (abort) begin
        requests_after_abort++;
      end
      pending.push_back(rd_req);
      pending_due.push_back(cycle + latency);
    end
    if (!rst_n) begin
    end else if (rd_valid && rd_ready) begin
      if (rd_beat.err) begin
        err_sent <= 1'b1;
      end
      beats_taken     <= beats_taken + 1;
      last_beat_cycle <= cycle;
      if (rd_beat.last) begin
        void'(pending.pop_front());
        void'(pending_due.pop_front());
        beat_index <= 0;
      end else begin
        beat_index <= beat_index + 1;
      end
      rd_valid <= 1'b0;
    end else if (!rd_valid || !rd_ready) begin
      rd_valid <= (pending.size() != 0) && (pending_due[0] <= cycle) &&
                  ($urandom_range(99) < valid_pct);
    end
  end

  // valid must hold until taken, so it only drops after a transfer
  always @(posedge clk) begin
    if (rd_valid && !rd_ready && pending.size() == 0) begin
      $display("ERROR: beat valid without a request");
      errors++;
    end
  end

  // ==========================================================================
  // Couple writes
  // ==========================================================================

  alc_sys_word_t  got_sys     [ALC_ABS_MAX_COUPLES + 1];
  alc_par2_word_t got_par2    [ALC_ABS_MAX_COUPLES + 1];
  int             got_count   [ALC_ABS_MAX_COUPLES + 1];
  int             odd_address;

  // every write carries the couple pair at load_addr and load_addr + 1
  always @(posedge clk) begin
    if (load_we) begin
      for (int p = 0; p < 2; p++) begin
        got_sys[int'(load_addr)+p]   <= load_sys[p];
        got_par2[int'(load_addr)+p]  <= load_par2[p];
        got_count[int'(load_addr)+p] <= got_count[int'(load_addr)+p] + 1;
      end
      if (load_addr[0]) begin
        odd_address <= odd_address + 1;
      end
    end
    if (load_we && abort) begin
      writes_after_abort <= writes_after_abort + 1;
    end
  end

  // ==========================================================================
  // One job
  // ==========================================================================

  // A hung job leaves the block in an unknown state, so the run stops here.
  task automatic hung(input string name, input string what);
    $display("ERROR: %s hung, %s within %0d cycles", name, what, CaseCycles);
    $display("FAIL tb_derm: %s hung", name);
    $fatal(1);
  endtask

  // end of an aborted or failed job
  task automatic check_stopped(input string name, input alc_status_e status);
    if (load_status != status) begin
      $display("ERROR: %s status %s", name, load_status.name());
      errors++;
    end
    if (pending.size() != 0) begin
      $display("ERROR: %s done with %0d bursts outstanding", name, pending.size());
      errors++;
    end
  endtask

  task automatic run_case(input int n, input int width, input int period,
                          input int unsigned patterns[6], input int reps, input int scale,
                          input int value_mode, input int inject_err, input string name,
                          input int reset_after = 0, input int abort_after = 0,
                          input int tail_bound = 0);
    chandle       h;
    alc_job_ctx_t ctx;
    int           bytes;
    int           start;
    int           case_errors;
    int           expected;
    int           got;
    int           half;
    int           outstanding_at_abort;

    case_errors = errors;
    h = alc_dpi_new();
    alc_dpi_prof_set(h, "mask_period", 0, period);
    for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
      alc_dpi_prof_set(h, "mask_bits", s, int'(patterns[s]));
    end
    alc_dpi_desc_set(h, "n", n);
    alc_dpi_desc_set(h, "mask", 0);
    alc_dpi_desc_set(h, "llr_width", width);
    alc_dpi_desc_set(h, "lsb_scale", scale);
    alc_dpi_desc_set(h, "replicas", reps);

    // received values, full scale of opposite signs in mode 1
    half = 1 << (width - 1);
    for (int r = 0; r < reps; r++) begin
      for (int k = 0; k < n; k++) begin
        for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
          int value;
          if (value_mode == 1) begin
            value = ((r + k + s) % 2 == 0) ? half - 1 : -half;
          end else begin
            value = $urandom_range(2 * half - 1) - half;
          end
          alc_dpi_llr_set(h, r, k, s, value);
        end
      end
    end
    alc_dpi_derm(h);

    // replica streams in memory, each near a 4 KB boundary
    mem.delete();
    bytes    = alc_dpi_stream_bytes(h);
    replicas = reps;
    ctx      = '0;
    for (int r = 0; r < reps; r++) begin
      stream_base[r]       = 64'h1_0000_0000 + 64'h10_0000 * r + 64'hF00 - 16 * $urandom_range(20);
      stream_bytes[r]      = bytes;
      stream_beats_read[r] = 0;
      for (int i = 0; i < bytes; i++) begin
        mem[stream_base[r]+i] = 8'(alc_dpi_stream_byte(h, r, i));
      end
      ctx.llr_addr[r] = ALC_ADDR_W'(stream_base[r]);
    end
    ctx.n_couples   = ALC_COUNT_W'(n);
    ctx.llr_width   = 4'(width);
    ctx.lsb_scale   = 6'(scale);
    ctx.replicas    = 3'(reps);
    ctx.mask.period = ALC_PERIOD_W'(period);
    for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
      ctx.mask.pattern[s] = patterns[s];
    end
    for (int k = 0; k <= n; k++) begin
      got_count[k] = 0;
    end
    odd_address        = 0;
    beats_taken        = 0;
    err_beat           = inject_err ? $urandom_range(bytes / 16 * reps - 1) : -1;
    err_sent           = 1'b0;
    requests_after_err = 0;
    requests_after_abort = 0;
    writes_after_abort = 0;
    outstanding_at_abort = 0;

    // hand over the job
    @(posedge clk);
    load_ctx   <= alc_load_view(ctx);
    load_valid <= 1'b1;
    start = cycle;
    @(posedge clk);
    while (!load_ready && cycle - start < CaseCycles) @(posedge clk);
    if (!load_ready) begin
      hung(name, "never took the job");
    end
    load_valid <= 1'b0;
    start = cycle;

    // reset in mid-job, nothing of the job is checked
    if (reset_after != 0) begin
      repeat (reset_after) @(posedge clk);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      repeat (3) @(posedge clk);
      $display("ok   %s: reset after %0d cycles", name, reset_after);
      alc_dpi_free(h);
      return;
    end

    // abort, with reads in flight when the job has reached its run phase
    if (abort_after != 0) begin
      repeat (abort_after - 1) @(posedge clk);
      if (abort_after > 20) begin
        while (pending.size() < 2 && !load_done && cycle - start < CaseCycles) @(posedge clk);
      end
      outstanding_at_abort = pending.size();
      abort <= 1'b1;
    end

    while (!load_done && cycle - start < CaseCycles) @(posedge clk);
    abort <= 1'b0;
    if (load_done && tail_bound != 0) begin
      $display("     %s: load done %0d cycles after the last beat, bound %0d", name,
               cycle - last_beat_cycle, tail_bound);
      if (cycle - last_beat_cycle > tail_bound) begin
        $display("ERROR: %s load done %0d cycles after the last beat, above %0d", name,
                 cycle - last_beat_cycle, tail_bound);
        errors++;
      end
    end
    if (!load_done) begin
      hung(name, "never finished");
    end else if (abort_after != 0) begin
      check_stopped(name, ALC_ST_ABORTED);
      if (requests_after_abort > 1) begin
        $display("ERROR: %s issued %0d reads after the abort", name, requests_after_abort);
        errors++;
      end
      // the abort is registered, so one couple can still be written
      if (writes_after_abort > 2) begin
        $display("ERROR: %s wrote %0d couples after the abort", name, writes_after_abort);
        errors++;
      end
      if (abort_after > 20 && outstanding_at_abort == 0) begin
        $display("ERROR: %s no read was in flight at the abort", name);
        errors++;
      end
      $display("     %s: %0d bursts in flight at the abort", name, outstanding_at_abort);
    end else if (inject_err) begin
      check_stopped(name, ALC_ST_LLR_READ_ERR);
      if (requests_after_err > 1) begin
        $display("ERROR: %s issued %0d reads after the error", name, requests_after_err);
        errors++;
      end
    end else begin
      if (load_status != ALC_ST_OK) begin
        $display("ERROR: %s status %s", name, load_status.name());
        errors++;
      end
      for (int r = 0; r < reps; r++) begin
        if (stream_beats_read[r] != bytes / 16) begin
          $display("ERROR: %s replica %0d read %0d beats, stream has %0d", name, r,
                   stream_beats_read[r], bytes / 16);
          errors++;
        end
      end
      if (odd_address != 0) begin
        $display("ERROR: %s wrote %0d pairs at an odd couple", name, odd_address);
        errors++;
      end
      for (int k = 0; k < n; k++) begin
        logic [5:0][ALC_CHAN_W-1:0] values;
        values = {
          got_par2[k].w2, got_par2[k].y2, got_sys[k].w1, got_sys[k].y1, got_sys[k].b, got_sys[k].a
        };
        if (got_count[k] != 1) begin
          $display("ERROR: %s couple %0d written %0d times", name, k, got_count[k]);
          errors++;
        end
        for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
          expected = tb_chan_get(h, k, s);
          got      = int'($signed(values[s]));
          if (got != expected && errors - case_errors < 8) begin
            $display("ERROR: %s couple %0d stream %0d got %0d expected %0d", name, k, s, got,
                     expected);
            errors++;
          end
        end
      end
    end
    $display("%s %s: n %0d width %0d period %0d replicas %0d scale %0d bytes %0d cycles %0d",
             (errors == case_errors) ? "ok  " : "FAIL", name, n, width, period, reps, scale, bytes,
             cycle - start);
    alc_dpi_free(h);
    repeat (3) @(posedge clk);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  function automatic int unsigned random_pattern(input int period, input int density);
    int unsigned value;
    value = 0;
    for (int phase = 0; phase < period; phase++) begin
      if ($urandom_range(99) < density) begin
        value |= 1 << phase;
      end
    end
    return value;
  endfunction

  initial begin
    int unsigned patterns[6];
    int          scales  [6] = '{8, 0, 63, 1, 13, 37};
    int unsigned seed;

    errors     = 0;
    cycle      = 0;
    load_valid = 1'b0;
    load_ctx   = '0;
    abort      = 1'b0;
    rd_valid   = 1'b0;
    beat_index = 0;
    ready_pct  = 60;
    valid_pct  = 70;
    replicas   = 1;
    latency    = 0;
    rst_n      = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // every period, every width, every replica count
    for (int period = 1; period <= 32; period++) begin
      int density;
      density = (period % 3 == 0) ? 30 : 80;
      for (int s = 0; s < 6; s++) begin
        patterns[s] = random_pattern(period, density);
      end
      patterns[0] |= 1;
      run_case(48 + $urandom_range(300), 4 + (period % 5), period, patterns, 1 + (period % 4),
               scales[period%6], 0, 0, $sformatf("period%0d", period));
    end

    // mother rate, long job, several chunks of every replica
    for (int s = 0; s < 6; s++) patterns[s] = 1;
    for (int width = 4; width <= 8; width++) begin
      run_case(700 + 37 * width, width, 1, patterns, 1 + (width % 4), 11, 0, 0, $sformatf(
               "mother%0d", width));
    end
    ready_pct = 100;
    valid_pct = 100;
    run_case(2048, 8, 1, patterns, 4, 63, 0, 0, "full_n2048");
    ready_pct = 60;
    valid_pct = 70;

    // full-scale replicas of opposite sign, saturating scale
    run_case(96, 8, 1, patterns, 2, 63, 1, 0, "opposite_full");
    run_case(96, 4, 1, patterns, 3, 63, 1, 0, "opposite_w4");

    // DVB-RCS rate 6/7 layout and a mask with a fully punctured phase
    patterns = '{32'h3F, 32'h3F, 32'h01, 32'h00, 32'h01, 32'h00};
    run_case(752, 6, 6, patterns, 1, 8, 0, 0, "rate67");
    run_case(751, 5, 6, patterns, 2, 8, 0, 0, "rate67_odd_n");

    // Short stream behind a 200-cycle memory at full rate. The couple pairs
    // keep up with the beats, so loading ends within the bound after the
    // last beat.
    ready_pct = 100;
    valid_pct = 100;
    latency   = 200;
    run_case(752, 4, 6, patterns, 1, 8, 0, 0, "rate67_tail", 0, 0, 64);
    latency   = 0;
    ready_pct = 60;
    valid_pct = 70;
    patterns = '{32'h0D, 32'h0D, 32'h01, 32'h04, 32'h08, 32'h00};
    run_case(200, 5, 4, patterns, 2, 20, 0, 0, "punctured_phase");
    patterns = '{32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0};
    run_case(64, 6, 3, patterns, 1, 8, 0, 0, "nothing_sent");

    // read errors
    for (int s = 0; s < 6; s++) patterns[s] = 1;
    run_case(400, 7, 1, patterns, 2, 8, 0, 1, "read_err_a");
    run_case(160, 4, 1, patterns, 1, 8, 0, 1, "read_err_b");
    run_case(100, 6, 1, patterns, 1, 8, 0, 0, "after_err");

    // abort before the reads start, with reads in flight, and at a stall
    run_case(600, 8, 1, patterns, 3, 8, 0, 0, "abort_early", 0, 1);
    run_case(900, 8, 1, patterns, 3, 8, 0, 0, "abort_in_flight", 0, 150);
    valid_pct = 10;
    run_case(900, 6, 1, patterns, 4, 8, 0, 0, "abort_slow_beats", 0, 400);
    valid_pct = 70;
    run_case(300, 5, 1, patterns, 2, 8, 0, 0, "after_abort");

    // reset in mid-traffic, then a clean job
    run_case(900, 8, 1, patterns, 3, 8, 0, 0, "reset_mid", 400);
    run_case(300, 5, 1, patterns, 2, 8, 0, 0, "after_reset");

    if (errors == 0) begin
      $display("PASS tb_derm in %0d cycles", cycle);
      $finish;
    end else begin
      $display("FAIL tb_derm: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
