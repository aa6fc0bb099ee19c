// ============================================================================
// tb_ctrl_tests.svh : test bodies of the csr and jobq testbench
// ============================================================================

  // ==========================================================================
  // Registers
  // ==========================================================================

  task automatic test_regs();
    logic [31:0] data;
    logic [1:0]  resp;
    logic [15:0] unmapped [] = '{16'h0034, 16'h00FC, 16'h011C, 16'h019C, 16'h01A0, 16'h0200,
                                 16'h102C, 16'h1034, 16'h105C, 16'h1070, 16'h109C, 16'h113C,
                                 16'h1140, 16'h11FC, 16'h2000, 16'hF000};
    logic [15:0] read_only [] = '{ALC_REG_ID, ALC_REG_CONFIG, ALC_REG_STATUS, ALC_REG_ERR_INFO,
                                  ALC_REG_ERR_TAG, ALC_REG_CWERR_TAG, ALC_REG_CORE_BUSY,
                                  16'h0110, 16'h0118, 16'h018C, 16'h1004, 16'h0198};
    bit aw_done;
    bit w_done;

    // finish the write that waited through reset
    aw_done = 0;
    w_done  = 0;
    while (!(aw_done && w_done)) begin
      bit aw_fire;
      bit w_fire;
      aw_fire = axil.awvalid && axil.awready;
      w_fire  = axil.wvalid && axil.wready;
      @(negedge clk);
      if (aw_fire) begin
        axil.awvalid = 0;
        aw_done = 1;
      end
      if (w_fire) begin
        axil.wvalid = 0;
        w_done = 1;
      end
    end
    axil.bready = 1;
    while (!axil.bvalid) @(negedge clk);
    check(axil.bresp == 2'b00, "early write refused");
    @(negedge clk);
    axil.bready = 0;
    expect_reg(ALC_REG_WDOG_LIMIT, 32'h0BAD_F00D);
    check(wdog_limit == 32'h0BAD_F00D, "watchdog limit output");
    wr(ALC_REG_WDOG_LIMIT, 0);

    // reset values
    expect_reg(ALC_REG_ID, 32'h414C_4331);
    expect_reg(ALC_REG_CONFIG, (ADDR_WIDTH << 20) | (MAX_COUPLES << 8) | NUM_CORES);
    // a completion ring of SIZE 0 has no free entry, so FULL reads 1
    foreach (read_only[index]) begin
      if (index >= 2) begin
        expect_reg(read_only[index], (read_only[index] == 16'h0198) ? 1 : 0);
      end
    end
    for (int unsigned offset = 16'h08; offset <= 16'h30; offset += 4) begin
      expect_reg(16'(offset), 0);
    end
    for (int ring = 0; ring < 4; ring++) begin
      for (int unsigned offset = 0; offset <= 16'h18; offset += 4) begin
        expect_reg(ring_reg(ring, 16'(offset)), 0);
      end
    end
    for (int unsigned offset = 0; offset <= 16'h14; offset += 4) begin
      expect_reg(cring_reg(16'(offset)), 0);
    end
    for (int profile = 0; profile < 8; profile++) begin
      expect_reg(prof_reg(profile, ALC_PROF_CTRL), 0);
      expect_reg(prof_reg(profile, ALC_PROF_STATUS), 0);
    end

    // read and write with byte strobes
    wr(ALC_REG_WDOG_LIMIT, 32'hA5A5_1234);
    reg_write(ALC_REG_WDOG_LIMIT, 32'hFFFF_FFFF, resp, 4'b0100);
    check(resp == 0, "strobed write refused");
    expect_reg(ALC_REG_WDOG_LIMIT, 32'hA5FF_1234);
    reg_write(ALC_REG_WDOG_LIMIT, 32'h0000_0000, resp, 4'b1001);
    expect_reg(ALC_REG_WDOG_LIMIT, 32'h00FF_1200);
    wr(ALC_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(ALC_REG_IRQ_ENABLE, 32'hFF);
    wr(ALC_REG_CTRL, 32'hFFFF_FFFF);
    expect_reg(ALC_REG_CTRL, 1);
    check(dispatch_hold, "dispatch hold output");
    wr(ALC_REG_CTRL, 0);
    wr(ring_reg(2, ALC_RING_BASE_LO), 32'h1234_5678);
    expect_reg(ring_reg(2, ALC_RING_BASE_LO), 32'h1234_5640);
    wr(ring_reg(2, ALC_RING_BASE_HI), 32'hFFFF_FFFF);
    expect_reg(ring_reg(2, ALC_RING_BASE_HI), 32'h0000_FFFF);
    wr(ring_reg(2, ALC_RING_SIZE), 32'h1F);
    expect_reg(ring_reg(2, ALC_RING_SIZE), 32'hF);
    wr(ring_reg(2, ALC_RING_PROD), 32'h1_2345);
    expect_reg(ring_reg(2, ALC_RING_PROD), 32'h2345);
    wr(cring_reg(ALC_RING_BASE_LO), 32'h1234_567F);
    expect_reg(cring_reg(ALC_RING_BASE_LO), 32'h1234_5670);

    // rings refuse a new base or size while enabled
    wr(ring_reg(2, ALC_RING_SIZE), 32'h3);
    expect_reg(ring_reg(2, ALC_RING_PROD), 0);
    expect_reg(ring_reg(2, ALC_RING_CONS), 0);
    wr(ring_reg(2, ALC_RING_CTRL), 1);
    expect_reg(ring_reg(2, ALC_RING_CTRL), 1);
    expect_reg(ring_reg(2, ALC_RING_STATUS), 1);
    reg_write(ring_reg(2, ALC_RING_BASE_LO), 32'h0, resp);
    check(resp == 2'b10, "ring base written while enabled");
    reg_write(ring_reg(2, ALC_RING_SIZE), 32'h4, resp);
    check(resp == 2'b10, "ring size written while enabled");
    expect_reg(ring_reg(2, ALC_RING_BASE_LO), 32'h1234_5640);
    expect_reg(ring_reg(2, ALC_RING_SIZE), 32'h3);
    wr(ring_reg(2, ALC_RING_PROD), 32'h0);
    wr(ring_reg(2, ALC_RING_CTRL), 0);
    wr(ring_reg(2, ALC_RING_SIZE), 32'h4);
    expect_reg(ring_reg(2, ALC_RING_SIZE), 32'h4);
    expect_reg(ring_reg(2, ALC_RING_STATUS), 0);
    wr(cring_reg(ALC_RING_CTRL), 1);
    reg_write(cring_reg(ALC_RING_SIZE), 32'h3, resp);
    check(resp == 2'b10, "completion ring size written while enabled");
    wr(cring_reg(ALC_RING_CTRL), 0);

    // unmapped offsets and read-only registers
    foreach (unmapped[index]) begin
      reg_read(unmapped[index], data, resp);
      check(resp == 2'b10, $sformatf("read of 0x%04x not refused", unmapped[index]));
      reg_write(unmapped[index], 32'hFFFF_FFFF, resp);
      check(resp == 2'b10, $sformatf("write of 0x%04x not refused", unmapped[index]));
    end
    foreach (read_only[index]) begin
      reg_write(read_only[index], 32'hFFFF_FFFF, resp);
      check(resp == 2'b10, $sformatf("write of read-only 0x%04x not refused", read_only[index]));
    end
    expect_reg(ALC_REG_ID, 32'h414C_4331);
    expect_reg(ALC_REG_CORE_BUSY, 0);

    // enable and disable of every profile, read back
    for (int profile = 0; profile < 8; profile++) begin
      wr(prof_reg(profile, ALC_PROF_CTRL), 32'hFFFF_FFFF);
      for (int other = 0; other < 8; other++) begin
        expect_reg(prof_reg(other, ALC_PROF_CTRL), (other == profile) ? 1 : 0);
        expect_reg(prof_reg(other, ALC_PROF_STATUS), (other == profile) ? 3 : 0);
      end
      check(prof_enabled == 8'(1 << profile), "profile enable output");
      wr(prof_reg(profile, ALC_PROF_CTRL), 32'hFFFF_FFFE);
      expect_reg(prof_reg(profile, ALC_PROF_CTRL), 0);
      expect_reg(prof_reg(profile, ALC_PROF_STATUS), 0);
    end
    for (int profile = 0; profile < 8; profile++) begin
      wr(prof_reg(profile, ALC_PROF_CTRL), 1);
    end
    for (int profile = 0; profile < 8; profile++) begin
      expect_reg(prof_reg(profile, ALC_PROF_CTRL), 1);
      expect_reg(prof_reg(profile, ALC_PROF_STATUS), 3);
    end
    for (int profile = 0; profile < 8; profile++) begin
      wr(prof_reg(profile, ALC_PROF_CTRL), 0);
      expect_reg(prof_reg(profile, ALC_PROF_CTRL), 0);
      expect_reg(prof_reg(profile, ALC_PROF_STATUS), 0);
    end

    // profile tables lock while enabled
    wr(prof_reg(3, ALC_PROF_CODE), 32'h1234_5678);
    expect_reg(prof_reg(3, ALC_PROF_CODE), 32'h1234_5678);
    reg_write(prof_reg(3, ALC_PROF_CODE), 32'hFFFF_FFFF, resp, 4'b0010);
    check(resp == 0, "strobed table write refused");
    expect_reg(prof_reg(3, ALC_PROF_CODE), 32'h1234_FF78);
    wr(prof_reg(3, 16'h0138), 32'hCAFE_0001);
    wr(prof_reg(3, ALC_PROF_CTRL), 1);
    expect_reg(prof_reg(3, ALC_PROF_CTRL), 32'h1);
    expect_reg(prof_reg(3, ALC_PROF_STATUS), 32'h3);
    check(prof_enabled == 8'b0000_1000, "profile enable output");
    reg_write(prof_reg(3, ALC_PROF_CODE), 32'h0, resp);
    check(resp == 2'b10, "locked table write not refused");
    reg_write(prof_reg(3, 16'h0138), 32'h0, resp);
    check(resp == 2'b10, "locked mask write not refused");
    expect_reg(prof_reg(3, ALC_PROF_CODE), 32'h1234_FF78);
    expect_reg(prof_reg(3, 16'h0138), 32'hCAFE_0001);
    expect_reg(prof_reg(4, ALC_PROF_STATUS), 0);
    wr(prof_reg(4, ALC_PROF_CODE), 32'h7);
    wr(prof_reg(3, ALC_PROF_CTRL), 0);
    expect_reg(prof_reg(3, ALC_PROF_STATUS), 0);

    // a take in the cycle of the disable leaves the profile referenced
    wr(prof_reg(3, ALC_PROF_CTRL), 1);
    fork
      wr(prof_reg(3, ALC_PROF_CTRL), 0);
      begin
        while (!(u_csr.wr_commit && u_csr.wr_decode.prof_word == 0 &&
                 u_csr.wr_decode.area == 2'd3)) @(negedge clk);
        force prof_take = 1'b1;
        force prof_take_idx = 3'd3;
        @(negedge clk);
        release prof_take;
        release prof_take_idx;
      end
    join
    expect_reg(prof_reg(3, ALC_PROF_STATUS), 32'h0000_0102);
    expect_reg(prof_reg(3, ALC_PROF_CTRL), 32'h0);
    check(prof_enabled == 8'b0, "profile still enabled after the disable");
    reg_write(prof_reg(3, ALC_PROF_CODE), 32'h0, resp);
    check(resp == 2'b10, "table write of a referenced profile not refused");
    @(negedge clk);
    force prof_drop = 1'b1;
    force prof_drop_idx = 3'd3;
    @(negedge clk);
    release prof_drop;
    release prof_drop_idx;
    expect_reg(prof_reg(3, ALC_PROF_STATUS), 0);
    wr(prof_reg(3, ALC_PROF_CODE), 32'h0000_0007);
    expect_reg(prof_reg(3, ALC_PROF_CODE), 32'h0000_0007);
    expect_reg(prof_reg(4, ALC_PROF_CODE), 32'h0000_0007);

    // events: error records, first error capture and the interrupt
    setup_cring(4);
    setup_ring(0, 3);
    wr(ALC_REG_IRQ_ENABLE, 0);
    begin
      alc_desc_t desc;
      desc = base_desc(47, 0);
      submit(0, desc);
      desc = base_desc(49, 0);
      submit(0, desc);
    end
    collect(2);
    expect_reg(ALC_REG_IRQ_STATUS, 32'h3);
    check(!irq, "interrupt raised while disabled");
    wr(ALC_REG_IRQ_ENABLE, 32'h2);
    wait_cycles(2);
    check(irq, "interrupt not raised for an enabled status bit");
    expect_reg(ALC_REG_ERR_STATUS, 32'h0000_1003);
    expect_reg(ALC_REG_ERR_INFO, 32'h0000_0000);
    expect_reg(ALC_REG_ERR_TAG, tag_counter - 2);
    wr(ALC_REG_IRQ_STATUS, 32'h1);
    expect_reg(ALC_REG_IRQ_STATUS, 32'h2);
    wr(ALC_REG_IRQ_STATUS, 32'h2);
    expect_reg(ALC_REG_IRQ_STATUS, 32'h0);
    wait_cycles(2);
    check(!irq, "interrupt still raised after W1C");
    wr(ALC_REG_ERR_STATUS, 32'h1);
    expect_reg(ALC_REG_ERR_STATUS, 32'h0000_1000);
    begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(0, desc);
    end
    collect(3);
    expect_reg(ALC_REG_ERR_STATUS, 32'h0000_1101);
    expect_reg(ALC_REG_ERR_INFO, 32'h0000_0002);
    expect_reg(ring_reg(0, ALC_RING_CONS), 3);
    expect_reg(cring_reg(ALC_RING_PROD), 3);
    expect_reg(ALC_REG_STATUS, 32'h1);
    check_all_done();
  endtask

  // ==========================================================================
  // Ring 0 end to end, with ring 2 beside it
  // ==========================================================================

  task automatic test_ring0();
    int unsigned sizes [] = '{48, 52, 96, 53, 752, 752, 100, 1000, 2048, 49};
    int unsigned total;
    load_standard_profiles();
    setup_cring(4);
    setup_ring(0, 3);
    setup_ring(2, 2);
    core_delay = 150;
    total = 0;
    for (int index = 0; index < 40; index++) begin
      alc_desc_t   desc;
      int unsigned n;
      int unsigned ring;
      n    = sizes[$urandom_range(sizes.size() - 1)];
      ring = (index % 5 == 4) ? 2 : 0;
      desc = base_desc(n, (n >= 752) ? 1 : 0);
      wait_ring_room(ring);
      submit(ring, desc);
      total++;
      if (index % 3 == 0) begin
        drain_records();
      end
    end
    collect(total);
    check_all_done();
    check(u_mem.max_reads_seen >= 2,
          $sformatf("at most %0d descriptor reads were outstanding", u_mem.max_reads_seen));
    expect_reg(ring_reg(0, ALC_RING_CONS), sw_prod[0]);
    expect_reg(ring_reg(2, ALC_RING_CONS), sw_prod[2]);
    expect_reg(cring_reg(ALC_RING_PROD), sw_cons);
  endtask

  // ==========================================================================
  // Every rejection cause
  // ==========================================================================

  task automatic test_reject();
    alc_desc_t desc;
    int        hand [$];
    int unsigned first_tag;
    load_standard_profiles();
    // 2 stays disabled, 3 to 7 each break one profile rule
    profiles[3].mask_period[1] = 0;
    profiles[3].mask_period[2] = 33;
    profiles[4].crc_len = 0;
    profiles[5].crc_len = 33;
    profiles[6].period = 0;
    profiles[7].prologue = 65;
    profiles[3].mask_period[3] = 32;
    for (int p = 2; p < 8; p++) begin
      load_profile(p, profiles[p]);
      if (p != 2) begin
        wr(prof_reg(p, ALC_PROF_CTRL), 1);
        prof_on[p] = 1;
      end
    end
    setup_cring(6);
    setup_ring(0, 6);
    core_delay = 20;
    first_tag = tag_counter;

    // Words 80 and 88 would hold the periods of masks 6 and 7. They are not
    // reachable over the bus and the RAM has no reset, so valid periods are
    // planted there to make a missing mask index check visible.
    for (int p = 0; p < 2; p++) begin
      u_csr.u_prof.u_prof_ram.g_flops.mem_q[128*p+80] = 32'd5;
      u_csr.u_prof.u_prof_ram.g_flops.mem_q[128*p+88] = 32'd7;
    end

    // each case with the cause worked out by hand
    desc = base_desc(47, 0);                                  submit(0, desc, 0); hand.push_back('h10);
    desc = base_desc(2049, 1);                                submit(0, desc, 0); hand.push_back('h10);
    desc = base_desc(48, 2);                                  submit(0, desc, 0); hand.push_back('h11);
    desc = base_desc(48, 0); desc.mask = 6;                   submit(0, desc, 0); hand.push_back('h12);
    desc = base_desc(48, 0); desc.mask = 7;                   submit(0, desc, 0); hand.push_back('h12);
    desc = base_desc(752, 1); desc.mask = 6;                  submit(0, desc, 0); hand.push_back('h12);
    desc = base_desc(752, 1); desc.mask = 7;                  submit(0, desc, 0); hand.push_back('h12);
    desc = base_desc(48, 0); desc.mask = 5;                   submit(0, desc, 0); hand.push_back('h00);
    desc = base_desc(48, 3); desc.mask = 3;                   submit(0, desc, 0); hand.push_back('h00);
    desc = base_desc(48, 3); desc.mask = 1;                   submit(0, desc, 0); hand.push_back('h12);
    desc = base_desc(48, 3); desc.mask = 2;                   submit(0, desc, 0); hand.push_back('h12);
    desc = base_desc(48, 3); desc.mask = 0;                   submit(0, desc, 0); hand.push_back('h00);
    desc = base_desc(48, 0); desc.iterations = 0;             submit(0, desc, 0); hand.push_back('h13);
    desc = base_desc(48, 0); desc.iterations = 17;            submit(0, desc, 0); hand.push_back('h13);
    desc = base_desc(48, 0); desc.iterations = 16;            submit(0, desc, 0); hand.push_back('h00);
    desc = base_desc(48, 0); desc.replicas = 0;               submit(0, desc, 0); hand.push_back('h14);
    desc = base_desc(48, 0); desc.replicas = 5;               submit(0, desc, 0); hand.push_back('h14);
    desc = base_desc(48, 0); desc.llr_width = 3;              submit(0, desc, 0); hand.push_back('h15);
    desc = base_desc(48, 0); desc.llr_width = 9;              submit(0, desc, 0); hand.push_back('h15);
    desc = base_desc(48, 0); desc.reenc_mode = ALC_REENC_RSVD; submit(0, desc, 0); hand.push_back('h16);
    desc = base_desc(48, 4); desc.es_mode = ALC_ES_CRC;       submit(0, desc, 0); hand.push_back('h16);
    desc = base_desc(48, 4); desc.es_mode = ALC_ES_STABLE;    submit(0, desc, 0); hand.push_back('h00);
    desc = base_desc(48, 5); desc.es_mode = ALC_ES_OFF;       submit(0, desc, 0); hand.push_back('h16);
    desc = base_desc(48, 6);                                  submit(0, desc, 0); hand.push_back('h17);
    desc = base_desc(48, 7);                                  submit(0, desc, 0); hand.push_back('h17);
    desc = base_desc(750, 1);                                 submit(0, desc, 0); hand.push_back('h18);
    desc = base_desc(200, 1);                                 submit(0, desc, 0); hand.push_back('h18);
    desc = base_desc(176, 0);                                 submit(0, desc, 0); hand.push_back('h18);
    desc = base_desc(55, 0);                                  submit(0, desc, 0); hand.push_back('h18);
    desc = base_desc(53, 0);                                  submit(0, desc, 0); hand.push_back('h00);
    desc = base_desc(49, 0);                                  submit(0, desc, 0); hand.push_back('h19);
    desc = base_desc(756, 1);                                 submit(0, desc, 0); hand.push_back('h19);
    desc = base_desc(48, 0); desc.dec_addr[3] = 1'b1;         submit(0, desc, 0); hand.push_back('h1A);
    desc = base_desc(48, 0); desc.replicas = 1; desc.llr_addr[1] = 64'h8;
                                                              submit(0, desc, 0); hand.push_back('h00);
    desc = base_desc(48, 0); desc.replicas = 2; desc.llr_addr[1] = 64'h8;
                                                              submit(0, desc, 0); hand.push_back('h1A);
    desc = base_desc(48, 0); desc.reenc_mode = ALC_REENC_OFF; desc.code_addr = 64'h4;
                                                              submit(0, desc, 0); hand.push_back('h00);
    desc = base_desc(48, 0); desc.reenc_mode = ALC_REENC_MOTHER; desc.code_addr = 64'h4;
                                                              submit(0, desc, 0); hand.push_back('h1A);
    desc = base_desc(48, 0); desc.llr_addr[0] = 64'h100_0000_0000;
                                                              submit(0, desc, 0); hand.push_back('h1A);
    desc = base_desc(48, 0); desc.llr_addr[0] = 64'hFF_FFFF_FFF0;
                                                              submit(0, desc, 0); hand.push_back('h1A);

    // two causes at once, the earlier check names it
    desc = base_desc(47, 2);                                  submit(0, desc, 0); hand.push_back('h10);
    desc = base_desc(48, 2); desc.mask = 7;                   submit(0, desc, 0); hand.push_back('h11);
    desc = base_desc(48, 0); desc.mask = 6; desc.iterations = 0;
                                                              submit(0, desc, 0); hand.push_back('h12);
    desc = base_desc(48, 0); desc.mask = 7; desc.replicas = 0;
                                                              submit(0, desc, 0); hand.push_back('h12);
    desc = base_desc(2049, 0); desc.mask = 6;                 submit(0, desc, 0); hand.push_back('h10);
    desc = base_desc(48, 2); desc.mask = 6;                   submit(0, desc, 0); hand.push_back('h11);
    desc = base_desc(48, 0); desc.iterations = 0; desc.replicas = 0;
                                                              submit(0, desc, 0); hand.push_back('h13);
    desc = base_desc(48, 0); desc.replicas = 7; desc.llr_width = 0;
                                                              submit(0, desc, 0); hand.push_back('h14);
    desc = base_desc(48, 0); desc.llr_width = 15; desc.reenc_mode = ALC_REENC_RSVD;
                                                              submit(0, desc, 0); hand.push_back('h15);
    desc = base_desc(750, 5);                                 submit(0, desc, 0); hand.push_back('h16);
    desc = base_desc(750, 6);                                 submit(0, desc, 0); hand.push_back('h17);
    desc = base_desc(55, 0); desc.dec_addr = 64'h1;           submit(0, desc, 0); hand.push_back('h18);
    desc = base_desc(49, 0); desc.dec_addr = 64'h1;           submit(0, desc, 0); hand.push_back('h19);

    foreach (hand[index]) begin
      check(exp_status[first_tag+index] == hand[index],
            $sformatf("case %0d: reference gives 0x%02x, worked by hand 0x%02x", index,
                      exp_status[first_tag+index], hand[index]));
    end
    wr(ring_reg(0, ALC_RING_PROD), sw_prod[0]);
    collect(hand.size());
    check_all_done();
  endtask

  // ==========================================================================
  // Streams that end at the top of the address space
  // ==========================================================================

  // Each used stream in turn ends on the last byte below 2^ADDR_WIDTH and then
  // one beat higher, at every mask, N = 48 and 752 and every LLR width. The
  // lengths are worked out here in closed form, apart from the reference.
  task automatic test_addrend();
    longint unsigned top;
    top = 64'd1 << ADDR_WIDTH;
    load_standard_profiles();
    setup_cring(7);
    setup_ring(0, 7);
    core_delay = 20;

    for (int unsigned mask = 0; mask < 6; mask++) begin
      int          hand      [$];
      int unsigned first_tag;
      first_tag = tag_counter;
      for (int unsigned stream = 0; stream < 6; stream++) begin
        for (int unsigned big = 0; big < 2; big++) begin
          alc_desc_t       desc;
          longint unsigned values;
          longint unsigned beats;
          longint unsigned start;
          int unsigned     n;
          int unsigned     period;
          int unsigned     per_period;
          int unsigned     head;
          n      = big ? 752 : 48;
          desc   = base_desc(n, big);
          period = profiles[big].mask_period[mask];
          desc.mask      = 3'(mask);
          desc.llr_width = 4'(4 + (stream + 3 * big + mask) % 5);
          if (stream < 4) begin
            desc.replicas = 3'($urandom_range(stream + 1, 4));
          end
          if (stream == 5) begin
            desc.reenc_mode = (big != 0) ? ALC_REENC_MOTHER : ALC_REENC_PUNCTURE;
          end

          // T = (N div period) values per period plus those before N mod period
          per_period = 0;
          head       = 0;
          for (int unsigned lane = 0; lane < period; lane++) begin
            for (int s = 0; s < 6; s++) begin
              per_period += profiles[big].pattern[mask][s][lane];
              if (lane < n % period) head += profiles[big].pattern[mask][s][lane];
            end
          end
          values = longint'(n / period) * per_period + head;
          if (stream < 4) begin
            beats = (values * desc.llr_width + 127) / 128;
          end else if (stream == 4) begin
            beats = (2 * n + 127) / 128;
          end else if (desc.reenc_mode == ALC_REENC_MOTHER) begin
            beats = (6 * n + 127) / 128;
          end else begin
            beats = (values + 127) / 128;
          end
          start = top - 16 * beats;

          // last byte at 2^ADDR_WIDTH - 1, then one beat past the top
          for (int unsigned past = 0; past < 2; past++) begin
            if (stream < 4) begin
              desc.llr_addr[stream] = start + 16 * past;
            end else if (stream == 4) begin
              desc.dec_addr = start + 16 * past;
            end else begin
              desc.code_addr = start + 16 * past;
            end
            submit(0, desc, 0);
            hand.push_back(past ? 'h1A : 'h00);
          end

          // the same stream past the top is ignored when it is not used
          if (stream < 4 && stream > 0) begin
            desc.replicas = 3'(stream);
            submit(0, desc, 0);
            hand.push_back('h00);
          end else if (stream == 5) begin
            desc.reenc_mode = ALC_REENC_OFF;
            submit(0, desc, 0);
            hand.push_back('h00);
          end
        end
      end

      foreach (hand[index]) begin
        check(exp_status[first_tag+index] == hand[index],
              $sformatf("mask %0d case %0d: reference gives 0x%02x, worked by hand 0x%02x", mask,
                        index, exp_status[first_tag+index], hand[index]));
      end
      wr(ring_reg(0, ALC_RING_PROD), sw_prod[0]);
      collect(records_total + hand.size());
    end
    check_all_done();
  endtask

  // ==========================================================================
  // Profile disabled and rewritten under waiting jobs
  // ==========================================================================

  task automatic test_profswap();
    logic [31:0] status;
    logic [1:0]  resp;
    int unsigned total;
    int unsigned before_tags [$];
    int unsigned after_tags [$];
    profile_c    old_profile;
    profile_c    new_profile;
    bit          refused_seen;
    int unsigned old_late;
    int unsigned old_waiting;
    int unsigned takes_first;
    int unsigned waiting_tags [$];
    longint unsigned start;
    longint unsigned rewrite_done;

    load_standard_profiles();
    setup_cring(5);
    setup_ring(0, 5);
    core_delay = 3000;
    old_profile = profiles[0].copy();
    new_profile = profiles[0].copy();
    new_profile.crc_poly = 32'h04C1_1DB7;
    new_profile.scale[3] = 5'd15;
    new_profile.pattern[2][4] = 32'h1234_5678;
    new_profile.prologue = 7'd32;

    // eight halves fill, the rest wait in the queue
    takes_first = prof_takes[0];
    total = 0;
    for (int index = 0; index < 14; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      desc.mask = 2;
      submit(0, desc);
      before_tags.push_back(tag_counter - 1);
      total++;
    end

    // The disable waits for the reference of the job that fills the second
    // wait place, so it meets that job's table copy whatever the validation
    // latency.
    start = cycle;
    while (prof_takes[0] - takes_first < 2 * NUM_CORES + 2 && cycle - start < 20000) begin
      @(negedge clk);
    end
    check(prof_takes[0] - takes_first >= 2 * NUM_CORES + 2,
          $sformatf("%0d references taken before the disable, expected %0d",
                    prof_takes[0] - takes_first, 2 * NUM_CORES + 2));

    // disable, wait for the references to drain, rewrite, enable
    wr(prof_reg(0, ALC_PROF_CTRL), 0);
    prof_on[0] = 0;
    foreach (before_tags[index]) begin
      if (!disp_count.exists(before_tags[index])) begin
        waiting_tags.push_back(before_tags[index]);
      end
    end
    refused_seen = 0;
    do begin
      reg_write(prof_reg(0, ALC_PROF_CRC_POLY), new_profile.crc_poly, resp);
      if (resp == 2'b10) begin
        refused_seen = 1;
      end
      rd(prof_reg(0, ALC_PROF_STATUS), status);
    end while (status[1]);
    load_profile(0, new_profile);
    profiles[0] = new_profile.copy();
    wr(prof_reg(0, ALC_PROF_CTRL), 1);
    prof_on[0] = 1;
    rewrite_done = cycle;

    // waiting jobs may carry the old profile or be rejected
    foreach (before_tags[index]) begin
      int unsigned tag;
      tag = before_tags[index];
      exp_profile[tag] = old_profile;
      alt_profile[tag] = new_profile;
      exp_status[tag]  = 'h00;
      alt_status[tag]  = 'h11;
    end
    for (int index = 0; index < 4; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      desc.mask = 2;
      submit(0, desc);
      after_tags.push_back(tag_counter - 1);
      total++;
    end
    collect(total, 200000);
    check_all_done();

    old_late = 0;
    foreach (before_tags[index]) begin
      int unsigned tag;
      tag = before_tags[index];
      if (disp_seen.exists(tag) &&
          used_fields(disp_seen[tag]) ==
          expected_ctx(sent_desc[tag], sent_ring[tag], sent_slot[tag], old_profile) &&
          disp_count[tag] == 1) begin
        old_late++;
      end
    end
    foreach (after_tags[index]) begin
      int unsigned tag;
      tag = after_tags[index];
      check(disp_seen.exists(tag) &&
            used_fields(disp_seen[tag]) ==
            expected_ctx(sent_desc[tag], sent_ring[tag], sent_slot[tag], new_profile),
            $sformatf("tag 0x%0x submitted after the rewrite lacks the new profile", tag));
    end
    check(old_late > 8, $sformatf("only %0d jobs kept the old profile", old_late));
    old_waiting = 0;
    foreach (waiting_tags[index]) begin
      int unsigned tag;
      tag = waiting_tags[index];
      if (disp_seen.exists(tag) &&
          used_fields(disp_seen[tag]) ==
          expected_ctx(sent_desc[tag], sent_ring[tag], sent_slot[tag], old_profile)) begin
        old_waiting++;
      end
    end
    check(old_waiting >= 2,
          $sformatf("only %0d jobs waiting at the disable kept the old profile", old_waiting));
    check(prof_refs_at_disable[0] > 0, "the disable met no held reference");
    check(refused_seen, "no table write met the reference held at the disable");

    // disable in the middle of a stream of copies and rewrite at once
    core_delay = 10;
    old_profile = new_profile.copy();
    new_profile.crc_init = 32'h0000_1D0F;
    new_profile.scale[0] = 5'd7;
    new_profile.rows[6][5] = 3'd0;
    for (int index = 0; index < 24; index++) begin
      alc_desc_t desc;
      int unsigned tag;
      desc = base_desc(48, 0);
      desc.mask = 2;
      tag = tag_counter;
      submit(0, desc, 0);
      alt_profile[tag] = new_profile;
      alt_status[tag]  = 'h11;
      total++;
    end
    wr(ring_reg(0, ALC_RING_PROD), sw_prod[0]);
    wait_cycles(150);
    while (!prof_take) @(negedge clk);
    wr(prof_reg(0, ALC_PROF_CTRL), 0);
    prof_on[0] = 0;
    refused_seen = 0;
    for (int unsigned index = 2; index < 80; index++) begin
      if (table_word(index)) begin
        do begin
          reg_write(prof_reg(0, 16'(4 * index)), new_profile.word(index), resp);
          if (resp == 2'b10) begin
            refused_seen = 1;
          end
        end while (resp != 2'b00);
      end
    end
    profiles[0] = new_profile.copy();
    wr(prof_reg(0, ALC_PROF_CTRL), 1);
    prof_on[0] = 1;
    collect(total, 200000);
    check_all_done();
    check(refused_seen, "no table write met a held reference");
    $display("note: %0d jobs ran with the old profile, %0d of them waiting at the disable",
             old_late, old_waiting);
  endtask

  // ==========================================================================
  // Completion ring full
  // ==========================================================================

  task automatic test_cfull();
    logic [31:0] value;
    load_standard_profiles();
    setup_cring(2);
    setup_ring(0, 4);
    core_delay = 30;
    for (int index = 0; index < 10; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      desc.es_mode = ALC_ES_OFF;
      desc.mask = 0;
      submit(0, desc);
    end
    wait_cycles(3000);
    expect_reg(cring_reg(ALC_RING_PROD), 3);
    expect_reg(cring_reg(ALC_RING_STATUS), 1);
    rd(ALC_REG_CORE_BUSY, value);
    check(value != 0, "no core holds a job while records wait");
    wait_cycles(2000);
    expect_reg(cring_reg(ALC_RING_PROD), 3);
    check(u_mem.read_beat(CringArea + 3 * 16) == '0, "record written into the full slot");

    // one slot at a time
    for (int step = 0; step < 12 && records_total < 10; step++) begin
      drain_records(1);
      wait_cycles(300);
    end
    collect(10);
    check_all_done();
  endtask

  // ==========================================================================
  // Completion record write error
  // ==========================================================================

  task automatic test_cwerr();
    logic [31:0] value;
    logic [31:0] tag;
    load_standard_profiles();
    setup_cring(4);
    setup_ring(0, 4);
    wr(ALC_REG_IRQ_ENABLE, 32'h8);
    core_delay = 40;
    u_mem.wr_err_at[CringArea + 2 * 16] = 1;
    for (int index = 0; index < 6; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(0, desc);
    end
    wait_cycles(4000);
    rd(ALC_REG_CWERR_SLOT, value);
    check(value == 32'h8000_0002, $sformatf("CWERR_SLOT 0x%08x", value));
    rd(ALC_REG_CWERR_TAG, tag);
    check(exp_status.exists(tag), "CWERR_TAG holds no submitted tag");
    expect_reg(cring_reg(ALC_RING_PROD), 2);
    expect_reg(ALC_REG_STATUS, 32'h7);
    rd(ALC_REG_IRQ_STATUS, value);
    check(value[3], "CWRITE_ERR not set");
    check(irq, "interrupt not raised on a record write error");
    drain_records();
    wait_cycles(1000);
    expect_reg(cring_reg(ALC_RING_PROD), 2);

    // clearing the error retries the same record at the same slot
    wr(ALC_REG_IRQ_STATUS, 32'h8);
    wr(ALC_REG_CWERR_SLOT, 32'h8000_0000);
    expect_reg(ALC_REG_CWERR_SLOT, 32'h0000_0002);
    collect(6);
    check_all_done();
    check(record_log.size() > 2 && record_log[2].tag == tag, "retried record is not the failed one");
    expect_reg(ALC_REG_STATUS, 32'h1);
  endtask

  // ==========================================================================
  // Descriptor read error halts the ring
  // ==========================================================================

  task automatic test_descerr();
    logic [31:0] value;
    int unsigned bad_tag;
    load_standard_profiles();
    setup_cring(4);
    setup_ring(0, 4);
    core_delay = 40;
    u_mem.rd_err_at[RingArea + 3 * 64 + 16] = 1;
    for (int index = 0; index < 6; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      if (index == 3) begin
        bad_tag = tag_counter;
        exp_status[tag_counter] = 'h20;
      end
      submit(0, desc, 0);
    end
    exp_status[bad_tag] = 'h20;
    wr(ring_reg(0, ALC_RING_PROD), sw_prod[0]);
    wait_cycles(3000);
    drain_records();
    check(records_total == 4, $sformatf("%0d records before the halt", records_total));
    expect_reg(ring_reg(0, ALC_RING_CONS), 4);
    rd(ring_reg(0, ALC_RING_STATUS), value);
    check(value[1:0] == 2'b10, $sformatf("ring status 0x%0x after a read error", value));
    rd(ALC_REG_IRQ_STATUS, value);
    check(value[2], "RING_HALT not set");

    // disabling clears the halt, enabling resumes at CONS
    wr(ring_reg(0, ALC_RING_CTRL), 0);
    wait_cycles(20);
    rd(ring_reg(0, ALC_RING_STATUS), value);
    check(value[1] == 1'b0, "HALTED survives disabling the ring");
    wr(ring_reg(0, ALC_RING_CTRL), 1);
    collect(6);
    check_all_done();
  endtask

  // ==========================================================================
  // Ring abort
  // ==========================================================================

  task automatic test_abort();
    logic [31:0] value;
    logic [31:0] cons;
    longint unsigned start;
    load_standard_profiles();
    setup_cring(5);
    setup_ring(1, 5);
    core_delay = 2000;
    for (int index = 0; index < 16; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(1, desc);
      alt_status[tag_counter - 1] = 'h24;
      exp_status[tag_counter - 1] = 'h00;
    end
    wait_cycles(600);
    wr(ALC_REG_IRQ_ENABLE, 32'hF0);
    wr(ring_reg(1, ALC_RING_CTRL), 32'h3);
    do begin
      rd(ALC_REG_IRQ_STATUS, value);
    end while (!value[5]);
    expect_reg(ring_reg(1, ALC_RING_CTRL), 0);
    rd(ring_reg(1, ALC_RING_CONS), cons);
    wait_cycles(500);
    drain_records();
    check(records_total == cons, $sformatf("%0d records for %0d passed descriptors",
                                           records_total, cons));
    foreach (record_log[index]) begin
      check(record_log[index].status == ALC_ST_ABORTED,
            $sformatf("record %0d has status 0x%02x after the abort", index,
                      record_log[index].status));
    end
    wait_cycles(3000);
    drain_records();
    check(records_total == cons, "records after the abort completed");
  endtask

  // ==========================================================================
  // Ring priority
  // ==========================================================================

  task automatic test_prio();
    // Validation of one descriptor takes about 50 cycles here. Each step of
    // the stalled phase waits ten times that before it checks the dispatches.
    localparam int unsigned SettleCycles = 500;
    int unsigned first_low;
    int unsigned last_low;
    int unsigned high_before;
    int unsigned phase_first;
    int unsigned direct_first;
    int unsigned waiting_tag;
    logic [31:0] cons;
    longint unsigned start;
    load_standard_profiles();
    setup_cring(6);
    setup_ring(0, 5);
    setup_ring(3, 5);
    core_delay = 20;

    // ring 3 fills the queue while dispatch is held
    wr(ALC_REG_CTRL, 1);
    for (int index = 0; index < 12; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(3, desc);
    end
    wait_cycles(500);
    for (int index = 0; index < 12; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(0, desc);
    end
    wait_cycles(200);
    check(disp_ring_log.size() == 0, "dispatch while held");
    wr(ALC_REG_CTRL, 0);
    collect(24);
    check_all_done();

    // ring 0 overtakes everything ring 3 had not yet fetched
    first_low   = disp_ring_log.size();
    last_low    = 0;
    high_before = 0;
    foreach (disp_ring_log[index]) begin
      if (disp_ring_log[index] == 0) begin
        if (first_low == disp_ring_log.size()) first_low = index;
        last_low = index;
      end else if (first_low == disp_ring_log.size()) begin
        high_before++;
      end
    end
    check(last_low - first_low == 11, "ring 3 jobs between ring 0 jobs");
    check(high_before <= 2, $sformatf("%0d ring 3 jobs ahead of ring 0", high_before));
    check(prio_checked == 24, $sformatf("priority rule checked on %0d of 24 jobs",
                                        prio_checked));

    // ring 0 arrives while ring 3 fills every half and both wait places
    core_delay   = 100;
    core_stall   = '1;
    phase_first  = disp_ring_log.size();
    for (int index = 0; index < 20; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(3, desc);
    end
    wait_dispatches(phase_first + 2 * NUM_CORES);
    wait_cycles(SettleCycles);
    check(disp_ring_log.size() == phase_first + 2 * NUM_CORES,
          $sformatf("%0d dispatches with no free half", disp_ring_log.size() - phase_first));
    for (int index = 0; index < 6; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(0, desc);
    end
    start = cycle;
    do begin
      rd(ring_reg(0, ALC_RING_CONS), cons);
    end while (cons == 0 && cycle - start < 5000);
    check(cons != 0, "ring 0 fetched nothing");
    wait_cycles(SettleCycles);
    check(disp_ring_log.size() == phase_first + 2 * NUM_CORES,
          $sformatf("%0d dispatches with no free half", disp_ring_log.size() - phase_first));
    direct_first = direct_count;

    // Both wait places hold ring 3 jobs validated before ring 0 was fetched, so
    // the first free half takes ring 3. Each later half takes the ring 0 job
    // validated beside the waiting ring 3 job, and that job goes last.
    for (int step = 0; step < 8; step++) begin
      int unsigned want_ring;
      int unsigned index;
      want_ring = (step == 0 || step == 7) ? 3 : 0;
      index     = phase_first + 2 * NUM_CORES + step;
      release_record(step % NUM_CORES);
      wait_cycles(SettleCycles);
      check(disp_ring_log.size() == index + 1,
            $sformatf("release %0d gave %0d dispatches", step, disp_ring_log.size() - index));
      check(disp_ring_log.size() > index && disp_ring_log[index] == want_ring,
            $sformatf("release %0d dispatched ring %0d, expected ring %0d", step,
                      (disp_ring_log.size() > index) ? disp_ring_log[index] : 4, want_ring));
    end
    waiting_tag = disp_tag_log[phase_first + 2 * NUM_CORES + 7];
    for (int index = 1; index < 7; index++) begin
      int unsigned tag;
      tag = disp_tag_log[phase_first + 2 * NUM_CORES + index];
      check(fetch_cycle.exists(waiting_tag) && fetch_cycle.exists(tag) &&
            fetch_cycle[waiting_tag] < fetch_cycle[tag],
            $sformatf("ring 3 tag 0x%0x was fetched after ring 0 tag 0x%0x", waiting_tag, tag));
    end
    core_stall = '0;
    collect(50);
    check_all_done();
    check(prio_checked == 50, $sformatf("priority rule checked on %0d of 50 jobs",
                                        prio_checked));
    check(direct_count > direct_first, "no ring 0 job overtook a waiting ring 3 job");

    // all four rings compete, higher rings submitted first
    setup_ring(1, 5);
    setup_ring(2, 5);
    core_delay = 150;
    for (int index = 0; index < 32; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(3 - (index % 4), desc);
      if (index % 4 == 3) wait_cycles(90);
    end
    collect(82);
    check_all_done();
    check(prio_checked == 82, $sformatf("priority rule checked on %0d of 82 jobs",
                                        prio_checked));
    $display("note: %0d ring 3 jobs went ahead of ring 0, at most %0d overtook one job",
             high_before, prio_worst);
    $display("note: %0d jobs overtook the job waiting for a core", direct_count);
  endtask

  // ==========================================================================
  // Reset in the middle of traffic
  // ==========================================================================

  task automatic test_midreset();
    logic [31:0] value;
    logic [1:0]  resp;
    load_standard_profiles();
    setup_cring(5);
    setup_ring(0, 5);
    setup_ring(1, 5);
    core_delay = 100;
    for (int index = 0; index < 20; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(index % 2, desc);
    end
    wait_cycles(300);

    // reset between clock edges, every job is abandoned
    #0.3;
    rst_n = 1'b0;
    #0.1;
    check(!axil.awready && !axil.wready && !axil.arready && !axil.bvalid && !axil.rvalid,
          "a ready or valid output is high in reset");
    wait_cycles(4);
    exp_status.delete();
    alt_status.delete();
    got_count.delete();
    disp_count.delete();
    disp_seen.delete();
    record_log.delete();
    fetch_cycle.delete();
    disp_cycle_log.delete();
    disp_tag_log.delete();
    records_total = 0;
    rst_n = 1'b1;

    // a read in the first cycle after the reset
    reg_read(cring_reg(ALC_RING_PROD), value, resp);
    check(resp == 2'b00 && value == 0, "first read after reset");
    expect_reg(ring_reg(0, ALC_RING_CONS), 0);
    expect_reg(ring_reg(0, ALC_RING_CTRL), 0);
    expect_reg(ring_reg(1, ALC_RING_SIZE), 0);
    expect_reg(ALC_REG_IRQ_STATUS, 0);
    expect_reg(ALC_REG_STATUS, 0);
    expect_reg(ALC_REG_CORE_BUSY, 0);
    expect_reg(prof_reg(0, ALC_PROF_STATUS), 0);
    wait_cycles(500);
    check(records_total == 0 && disp_count.size() == 0, "activity after the reset");

    // the block starts again from its reset state
    prof_on[0] = 0;
    prof_on[1] = 0;
    load_standard_profiles();
    setup_cring(5);
    setup_ring(0, 4);
    for (int index = 0; index < 10; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(0, desc);
    end
    collect(10);
    check_all_done();
  endtask

  // ==========================================================================
  // Abort done after the last record write
  // ==========================================================================

  // Record write responses are held back so that the last records of the
  // aborted ring are still in flight when the cores hand them over.
  task automatic test_abortdone();
    logic [31:0] value;
    logic [31:0] cons;
    longint unsigned start;
    load_standard_profiles();
    setup_cring(5);
    setup_ring(1, 5);
    core_delay = 2000;
    for (int index = 0; index < 12; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(1, desc);
      alt_status[tag_counter - 1] = 'h24;
      exp_status[tag_counter - 1] = 'h00;
    end
    wait_cycles(600);
    u_mem.rsp_delay = 300;
    wr(ring_reg(1, ALC_RING_CTRL), 32'h3);
    do begin
      rd(ALC_REG_IRQ_STATUS, value);
    end while (!value[5]);
    rd(ring_reg(1, ALC_RING_CONS), cons);
    drain_records();
    check(records_total == cons, $sformatf("%0d of %0d records in the ring at ABORT_DONE",
                                           records_total, cons));
    u_mem.rsp_delay = 0;
    wait_cycles(2000);
    drain_records();
    check(records_total == cons, $sformatf("%0d records for %0d passed descriptors",
                                           records_total, cons));
    expect_reg(ring_reg(1, ALC_RING_CTRL), 0);
  endtask

  // ==========================================================================
  // Disable and abort with descriptor reads in flight
  // ==========================================================================

  // descriptor read requests, by address and cycle
  longint unsigned req_log_addr [$];
  longint unsigned req_log_cycle [$];

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      req_log_addr.push_back(64'(rd_req.addr));
      req_log_cycle.push_back(cycle);
    end
  end

  function automatic bit read_since(int unsigned ring, int unsigned slot, longint unsigned since);
    longint unsigned addr;
    addr = RingArea + 64'(ring) * 64'h1_0000 + 64'(slot) * 64;
    foreach (req_log_addr[index]) begin
      if (req_log_addr[index] == addr && req_log_cycle[index] > since) return 1;
    end
    return 0;
  endfunction

  task automatic wait_reads_pending(int unsigned ring);
    logic [31:0]     status;
    longint unsigned start;
    start = cycle;
    do begin
      rd(ring_reg(ring, ALC_RING_STATUS), status);
    end while (!status[3] && cycle - start < 2000);
    check(status[3], $sformatf("ring %0d never had a descriptor read outstanding", ring));
  endtask

  // tags of the slots from CONS up to PROD, which get no record
  function automatic void forget_unfetched(int unsigned ring, int unsigned cons);
    int unsigned slot;
    slot = cons;
    while (slot != sw_prod[ring]) begin
      foreach (sent_ring[tag]) begin
        if (sent_ring[tag] == ring && sent_slot[tag] == slot && !got_count.exists(tag)) begin
          exp_status.delete(tag);
        end
      end
      slot = (slot + 1) % ring_size[ring];
    end
  endfunction

  task automatic test_stale();
    logic [31:0]     value;
    logic [31:0]     cons;
    logic [31:0]     cons_later;
    longint unsigned restart;
    int unsigned     total;

    load_standard_profiles();
    setup_cring(6);
    setup_ring(1, 4);
    core_delay = 30;
    u_mem.max_latency = 600;
    total = 0;

    // disable, wait for the reads to return, enable again
    for (int index = 0; index < 6; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(1, desc, 0);
      total++;
    end
    wr(ring_reg(1, ALC_RING_PROD), sw_prod[1]);
    wait_reads_pending(1);
    wr(ring_reg(1, ALC_RING_CTRL), 0);
    rd(ring_reg(1, ALC_RING_CONS), cons);
    rd(ring_reg(1, ALC_RING_STATUS), value);
    check(value[3], "no descriptor read outstanding after the disable");
    do begin
      rd(ring_reg(1, ALC_RING_STATUS), value);
    end while (value[3]);
    check(value == 0, $sformatf("ring status 0x%0x once disabled and drained", value));
    expect_reg(ring_reg(1, ALC_RING_CONS), cons);
    wait_cycles(200);
    drain_records();
    check(records_total == cons, $sformatf("%0d records for %0d passed descriptors",
                                           records_total, cons));
    restart = cycle;
    wr(ring_reg(1, ALC_RING_CTRL), 1);
    collect(total);
    check_all_done();
    for (int slot = int'(cons); slot < 6; slot++) begin
      check(read_since(1, slot, restart),
            $sformatf("slot %0d not read again after the ring was enabled", slot));
    end

    // disable and enable at once, the reads in flight are still dropped
    for (int index = 0; index < 6; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(1, desc, 0);
      total++;
    end
    wr(ring_reg(1, ALC_RING_PROD), sw_prod[1]);
    wait_reads_pending(1);
    wr(ring_reg(1, ALC_RING_CTRL), 0);
    restart = cycle;
    wr(ring_reg(1, ALC_RING_CTRL), 1);
    rd(ring_reg(1, ALC_RING_CONS), cons);
    rd(ring_reg(1, ALC_RING_STATUS), value);
    check(value[3], "no descriptor read outstanding after the enable");
    collect(total);
    check_all_done();
    for (int slot = int'(cons); slot != int'(sw_prod[1]); slot = (slot + 1) % 16) begin
      check(read_since(1, slot, restart),
            $sformatf("slot %0d kept from a read issued before the disable", slot));
    end
    expect_reg(ring_reg(1, ALC_RING_CONS), sw_prod[1]);

    // abort with reads in flight, then wind PROD back and start again
    core_delay = 1500;
    for (int index = 0; index < 10; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(1, desc, 0);
      alt_status[tag_counter - 1] = 'h24;
      total++;
    end
    wr(ring_reg(1, ALC_RING_PROD), sw_prod[1]);
    wait_reads_pending(1);
    wr(ALC_REG_IRQ_STATUS, 32'hFF);
    wr(ring_reg(1, ALC_RING_CTRL), 32'h3);
    rd(ring_reg(1, ALC_RING_CONS), cons);
    rd(ring_reg(1, ALC_RING_STATUS), value);
    check(value[3], "no descriptor read outstanding after the abort");
    do begin
      rd(ALC_REG_IRQ_STATUS, value);
    end while (!value[5]);
    expect_reg(ring_reg(1, ALC_RING_CTRL), 0);
    expect_reg(ring_reg(1, ALC_RING_STATUS), 0);
    rd(ring_reg(1, ALC_RING_CONS), cons_later);
    check(cons_later == cons, $sformatf("CONS moved from %0d to %0d after the abort", cons,
                                        cons_later));
    forget_unfetched(1, cons);
    total = exp_status.size();
    collect(total);
    check_all_done();
    wait_cycles(3000);
    drain_records();
    check(records_total == total, "records after the abort completed");

    u_mem.max_latency = 40;
    core_delay = 30;
    sw_prod[1] = cons;
    wr(ring_reg(1, ALC_RING_PROD), cons);
    wr(ring_reg(1, ALC_RING_CTRL), 1);
    for (int index = 0; index < 5; index++) begin
      alc_desc_t desc;
      desc = base_desc(48, 0);
      submit(1, desc);
      total++;
    end
    collect(total);
    check_all_done();
    expect_reg(ring_reg(1, ALC_RING_CONS), sw_prod[1]);
    expect_reg(ring_reg(1, ALC_RING_STATUS), 1);
  endtask
