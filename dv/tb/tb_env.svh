// ============================================================================
// tb_env.svh : software ring model, profiles and job placement
// ============================================================================

class tb_env;

  virtual tb_clk_if cif;
  tb_axil_drv       axil;
  tb_axi_mem        mem;
  tb_scoreboard     sb;

  int               num_cores;
  int               max_couples;
  int               address_width;

  // ==========================================================================
  // Memory layout
  // ==========================================================================

  longint unsigned  ring_base[ALC_NUM_RINGS];
  int               ring_log2[ALC_NUM_RINGS];
  int               ring_prod[ALC_NUM_RINGS];
  longint unsigned  cring_base;
  int               cring_log2;
  int               cring_cons;
  tb_region         ring_region[ALC_NUM_RINGS];
  tb_region         cring_region;
  longint unsigned  cursor;
  int unsigned      next_tag;

  tb_profile        profiles[ALC_NUM_PROFILES];
  bit               prof_enabled[ALC_NUM_PROFILES];

  bit               consumer_run;
  semaphore         drain_lock;

  function new(virtual tb_clk_if cif, tb_axil_drv axil, tb_axi_mem mem, int num_cores,
               int max_couples, int address_width);
    this.cif           = cif;
    this.axil          = axil;
    this.mem           = mem;
    this.sb            = new(mem);
    this.num_cores     = num_cores;
    this.max_couples   = max_couples;
    this.address_width = address_width;
    this.cursor        = 64'h00_8000_0000;
    this.next_tag      = 32'h1000_0000 | $urandom_range(32'hFFFF, 0) << 8;
    foreach (prof_enabled[p]) prof_enabled[p] = 1'b0;
    this.drain_lock = new(1);
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge cif.clk_i);
  endtask

  function longint unsigned alloc(int bytes);
    longint unsigned addr;
    addr   = cursor + 16 * $urandom_range(7, 0);
    cursor = addr + ((bytes + 15) / 16) * 16 + 64;
    return addr;
  endfunction

  // ==========================================================================
  // Reset and ring set-up
  // ==========================================================================

  task reset(int cycles = 8);
    cif.rst_n <= 1'b0;
    wait_cycles(cycles);
    cif.rst_n <= 1'b1;
    sb.abandon_all();
    foreach (prof_enabled[p]) prof_enabled[p] = 1'b0;
    wait_cycles(4);
  endtask

  task check_identity();
    logic [31:0] config_word;
    axil.read_check(ALC_REG_ID, ALC_ID_VALUE);
    axil.read(ALC_REG_CONFIG, config_word);
    if (config_word[7:0] != 8'(num_cores) || config_word[19:8] != 12'(max_couples) ||
        config_word[27:20] != 8'(address_width)) begin
      tb_error($sformatf("CONFIG reads %h for %0d cores, %0d couples, %0d address bits",
                         config_word, num_cores, max_couples, address_width));
    end
    axil.read(16'h0FF0, config_word, 2);
  endtask

  task setup_rings(int ring_entries_log2 = 4, int cring_entries_log2 = 6);
    for (int r = 0; r < ALC_NUM_RINGS; r++) begin
      logic [15:0] block;
      block        = ALC_REG_RING_BASE + 16'(r) * ALC_REG_RING_STRIDE;
      ring_log2[r] = ring_entries_log2;
      ring_prod[r] = 0;
      ring_base[r] = alloc(64 * (1 << ring_log2[r]) + 64);
      ring_base[r] = (ring_base[r] + 63) & ~64'd63;
      if (ring_region[r] != null) mem.remove_region(ring_region[r]);
      ring_region[r] = new($sformatf("ring %0d", r), ring_base[r], 64 * (1 << ring_log2[r]), 1'b1,
                           1'b0);
      mem.add_region(ring_region[r]);
      axil.write(block + ALC_RING_BASE_LO, ring_base[r][31:0]);
      axil.write(block + ALC_RING_BASE_HI, 32'(ring_base[r][47:32]));
      axil.write(block + ALC_RING_SIZE, 32'(ring_log2[r]));
      axil.write(block + ALC_RING_CTRL, 32'd1);
    end
    cring_log2 = cring_entries_log2;
    cring_cons = 0;
    cring_base = alloc(16 * (1 << cring_log2));
    if (cring_region != null) mem.remove_region(cring_region);
    cring_region = new("completion ring", cring_base, 16 * (1 << cring_log2), 1'b0, 1'b1);
    mem.add_region(cring_region);
    axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_LO, cring_base[31:0]);
    axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_HI, 32'(cring_base[47:32]));
    axil.write(ALC_REG_CRING_BASE + ALC_RING_SIZE, 32'(cring_log2));
    axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'd1);
    axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
  endtask

  // ==========================================================================
  // Profiles
  // ==========================================================================

  task disable_profile(int p);
    logic [15:0] block;
    logic [31:0] status;
    int          polls;
    block = ALC_REG_PROFILE_BASE + 16'(p) * ALC_REG_PROFILE_STRIDE;
    axil.write(block + ALC_PROF_CTRL, 32'd0);
    prof_enabled[p] = 1'b0;
    polls           = 0;
    do begin
      axil.read(block + ALC_PROF_STATUS, status);
      if (status[1]) wait_cycles(32);
      polls++;
    end while (status[1] && polls < 2000);
    if (status[1]) tb_error($sformatf("profile %0d stays locked, status %h", p, status));
  endtask

  task program_profile(int p, tb_profile prof, bit enable = 1'b1);
    logic [15:0] block;
    logic [15:0] offsets[$];
    logic [31:0] values[$];
    logic [31:0] readback;
    block = ALC_REG_PROFILE_BASE + 16'(p) * ALC_REG_PROFILE_STRIDE;
    disable_profile(p);
    prof.table_words(offsets, values);
    foreach (offsets[i]) axil.write(block + offsets[i], values[i]);

    // spot check of the table read path
    axil.read(block + offsets[0], readback);
    if (readback != values[0]) begin
      tb_error($sformatf("profile %0d CODE reads %h, wrote %h", p, readback, values[0]));
    end

    profiles[p] = prof;
    if (enable) begin
      axil.write(block + ALC_PROF_CTRL, 32'd1);
      prof_enabled[p] = 1'b1;
      axil.read_check(block + ALC_PROF_STATUS, 32'h3, 32'h3);
      axil.write(block + ALC_PROF_CODE, values[0], 2);
    end
  endtask

  // ==========================================================================
  // Jobs
  // ==========================================================================

  function tb_job new_job(int p, int n);
    tb_job job;
    job            = new();
    job.prof       = profiles[p];
    job.profile    = p;
    job.n_couples  = n;
    job.tag        = next_tag++;
    job.profile_enabled = prof_enabled[p];
    return job;
  endfunction

  function void randomize_job(tb_job job);
    int amplitude;
    job.mask       = $urandom_range(ALC_NUM_MASKS - 1, 0);
    job.iterations = ($urandom_range(3, 0) == 0) ? $urandom_range(ALC_MAX_ITER, 1)
                                                 : $urandom_range(4, 1);
    job.es_mode    = $urandom_range(3, 0);
    if (job.prof.crc_len == 0 && job.es_mode >= ALC_ES_CRC) job.es_mode = ALC_ES_STABLE;
    job.llr_width  = $urandom_range(8, 4);
    amplitude      = (1 << (job.llr_width - 1)) - 1;
    job.lsb_scale  = (8 * 31) / amplitude + $urandom_range(4, 0) - 2;
    if (job.lsb_scale < 1) job.lsb_scale = 1;
    if (job.lsb_scale > 63) job.lsb_scale = 63;
    job.replicas   = ($urandom_range(3, 0) == 0) ? $urandom_range(ALC_MAX_REPLICAS, 2) : 1;
    job.reenc_mode = $urandom_range(2, 0);
    case ($urandom_range(9, 0))
      0: job.stim = TB_STIM_RANDOM;
      1: job.stim = TB_STIM_NOISELESS;
      2: job.stim = TB_STIM_OPPOSED;
      default: job.stim = TB_STIM_NOISY;
    endcase
    job.noise = $urandom_range(64, 16);
  endfunction

  // Places the job's buffers, runs the model and writes the LLR streams.
  function void prepare(tb_job job, bit keep_addresses = 1'b0);
    int stream_guess;
    stream_guess = (6 * job.n_couples * 8 + 127) / 128 * 16;
    if (!keep_addresses) begin
      foreach (job.llr_addr[r]) job.llr_addr[r] = (r < job.replicas) ? alloc(stream_guess) : 0;
      job.dec_addr  = alloc((2 * job.n_couples + 127) / 128 * 16) + job.dec_offset;
      job.llr_addr[0] += job.llr_offset;
      job.code_addr = (job.reenc_mode != ALC_REENC_OFF) ? alloc(stream_guess) : 0;
    end
    job.build(max_couples, address_width);

    for (int r = 0; r < job.replicas && r < ALC_MAX_REPLICAS; r++) begin
      int beats;
      beats = job.accepted() ? (job.stream_bytes + 15) / 16 : 1;
      job.llr_region[r] = new($sformatf("tag %0h replica %0d", job.tag, r), job.llr_addr[r],
                              16 * beats, 1'b1, 1'b0);
      job.llr_region[r].forbidden = !job.accepted();
      mem.add_region(job.llr_region[r]);
      if (job.accepted()) begin
        for (int i = 0; i < job.stream_bytes; i++) begin
          mem.poke(job.llr_addr[r] + i, byte'(alc_dpi_stream_byte(job.h, r, i)));
        end
      end
    end
    if (job.accepted()) begin
      job.dec_region = new($sformatf("tag %0h decisions", job.tag), job.dec_addr, job.dec_bytes,
                           1'b0, 1'b1);
      mem.add_region(job.dec_region);
      if (job.reenc_mode != ALC_REENC_OFF) begin
        job.code_region = new($sformatf("tag %0h code", job.tag), job.code_addr, job.code_bytes,
                              1'b0, 1'b1);
        mem.add_region(job.code_region);
      end
    end
  endfunction

  function int ring_count(int r, int cons);
    return (ring_prod[r] - cons) & ((1 << ring_log2[r]) - 1);
  endfunction

  // Writes the descriptor into the ring, and the doorbell unless held back.
  task submit(tb_job job, int r, bit doorbell = 1'b1);
    logic [15:0] block;
    logic [31:0] cons;
    logic [31:0] words[16];
    block = ALC_REG_RING_BASE + 16'(r) * ALC_REG_RING_STRIDE;
    axil.read(block + ALC_RING_CONS, cons);
    while (ring_count(r, int'(cons[15:0])) >= (1 << ring_log2[r]) - 1) begin
      ring_doorbell(r);
      wait_cycles(64);
      axil.read(block + ALC_RING_CONS, cons);
    end
    job.set_place(r, ring_prod[r]);
    job.descriptor(words);
    foreach (words[i]) mem.poke32(ring_base[r] + 64 * ring_prod[r] + 4 * i, words[i]);
    job.submit_cycle = cif.cycle;
    if (verbose) tb_info($sformatf("submit ring %0d slot %0d status %02h %s", r, ring_prod[r],
                                   job.exp_status, job.describe()));
    sb.add(job);
    ring_prod[r] = (ring_prod[r] + 1) & ((1 << ring_log2[r]) - 1);
    if (doorbell) axil.write(block + ALC_RING_PROD, 32'(ring_prod[r]));
  endtask

  task ring_doorbell(int r);
    logic [15:0] block;
    block = ALC_REG_RING_BASE + 16'(r) * ALC_REG_RING_STRIDE;
    axil.write(block + ALC_RING_PROD, 32'(ring_prod[r]));
  endtask

  // ==========================================================================
  // Completion ring consumer
  // ==========================================================================

  task drain_records();
    logic [31:0] prod;
    logic [31:0] status;
    drain_lock.get();
    axil.read(ALC_REG_IRQ_STATUS, status);
    if (status != 0) axil.write(ALC_REG_IRQ_STATUS, status);
    axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    if (prod[15:0] >= (1 << cring_log2)) begin
      tb_error($sformatf("completion PROD reads %h with %0d entries", prod, 1 << cring_log2));
    end else if (prod[15:0] != cring_cons) begin
      check_records(prod[15:0]);
      axil.write(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'(cring_cons));
    end
    drain_lock.put();
  endtask

  // Checks the records from the software index up to prod, without
  // writing CONS.
  function void check_records(int prod);
    logic [31:0] words[4];
    while (cring_cons != prod) begin
      for (int i = 0; i < 4; i++) words[i] = mem.peek32(cring_base + 16 * cring_cons + 4 * i);
      sb.check_record(words);
      cring_cons = (cring_cons + 1) & ((1 << cring_log2) - 1);
    end
  endfunction

  task consumer();
    int waited;
    tb_seed_process("consumer");
    consumer_run = 1'b1;
    while (consumer_run) begin
      waited = 0;
      while (!cif.irq && waited < 256 && consumer_run) begin
        @(posedge cif.clk_i);
        waited++;
      end
      if (consumer_run && cif.rst_n) drain_records();
    end
  endtask

  task wait_idle(int max_cycles = 2_000_000);
    longint start;
    start = cif.cycle;
    while (sb.pending() > 0 && cif.cycle - start < max_cycles) wait_cycles(128);
    drain_records();
    if (sb.pending() > 0) begin
      tb_error($sformatf("%0d jobs without a record after %0d cycles", sb.pending(), max_cycles));
      foreach (sb.jobs[tag]) tb_info($sformatf("  waiting: %s", sb.jobs[tag].describe()));
    end
  endtask

endclass
