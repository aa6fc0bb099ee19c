// ============================================================================
// tb_tests_cov.svh : top-level tests added for cover points
// ============================================================================

class tb_tests_cov extends tb_tests;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Early stop by stability
  // ==========================================================================

  // Noiseless jobs stop at half-iteration 2, the first chance of the
  // stability rule. The noisy jobs sweep the noise so that some of them
  // settle only at their last half-iteration and some never do.
  task test_early_stop();
    tb_profile prof;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);

    for (int j = 0; j < 48; j++) begin
      tb_job job;
      job            = env.new_job(0, 48);
      job.mask       = 0;
      job.iterations = 2 + j % 3;
      job.es_mode    = ALC_ES_STABLE;
      job.llr_width  = 6;
      job.lsb_scale  = 8;
      job.replicas   = 1;
      job.reenc_mode = ALC_REENC_OFF;
      job.stim       = (j % 8 == 0) ? TB_STIM_NOISELESS : TB_STIM_NOISY;
      job.noise      = 16 + (j * 7) % 80;
      env.prepare(job);
      env.submit(job, j % ALC_NUM_RINGS);
    end
    env.wait_idle();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "early_stop": begin
        start();
        test_early_stop();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
