// ============================================================================
// alc_dpi_tb.sv : DPI-C smoke test of the bit-true model
// ============================================================================

module alc_dpi_tb;

  import alc_dpi_pkg::*;

  localparam int unsigned N_COUPLES = 48;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned LLR_WIDTH = 5;
  localparam int unsigned MOTHER_BYTES = 48;

  // DVB-RCS circulation rows 1 to 6, entry 0 in the low bits
  localparam logic [6:1][7:0][2:0] CIRC_TABLE = '{
      '{3'd2, 3'd5, 3'd4, 3'd3, 3'd1, 3'd6, 3'd7, 3'd0},
      '{3'd6, 3'd4, 3'd3, 3'd1, 3'd7, 3'd5, 3'd2, 3'd0},
      '{3'd3, 3'd7, 3'd2, 3'd6, 3'd5, 3'd1, 3'd4, 3'd0},
      '{3'd4, 3'd1, 3'd7, 3'd2, 3'd6, 3'd3, 3'd5, 3'd0},
      '{3'd1, 3'd2, 3'd6, 3'd5, 3'd4, 3'd7, 3'd3, 3'd0},
      '{3'd5, 3'd3, 3'd1, 3'd7, 3'd2, 3'd4, 3'd6, 3'd0}
  };

  logic clk_i;
  int   cycles;
  int   errors;

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("FAIL alc_dpi_tb: watchdog");
      $fatal(1);
    end
  end

  // ==========================================================================
  // Profile and descriptor
  // ==========================================================================

  task automatic load_profile(chandle h);
    alc_dpi_prof_set(h, "fb_taps", 0, 5);
    alc_dpi_prof_set(h, "y_taps", 0, 13);
    alc_dpi_prof_set(h, "w_taps", 0, 9);
    alc_dpi_prof_set(h, "period", 0, 7);
    alc_dpi_prof_set(h, "swap_en", 0, 1);
    alc_dpi_prof_set(h, "window", 0, 32);
    alc_dpi_prof_set(h, "prologue", 0, 64);
    alc_dpi_prof_set(h, "p0", 0, 11);
    alc_dpi_prof_set(h, "q", 0, 1);
    alc_dpi_prof_set(h, "q", 1, 1);
    alc_dpi_prof_set(h, "q", 2, 1);
    alc_dpi_prof_set(h, "q", 3, 1);
    for (int i = 0; i < 16; i++) begin
      alc_dpi_prof_set(h, "scale", i, 12);
    end
    alc_dpi_prof_set(h, "mask_period", 1, 4);
    alc_dpi_prof_set(h, "mask_bits", 6 + 0, 'hF);
    alc_dpi_prof_set(h, "mask_bits", 6 + 1, 'hF);
    alc_dpi_prof_set(h, "mask_bits", 6 + 2, 'h1);
    alc_dpi_prof_set(h, "mask_bits", 6 + 4, 'h1);
    for (int row = 1; row <= 6; row++) begin
      for (int s0n = 0; s0n < 8; s0n++) begin
        alc_dpi_prof_set(h, "circ", row * 8 + s0n, int'(CIRC_TABLE[row][s0n]));
      end
    end
    alc_dpi_prof_set(h, "circ_valid", 0, 'h7E);
    alc_dpi_prof_set(h, "enabled", 0, 1);
  endtask

  task automatic load_desc(chandle h);
    alc_dpi_desc_set(h, "n", N_COUPLES);
    alc_dpi_desc_set(h, "profile", 2);
    alc_dpi_desc_set(h, "mask", 1);
    alc_dpi_desc_set(h, "iterations", 2);
    alc_dpi_desc_set(h, "es_mode", 1);
    alc_dpi_desc_set(h, "llr_width", LLR_WIDTH);
    alc_dpi_desc_set(h, "lsb_scale", 16);
    alc_dpi_desc_set(h, "replicas", 2);
    alc_dpi_desc_set(h, "reenc_mode", 1);
    alc_dpi_desc_set(h, "tag", 'h1234);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  task automatic expect_equal(string what, int got, int want);
    if (got != want) begin
      $display("FAIL %s: got %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  initial begin
    chandle h;
    int     info       [N_COUPLES];
    int     status;
    int     byte_value;
    int     bit_a;
    int     bit_b;
    int     ext_sum;

    cycles = 0;
    errors = 0;
    void'($urandom(7));
    h = alc_dpi_new();
    load_profile(h);
    load_desc(h);

    // N = 48 with equal Q values is an accepted permutation
    expect_equal("validate", alc_dpi_validate(h, 512), 0);
    expect_equal("validate above MAX_COUPLES", alc_dpi_validate(h, 47), 'h10);
    void'(alc_dpi_validate(h, 512));

    // noiseless replicas, one of them weak
    for (int k = 0; k < N_COUPLES; k++) begin
      info[k] = int'($urandom_range(3, 0));
      alc_dpi_info_set(h, k, info[k]);
    end
    expect_equal("encode", alc_dpi_encode(h), 0);
    for (int k = 0; k < N_COUPLES; k++) begin
      for (int s = 0; s < 6; s++) begin
        alc_dpi_llr_set(h, 0, k, s, alc_dpi_cw(h, k, s) != 0 ? -9 : 9);
        alc_dpi_llr_set(h, 1, k, s, alc_dpi_cw(h, k, s) != 0 ? -1 : 1);
      end
    end

    // 48 A, 48 B, 12 Y1 and 12 Y2 values of 5 bits fill 600 bits
    expect_equal("stream bytes", alc_dpi_stream_bytes(h), 80);
    expect_equal("stream byte 0 low value", alc_dpi_stream_byte(h, 1, 0) & 'h1F, alc_dpi_cw(h, 0, 0
                 ) != 0 ? 'h1F : 'h01);
    alc_dpi_derm(h);

    status = alc_dpi_decode(h);
    expect_equal("status", status, 0);
    expect_equal("record status", alc_dpi_result(h, "status"), 0);
    expect_equal("half_iters", alc_dpi_result(h, "half_iters"), 2);
    expect_equal("enc_end_err", alc_dpi_result(h, "enc_end_err"), 0);
    expect_equal("chan_errors", alc_dpi_result(h, "chan_errors"), 0);
    expect_equal("crc_checked", alc_dpi_result(h, "crc_checked"), 0);
    expect_equal("decision bytes", alc_dpi_out_bytes(h, 0), 16);
    expect_equal("code bytes", alc_dpi_out_bytes(h, 1), MOTHER_BYTES);

    ext_sum = 0;
    for (int k = 0; k < N_COUPLES; k++) begin
      expect_equal($sformatf("dec h1 k%0d", k), alc_dpi_dec(h, 1, k), info[k]);
      expect_equal($sformatf("dec h2 k%0d", k), alc_dpi_dec(h, 2, k), info[k]);
      byte_value = alc_dpi_out_byte(h, 0, k / 4);
      bit_a = (byte_value >> (2 * (k % 4))) & 1;
      bit_b = (byte_value >> (2 * (k % 4) + 1)) & 1;
      expect_equal($sformatf("image k%0d", k), bit_a * 2 + bit_b, info[k]);
      for (int s = 0; s < 6; s++) begin
        expect_equal($sformatf("code k%0d s%0d", k, s), alc_dpi_code(h, k, s), alc_dpi_cw(h, k, s));
      end
      ext_sum += (alc_dpi_ext(h, 2, k, 0) > 0) ? 1 : 0;
    end
    if (ext_sum == 0) begin
      $display("FAIL extrinsics of half-iteration 2 are never positive");
      errors++;
    end
    expect_equal("sc1", alc_dpi_result(h, "sc1"), int'(CIRC_TABLE[N_COUPLES%7][alc_dpi_result(
                 h, "s0n1")]));
    expect_equal("sc2", alc_dpi_result(h, "sc2"), int'(CIRC_TABLE[N_COUPLES%7][alc_dpi_result(
                 h, "s0n2")]));
    alc_dpi_free(h);

    if (errors != 0) begin
      $display("FAIL alc_dpi_tb: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS alc_dpi_tb");
    $finish;
  end

endmodule
