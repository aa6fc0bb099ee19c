// ============================================================================
// tb_tests_regs.svh : register port, interrupt and ring control tests
// ============================================================================

  // ==========================================================================
  // Register map as specified
  // ==========================================================================

  function logic [15:0] ring_reg(int r, logic [15:0] offset);
    return ALC_REG_RING_BASE + 16'(r) * ALC_REG_RING_STRIDE + offset;
  endfunction

  function logic [15:0] prof_reg(int p, logic [15:0] offset);
    return ALC_REG_PROFILE_BASE + 16'(p) * ALC_REG_PROFILE_STRIDE + offset;
  endfunction

  function bit spec_mapped(logic [15:0] addr);
    int offset;
    addr[1:0] = 2'b00;
    if (addr <= ALC_REG_CORE_BUSY) return 1'b1;
    if (addr >= ALC_REG_RING_BASE && addr < ALC_REG_CRING_BASE + ALC_REG_RING_STRIDE) begin
      return addr[4:0] <= 5'(ALC_RING_STATUS);
    end
    if (addr >= ALC_REG_PROFILE_BASE && addr < 16'h2000) begin
      offset = int'(addr[8:0]);
      if (offset <= 'h028 || offset == 'h030) return 1'b1;
      if (offset >= 'h040 && offset <= 'h058) return 1'b1;
      if (offset >= 'h060 && offset <= 'h06C) return 1'b1;
      if (offset >= 'h080 && offset < 'h140) return (offset % 32) <= 'h18;
    end
    return 1'b0;
  endfunction

  function bit spec_read_only(logic [15:0] addr);
    logic [15:0] offset;
    addr[1:0] = 2'b00;
    if (addr inside {ALC_REG_ID, ALC_REG_CONFIG, ALC_REG_STATUS, ALC_REG_ERR_INFO, ALC_REG_ERR_TAG,
                     ALC_REG_CWERR_TAG, ALC_REG_CORE_BUSY}) begin
      return 1'b1;
    end
    offset = addr & 16'h001F;
    if (addr >= ALC_REG_RING_BASE && addr < ALC_REG_CRING_BASE) begin
      return offset inside {ALC_RING_CONS, ALC_RING_STATUS};
    end
    if (addr >= ALC_REG_CRING_BASE && addr < ALC_REG_CRING_BASE + ALC_REG_RING_STRIDE) begin
      return offset inside {ALC_RING_PROD, ALC_RING_STATUS};
    end
    if (addr >= ALC_REG_PROFILE_BASE) return addr[8:0] == 9'(ALC_PROF_STATUS);
    return 1'b0;
  endfunction

  function logic [31:0] prof_field_mask(logic [15:0] offset);
    if (offset == ALC_PROF_CODE) return 32'h7F03_7FF7;
    if (offset == ALC_PROF_P0 || (offset >= ALC_PROF_Q0 && offset < ALC_PROF_CRC_POLY)) begin
      return 32'h0000_07FF;
    end
    if (offset == ALC_PROF_CRC_POLY || offset == ALC_PROF_CRC_INIT) return 32'hFFFF_FFFF;
    if (offset == ALC_PROF_CRC_LEN) return 32'h0000_003F;
    if (offset == ALC_PROF_CIRC_VALID) return 32'h0000_007F;
    if (offset >= ALC_PROF_CIRC_ROW0 && offset < ALC_PROF_SCALE0) return 32'h00FF_FFFF;
    if (offset >= ALC_PROF_SCALE0 && offset < ALC_PROF_MASK0) return 32'h1F1F_1F1F;
    if (offset % 32 == 0) return 32'h0000_003F;
    return 32'hFFFF_FFFF;
  endfunction

  task wait_irq(bit level, string what);
    int waited;
    waited = 0;
    while (cif.irq != level && waited < 8) begin
      @(posedge cif.clk_i);
      waited++;
    end
    if (cif.irq != level) tb_error($sformatf("irq_o %0d, expected %0d: %s", cif.irq, level, what));
  endtask

  task wait_records(int count);
    logic [31:0] data;
    int          expect_prod;
    expect_prod = (env.cring_cons + count) & ((1 << env.cring_log2) - 1);
    poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF, 32'(expect_prod), 4000, data);
  endtask

  function tb_job short_job(int status = ALC_ST_OK);
    tb_job job;
    job            = env.new_job(0, 48);
    env.randomize_job(job);
    job.es_mode    = ALC_ES_OFF;
    job.iterations = 1;
    job.replicas   = 1;
    if (status == ALC_ST_BAD_LENGTH) job.n_couples = 47;
    if (status == ALC_ST_BAD_ITER) job.iterations = 0;
    env.prepare(job);
    if (job.exp_status != status) begin
      tb_error($sformatf("model gives status %02h, expected %02h", job.exp_status, status));
    end
    return job;
  endfunction

  // ==========================================================================
  // Reset values, address decode and access types
  // ==========================================================================

  task test_regs_map();
    logic [15:0] mapped[$];
    logic [31:0] snapshot[$];
    logic [31:0] data;
    logic [31:0] mask;
    int          resp;
    int          refused;
    logic [15:0] alias_bases[3] = '{16'h2000, 16'h4000, 16'h8000};
    logic [15:0] scratch;
    stop_consumer();

    // reset from non-default values
    env.axil.write(ALC_REG_CTRL, 32'h1);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'hDEAD_BEEF);
    env.axil.write(prof_reg(6, ALC_PROF_CTRL), 32'h1);
    env.reset();
    check_reset_values();
    env.axil.read_check(ALC_REG_WDOG_LIMIT, 32'h0);
    for (int p = 0; p < ALC_NUM_PROFILES; p++) env.axil.read_check(prof_reg(p, ALC_PROF_CTRL), 0);
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_SIZE, data);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'(data[3:0] == 0), 32'h1);
    env.setup_rings();

    // every word of the lower 8 KB, mapped or not
    refused = 0;
    for (int addr = 0; addr < 'h2000; addr += 4) begin
      env.axil.read_raw(16'(addr), data, resp);
      if (spec_mapped(16'(addr))) begin
        mapped.push_back(16'(addr));
        snapshot.push_back(data);
        if (resp != 0) tb_error($sformatf("read of mapped %h: RRESP %0d", addr, resp));
      end else begin
        refused++;
        if (resp != 2) tb_error($sformatf("read of unmapped %h: RRESP %0d", addr, resp));
      end
    end
    tb_info($sformatf("%0d mapped and %0d unmapped words read", mapped.size(), refused));
    foreach (alias_bases[b]) begin
      foreach (mapped[i]) begin
        env.axil.read_raw(alias_bases[b] | mapped[i], data, resp);
        if (resp != 2) tb_error($sformatf("read of %h: RRESP %0d", alias_bases[b] | mapped[i],
                                          resp));
      end
    end

    // refused writes change nothing anywhere in the map
    for (int addr = 0; addr < 'h2000; addr += 4) begin
      if (!spec_mapped(16'(addr)) || spec_read_only(16'(addr))) begin
        env.axil.write(16'(addr), 32'hFFFF_FFFF, 2);
      end
    end
    foreach (alias_bases[b]) begin
      foreach (mapped[i]) env.axil.write(alias_bases[b] | mapped[i], 32'hFFFF_FFFF, 2);
    end
    foreach (mapped[i]) begin
      env.axil.read(mapped[i], data);
      if (data != snapshot[i]) begin
        tb_error($sformatf("%h reads %h after refused writes, %h before", mapped[i], data,
                           snapshot[i]));
      end
    end

    // address bits 1:0
    for (int low = 1; low < 4; low++) begin
      env.axil.read_check(ALC_REG_ID | 16'(low), ALC_ID_VALUE);
      env.axil.write(ALC_REG_WDOG_LIMIT | 16'(low), 32'h1111_0000 * low);
      env.axil.read_check(ALC_REG_WDOG_LIMIT, 32'h1111_0000 * low);
    end
    env.axil.read_check(ring_reg(1, ALC_RING_BASE_HI) | 16'h3, 32'(env.ring_base[1][47:32]));

    // read-write fields, byte strobes included
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
    env.axil.write_strb(ALC_REG_WDOG_LIMIT, 32'hA1B2_C3D4, 4'b0000);
    env.axil.read_check(ALC_REG_WDOG_LIMIT, 32'h0);
    for (int lane = 0; lane < 4; lane++) begin
      env.axil.write_strb(ALC_REG_WDOG_LIMIT, 32'hA1B2_C3D4, 4'(1 << lane));
    end
    env.axil.read_check(ALC_REG_WDOG_LIMIT, 32'hA1B2_C3D4);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    env.axil.read_check(ALC_REG_IRQ_ENABLE, 32'hFF, 32'hFF);
    env.axil.write_strb(ALC_REG_IRQ_ENABLE, 32'h0, 4'b1110);
    env.axil.read_check(ALC_REG_IRQ_ENABLE, 32'hFF, 32'hFF);
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0);
    env.axil.read_check(ALC_REG_IRQ_ENABLE, 32'h0, 32'hFF);

    for (int r = 0; r <= ALC_NUM_RINGS; r++) begin
      logic [15:0] block;
      logic [31:0] base_mask;
      block     = (r == ALC_NUM_RINGS) ? ALC_REG_CRING_BASE : ring_reg(r, 0);
      base_mask = (r == ALC_NUM_RINGS) ? 32'hFFFF_FFF0 : 32'hFFFF_FFC0;
      env.axil.write(block + ALC_RING_CTRL, 32'h0);
      env.axil.read_check(block + ALC_RING_CTRL, 32'h0, 32'h1);
      env.axil.write(block + ALC_RING_BASE_LO, 32'hFFFF_FFFF);
      env.axil.read_check(block + ALC_RING_BASE_LO, base_mask);
      env.axil.write_strb(block + ALC_RING_BASE_LO, 32'h0, 4'b0100);
      env.axil.read_check(block + ALC_RING_BASE_LO, base_mask & 32'hFF00_FFFF);
      env.axil.write(block + ALC_RING_BASE_HI, 32'hFFFF_FFFF);
      env.axil.read_check(block + ALC_RING_BASE_HI, 32'hFFFF, 32'hFFFF);
      env.axil.write(block + ALC_RING_SIZE, 32'h3);
      env.axil.read_check(block + ALC_RING_SIZE, 32'h3, 32'hF);

      // an accepted SIZE write clears both indices
      scratch = (r == ALC_NUM_RINGS) ? ALC_RING_CONS : ALC_RING_PROD;
      env.axil.write(block + scratch, 32'h5);
      env.axil.read_check(block + scratch, 32'h5, 32'hFFFF);
      env.axil.write(block + ALC_RING_SIZE, 32'h4);
      env.axil.read_check(block + ALC_RING_PROD, 32'h0, 32'hFFFF);
      env.axil.read_check(block + ALC_RING_CONS, 32'h0, 32'hFFFF);
    end

    // completion ring full when PROD + 1 equals CONS
    scratch = ALC_REG_CRING_BASE;
    env.axil.write(scratch + ALC_RING_SIZE, 32'h2);
    env.axil.write(scratch + ALC_RING_CONS, 32'h1);
    env.axil.read_check(scratch + ALC_RING_STATUS, 32'h1, 32'h1);
    env.axil.write(scratch + ALC_RING_CONS, 32'h3);
    env.axil.read_check(scratch + ALC_RING_STATUS, 32'h0, 32'h1);
    env.axil.write(scratch + ALC_RING_CONS, 32'h0);
    env.axil.read_check(scratch + ALC_RING_STATUS, 32'h0, 32'h1);
    env.axil.write(scratch + ALC_RING_SIZE, 32'h0);
    env.axil.read_check(scratch + ALC_RING_STATUS, 32'h1, 32'h1);

    // table words of an idle profile, and the profile beside it untouched
    for (int offset = ALC_PROF_CODE; offset < ALC_PROF_TABLE_END; offset += 4) begin
      if (!spec_mapped(prof_reg(5, 16'(offset)))) continue;
      mask = prof_field_mask(16'(offset));
      env.axil.write(prof_reg(4, 16'(offset)), 32'h0);
      env.axil.write(prof_reg(5, 16'(offset)), 32'hFFFF_FFFF);
      env.axil.read_check(prof_reg(5, 16'(offset)), mask, mask);
      env.axil.write_strb(prof_reg(5, 16'(offset)), 32'h0, 4'b1010);
      env.axil.read_check(prof_reg(5, 16'(offset)), mask & 32'h00FF_00FF, mask);
      env.axil.read_check(prof_reg(4, 16'(offset)), 32'h0, mask);
    end
    env.axil.write(prof_reg(5, ALC_PROF_CTRL), 32'hFFFF_FFFF);
    env.axil.read_check(prof_reg(5, ALC_PROF_CTRL), 32'h1, 32'h1);
    env.axil.read_check(prof_reg(5, ALC_PROF_STATUS), 32'h3, 32'hFF03);
    env.axil.read_check(prof_reg(4, ALC_PROF_STATUS), 32'h0, 32'hFF03);
    env.axil.write(prof_reg(5, ALC_PROF_CRC_POLY), 32'h1234_5678, 2);
    env.axil.read_check(prof_reg(5, ALC_PROF_CRC_POLY), 32'h00FF_00FF);
    env.axil.write_strb(prof_reg(5, ALC_PROF_CTRL), 32'h0, 4'b1110);
    env.axil.read_check(prof_reg(5, ALC_PROF_CTRL), 32'h1, 32'h1);
    env.axil.write(prof_reg(5, ALC_PROF_CTRL), 32'h0);
    env.axil.read_check(prof_reg(5, ALC_PROF_STATUS), 32'h0, 32'hFF03);

    env.setup_rings();
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h0, 32'h1);

    // enabled rings refuse a new base or size
    for (int r = 0; r <= ALC_NUM_RINGS; r++) begin
      logic [15:0] block;
      logic [63:0] base;
      block = (r == ALC_NUM_RINGS) ? ALC_REG_CRING_BASE : ring_reg(r, 0);
      base  = (r == ALC_NUM_RINGS) ? env.cring_base : env.ring_base[r];
      env.axil.write(block + ALC_RING_BASE_LO, 32'h0, 2);
      env.axil.write(block + ALC_RING_BASE_HI, 32'h7, 2);
      env.axil.write(block + ALC_RING_SIZE, 32'h2, 2);
      env.axil.read_check(block + ALC_RING_BASE_LO, base[31:0]);
      env.axil.read_check(block + ALC_RING_BASE_HI, 32'(base[47:32]), 32'hFFFF);
      env.axil.read_check(block + ALC_RING_SIZE,
                          (r == ALC_NUM_RINGS) ? 32'(env.cring_log2) : 32'(env.ring_log2[r]),
                          32'hF);
    end
    fork
      env.consumer();
    join_none
  endtask

  // ==========================================================================
  // AXI4-Lite handshake orders
  // ==========================================================================

  // Writes with the write data a given number of cycles after (positive) or
  // before (negative) the address. No response may appear before both.
  task lite_write_split(logic [15:0] addr, logic [31:0] data, int skew, int expect_resp);
    bit aw_done;
    bit w_done;
    int resp;
    aw_done = 1'b0;
    w_done  = 1'b0;
    fork
      begin
        env.axil.send_aw(addr, (skew < 0) ? -skew : 0);
        aw_done = 1'b1;
      end
      begin
        env.axil.send_w(data, 4'hF, (skew > 0) ? skew : 0);
        w_done = 1'b1;
      end
      while (!(aw_done && w_done)) begin
        @(posedge cif.clk_i);
        if (env.axil.vif.bvalid && !(aw_done && w_done)) begin
          tb_error($sformatf("BVALID before address and data of %h, skew %0d", addr, skew));
        end
      end
    join
    env.axil.take_b(resp, $urandom_range(3, 0));
    if (resp != expect_resp) begin
      tb_error($sformatf("write %h skew %0d: BRESP %0d, expected %0d", addr, skew, resp,
                         expect_resp));
    end
  endtask

  // Writes issued back to back with BREADY high, responses in issue order
  task stream_writes(input logic [15:0] addrs[$], input logic [31:0] values[$],
                     input logic [3:0] strobes[$], output int resps[$]);
    resps.delete();
    env.axil.vif.bready <= 1'b1;
    fork
      foreach (addrs[i]) env.axil.send_aw(addrs[i]);
      foreach (values[i]) env.axil.send_w(values[i], strobes[i]);
      for (int i = 0; i < addrs.size(); i++) begin
        int waited;
        waited = 0;
        do begin
          @(posedge cif.clk_i);
          waited++;
        end while (!env.axil.vif.bvalid && waited < 400);
        resps.push_back(env.axil.vif.bvalid ? int'(env.axil.vif.bresp) : -1);
      end
    join
    env.axil.vif.bready <= 1'b0;
  endtask

  task expect_resps(int resps[$], int expected[$], string what);
    foreach (expected[i]) begin
      if (i >= resps.size() || resps[i] != expected[i]) begin
        tb_error($sformatf("%s: response %0d is %0d, expected %0d", what, i,
                           (i < resps.size()) ? resps[i] : -1, expected[i]));
      end
    end
  endtask

  task test_regs_axil();
    logic [31:0] data;
    logic [31:0] first;
    int          resp;
    int          resp_first;
    int          order_seen[2];
    logic [15:0] poly;
    logic [15:0] init;
    logic [15:0] lane_targets[4];
    poly = prof_reg(7, ALC_PROF_CRC_POLY);
    lane_targets = '{ALC_REG_WDOG_LIMIT, poly, prof_reg(6, ALC_PROF_CIRC_ROW0),
                     prof_reg(6, ALC_PROF_SCALE0)};
    init = prof_reg(7, ALC_PROF_CRC_INIT);
    stop_consumer();
    env.axil.lock.get();

    // address and data apart by up to 40 cycles, both ways
    foreach (order_seen[i]) order_seen[i] = 0;
    for (int skew = -40; skew <= 40; skew += 8) begin
      lite_write_split(ALC_REG_WDOG_LIMIT, 32'h5000_0000 + skew, skew, 0);
      lite_write_split(16'h0FF0, 32'hFFFF_FFFF, skew, 2);
      lite_write_split(ALC_REG_ID, 32'hFFFF_FFFF, -skew, 2);
      env.axil.send_ar(ALC_REG_WDOG_LIMIT);
      env.axil.take_r(data, resp);
      if (resp != 0 || data != 32'h5000_0000 + skew) begin
        tb_error($sformatf("WDOG_LIMIT reads %h (RRESP %0d) after a write of %h with skew %0d",
                           data, resp, 32'h5000_0000 + skew, skew));
      end
    end

    // Write responses held back for 60 cycles while a second write and a
    // read are presented. Responses return in order.
    for (int round = 0; round < 4; round++) begin
      logic [15:0] second;
      second = round[0] ? poly : ALC_REG_WDOG_LIMIT;
      fork
        begin
          env.axil.send_aw(round[1] ? 16'h0034 : init);
          env.axil.send_aw(second, $urandom_range(3, 0));
        end
        begin
          env.axil.send_w(32'hC0DE_0000 + round);
          env.axil.send_w(32'hBEEF_0000 + round, 4'hF, $urandom_range(3, 0));
        end
        begin
          env.axil.take_b(resp_first, 60);
          env.axil.take_b(resp, 20);
        end
        begin
          env.axil.send_ar(ALC_REG_ID, 5);
          env.axil.take_r(data, resp);
          if (resp != 0 || data != ALC_ID_VALUE) begin
            tb_error($sformatf("ID reads %h (RRESP %0d) beside held writes", data, resp));
          end
        end
      join
      if (resp_first != (round[1] ? 2 : 0) || resp != 0) begin
        tb_error($sformatf("held writes, round %0d: BRESP %0d and %0d", round, resp_first, resp));
      end
      env.axil.send_ar(second);
      env.axil.take_r(data, resp);
      if (data != 32'hBEEF_0000 + round) begin
        tb_error($sformatf("%h reads %h after the second held write", second, data));
      end
      if (!round[1]) begin
        env.axil.send_ar(init);
        env.axil.take_r(data, resp);
        if (data != 32'hC0DE_0000 + round) tb_error($sformatf("CRC_INIT reads %h", data));
      end
    end

    // read data held back for 60 cycles with a second read behind it
    for (int round = 0; round < 4; round++) begin
      logic [15:0] second;
      logic [31:0] second_data;
      int          second_resp;
      second = round[0] ? 16'h0FF0 : ALC_REG_CONFIG;
      fork
        begin
          env.axil.send_ar(round[1] ? 16'h1FFC : init);
          env.axil.send_ar(second, $urandom_range(3, 0));
        end
        begin
          env.axil.take_r(first, resp_first, 60);
          env.axil.take_r(second_data, second_resp, 20);
        end
        begin
          env.axil.send_aw(poly, 7);
          env.axil.take_b(resp);
        end
        env.axil.send_w(32'h7000_0000 + round, 4'hF, 3);
      join
      if (resp_first != (round[1] ? 2 : 0) || (!round[1] && first != 32'hC0DE_0001)) begin
        tb_error($sformatf("held read, round %0d: %h RRESP %0d", round, first, resp_first));
      end
      if (second_resp != (round[0] ? 2 : 0) ||
          (!round[0] && second_data[7:0] != 8'(env.num_cores))) begin
        tb_error($sformatf("read behind a held read, round %0d: %h RRESP %0d", round,
                           second_data, second_resp));
      end
      if (resp != 0) tb_error($sformatf("write beside a held read: BRESP %0d", resp));
      env.axil.send_ar(poly);
      env.axil.take_r(data, resp);
      if (data != 32'h7000_0000 + round) tb_error($sformatf("CRC_POLY reads %h", data));
    end

    // read and write of one register in the same cycle, either order allowed
    for (int round = 0; round < 16; round++) begin
      logic [15:0] target;
      logic [31:0] old_value;
      logic [31:0] new_value;
      target    = round[0] ? poly : ALC_REG_WDOG_LIMIT;
      old_value = 32'h0100_0000 * round + 32'h11;
      new_value = 32'h0100_0000 * round + 32'h22;
      fork
        env.axil.send_aw(target);
        env.axil.send_w(old_value);
      join
      env.axil.take_b(resp);
      @(posedge cif.clk_i);
      fork
        env.axil.send_aw(target);
        env.axil.send_w(new_value);
        env.axil.send_ar(target);
        env.axil.take_b(resp, round % 3);
        env.axil.take_r(data, resp_first, round % 4);
      join
      if (data == old_value) order_seen[0]++;
      else if (data == new_value) order_seen[1]++;
      else tb_error($sformatf("same-cycle read of %h returns %h, neither %h nor %h", target, data,
                              old_value, new_value));
      env.axil.send_ar(target);
      env.axil.take_r(data, resp);
      if (data != new_value) tb_error($sformatf("%h reads %h after %h", target, data, new_value));
    end
    tb_info($sformatf("same-cycle read and write: %0d reads before the write, %0d after",
                      order_seen[0], order_seen[1]));

    // back-to-back writes and reads with the ready signals held high
    env.axil.vif.bready <= 1'b1;
    env.axil.vif.rready <= 1'b1;
    fork
      for (int i = 0; i < 16; i++) env.axil.send_aw(i[0] ? init : poly);
      for (int i = 0; i < 16; i++) env.axil.send_w(32'hA000_0000 + i);
      for (int i = 0; i < 16; i++) begin
        int waited;
        waited = 0;
        do begin
          @(posedge cif.clk_i);
          waited++;
        end while (!env.axil.vif.bvalid && waited < 200);
        if (!env.axil.vif.bvalid || env.axil.vif.bresp != 0) begin
          tb_error($sformatf("streamed write %0d: no OKAY response", i));
        end
      end
    join
    fork
      for (int i = 0; i < 16; i++) env.axil.send_ar(i[0] ? init : poly);
      for (int i = 0; i < 16; i++) begin
        int waited;
        waited = 0;
        do begin
          @(posedge cif.clk_i);
          waited++;
        end while (!env.axil.vif.rvalid && waited < 200);
        if (env.axil.vif.rdata != 32'hA000_000E + i[0]) begin
          tb_error($sformatf("streamed read %0d returns %h", i, env.axil.vif.rdata));
        end
      end
    join
    env.axil.vif.bready <= 1'b0;
    env.axil.vif.rready <= 1'b0;
    env.wait_cycles(4);
    if (env.axil.vif.bvalid || env.axil.vif.rvalid) tb_error("response left over after streaming");

    // Byte lanes streamed into one word, read back in the cycle after the
    // last response
    foreach (lane_targets[t]) begin
      logic [15:0] addrs[$];
      logic [31:0] values[$];
      logic [3:0]  strobes[$];
      int          resps[$];
      logic [31:0] mask;
      mask = (lane_targets[t] >= ALC_REG_PROFILE_BASE) ?
             prof_field_mask(lane_targets[t] & 16'h01FF) : 32'hFFFF_FFFF;
      addrs   = '{lane_targets[t]};
      values  = '{32'h0};
      strobes = '{4'hF};
      for (int lane = 0; lane < 4; lane++) begin
        addrs.push_back(lane_targets[t]);
        values.push_back(32'h9A7B_5C3D);
        strobes.push_back(4'(1 << lane));
      end
      stream_writes(addrs, values, strobes, resps);
      expect_resps(resps, '{0, 0, 0, 0, 0}, "byte lanes streamed");
      env.axil.send_ar(lane_targets[t]);
      env.axil.take_r(data, resp);
      if ((data & mask) != (32'h9A7B_5C3D & mask)) begin
        tb_error($sformatf("%h reads %h after streamed byte lanes", lane_targets[t], data));
      end
    end

    // A table or ring write right behind the enable is refused, and one
    // right behind the disable is taken.
    begin
      logic [15:0] code;
      logic [15:0] size;
      int          resps[$];
      code = prof_reg(6, ALC_PROF_CODE);
      size = ring_reg(3, ALC_RING_SIZE);
      stream_writes('{prof_reg(6, ALC_PROF_CTRL), code, code}, '{32'h1, 32'h11, 32'h22},
                    '{4'hF, 4'hF, 4'hF}, resps);
      expect_resps(resps, '{0, 2, 2}, "table writes behind the enable");
      stream_writes('{prof_reg(6, ALC_PROF_CTRL), code}, '{32'h0, 32'h33}, '{4'hF, 4'hF}, resps);
      expect_resps(resps, '{0, 0}, "table write behind the disable");
      env.axil.send_ar(code);
      env.axil.take_r(data, resp);
      if (data[7:0] != 8'h33) tb_error($sformatf("CODE reads %h after the disable", data));
      stream_writes('{ring_reg(3, ALC_RING_CTRL), size, ring_reg(3, ALC_RING_CTRL), size},
                    '{32'h0, 32'h3, 32'h1, 32'h5}, '{4'hF, 4'hF, 4'hF, 4'hF}, resps);
      expect_resps(resps, '{0, 0, 0, 2}, "ring SIZE writes behind CTRL");
      env.axil.send_ar(size);
      env.axil.take_r(data, resp);
      if (data[3:0] != 4'h3) tb_error($sformatf("ring 3 SIZE reads %h", data));
      stream_writes('{ring_reg(3, ALC_RING_CTRL), size, ring_reg(3, ALC_RING_CTRL)},
                    '{32'h0, 32'(env.ring_log2[3]), 32'h1}, '{4'hF, 4'hF, 4'hF}, resps);
      expect_resps(resps, '{0, 0, 0}, "ring 3 restored");
      env.ring_prod[3] = 0;
    end

    env.axil.lock.put();
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
    fork
      env.consumer();
    join_none
  endtask

  // ==========================================================================
  // Interrupts and the first error capture
  // ==========================================================================

  task check_error_capture(int code, int ring, int slot, int unsigned tag, bit overflow);
    env.axil.read_check(ALC_REG_ERR_STATUS, (32'(code) << 8) | (overflow ? 32'h3 : 32'h1),
                        32'hFF03);
    env.axil.read_check(ALC_REG_ERR_INFO, (32'(ring) << 16) | 32'(slot), 32'h3_FFFF);
    env.axil.read_check(ALC_REG_ERR_TAG, tag);
  endtask

  task test_regs_irq();
    tb_profile   prof;
    tb_job       job;
    tb_job       first_error;
    logic [31:0] data;
    logic [15:0] block;
    logic [31:0] cwerr_tag;
    int          resp;
    int          tries;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    stop_consumer();
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0);
    env.axil.read(ALC_REG_IRQ_STATUS, data);
    env.axil.write(ALC_REG_IRQ_STATUS, data);
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0, 32'h3);

    // status bits are set whatever the enables
    job = short_job();
    env.submit(job, 1);
    wait_records(1);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h1, 32'hFF);
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0, 32'h3);
    wait_irq(1'b0, "RECORD set but not enabled");
    env.drain_records();

    first_error = short_job(ALC_ST_BAD_LENGTH);
    env.submit(first_error, 3);
    wait_records(1);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h3, 32'hFF);
    wait_irq(1'b0, "JOB_ERR set but not enabled");
    check_error_capture(ALC_ST_BAD_LENGTH, 3, first_error.slot, first_error.tag, 1'b0);

    // enable, mask and write-one-to-clear
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h2);
    wait_irq(1'b1, "JOB_ERR enabled");
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h4);
    wait_irq(1'b0, "only RING_HALT enabled");
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h3);
    wait_irq(1'b1, "RECORD and JOB_ERR enabled");
    env.axil.write_strb(ALC_REG_IRQ_STATUS, 32'h0000_00FF, 4'b1110);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h3, 32'hFF);
    env.axil.write(ALC_REG_IRQ_STATUS, 32'h0);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h3, 32'hFF);
    env.axil.write(ALC_REG_IRQ_STATUS, 32'h1);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h2, 32'hFF);
    wait_irq(1'b1, "JOB_ERR still set");
    env.axil.write(ALC_REG_IRQ_STATUS, 32'h2);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0, 32'hFF);
    wait_irq(1'b0, "every status bit cleared");
    env.drain_records();

    // a second error sets OVERFLOW and keeps the first capture
    env.axil.write_strb(ALC_REG_ERR_STATUS, 32'h0000_0001, 4'b1110);
    check_error_capture(ALC_ST_BAD_LENGTH, 3, first_error.slot, first_error.tag, 1'b0);
    job = short_job(ALC_ST_BAD_ITER);
    env.submit(job, 0);
    wait_records(1);
    check_error_capture(ALC_ST_BAD_LENGTH, 3, first_error.slot, first_error.tag, 1'b1);
    wait_irq(1'b1, "JOB_ERR of the second error");
    env.drain_records();
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0, 32'h3);

    // NOT_CONVERGED is no error
    tries = 0;
    do begin
      if (job != null && job.h != null && tries > 0) env.sb.release_job(job);
      job            = env.new_job(0, 48);
      env.randomize_job(job);
      job.es_mode    = ALC_ES_STABLE;
      job.iterations = 1 + tries % 2;
      job.replicas   = 1;
      job.stim       = TB_STIM_RANDOM;
      env.prepare(job);
      tries++;
    end while (job.exp_status != ALC_ST_NOT_CONVERGED && tries < 40);
    if (job.exp_status != ALC_ST_NOT_CONVERGED) begin
      tb_error("no NOT_CONVERGED job drawn");
    end else begin
      env.submit(job, 2);
      wait_records(1);
      env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h1, 32'hFF);
      env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0, 32'h3);
      env.drain_records();
    end

    // an LLR read error is captured with its own code
    job        = short_job();
    job.inject = ALC_ST_LLR_READ_ERR;
    env.mem.err_read.push_back(job.llr_region[0]);
    env.submit(job, 2);
    wait_records(1);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h3, 32'hFF);
    check_error_capture(ALC_ST_LLR_READ_ERR, 2, job.slot, job.tag, 1'b0);
    env.drain_records();
    env.mem.err_read.delete();
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);

    // a descriptor read error halts the only enabled ring
    for (int r = 0; r < 3; r++) env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h0);
    env.axil.read_check(ALC_REG_STATUS, 32'h1, 32'h1);
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h4);
    job        = short_job();
    job.inject = ALC_ST_DESC_READ_ERR;
    env.mem.err_read.push_back(env.ring_region[3]);
    env.submit(job, 3);
    wait_records(1);
    wait_irq(1'b1, "RING_HALT enabled");
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h7, 32'hFF);
    env.axil.read_check(ring_reg(3, ALC_RING_STATUS), 32'h2, 32'h2);
    env.axil.read_check(ALC_REG_STATUS, 32'h0, 32'h1);
    check_error_capture(ALC_ST_DESC_READ_ERR, 3, job.slot, 0, 1'b0);
    env.drain_records();
    env.mem.err_read.delete();
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    env.axil.write(ring_reg(3, ALC_RING_CTRL), 32'h0);
    env.axil.read_check(ring_reg(3, ALC_RING_STATUS), 32'h0, 32'h2);
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
    env.axil.read_check(ALC_REG_STATUS, 32'h1, 32'h1);

    // abort of an idle ring finishes at once
    block = ring_reg(2, 0);
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h40);
    wait_irq(1'b0, "no ABORT_DONE yet");
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 200, data);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h40, 32'hFF);
    wait_irq(1'b1, "ABORT_DONE of ring 2");
    env.axil.read_check(block + ALC_RING_STATUS, 32'h0, 32'h5);
    env.axil.write(ALC_REG_IRQ_STATUS, 32'hBF);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h40, 32'hFF);
    env.axil.write(ALC_REG_IRQ_STATUS, 32'h40);
    wait_irq(1'b0, "ABORT_DONE cleared");
    env.axil.write(block + ALC_RING_CTRL, 32'h1);

    // A failed record write ignores a clear whose strobe misses bit 31, and
    // the abort of its ring waits for the retried record.
    block = ring_reg(1, 0);
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0);
    env.mem.err_write.push_back(env.cring_region);
    for (int j = 0; j < 3; j++) begin
      job           = short_job();
      job.may_abort = 1'b1;
      env.submit(job, 1);
    end
    poll(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000, 2000, data);
    env.mem.err_write.delete();
    env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h8000_0000 | 32'(env.cring_cons), 32'h8000_FFFF);
    env.axil.read(ALC_REG_CWERR_TAG, cwerr_tag);
    env.axil.write_raw(ALC_REG_CWERR_SLOT, 32'h8000_0000, 4'b0111, resp);
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    env.wait_cycles(2000);
    env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons), 32'hFFFF);
    env.axil.read_check(block + ALC_RING_CTRL, 32'h2, 32'h2);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h08, 32'h28);
    env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
    poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 400, data);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h21, 32'h21);
    env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h0, 32'h8000_0000);
    data = env.mem.peek32(env.cring_base + 16 * env.cring_cons);
    if (data != cwerr_tag) begin
      tb_error($sformatf("retried record holds tag %h, not %h", data, cwerr_tag));
    end
    data = env.mem.peek32(env.cring_base + 16 * env.cring_cons + 4);
    if (data[7:0] == ALC_ST_ABORTED) tb_error("record handed over before the abort ends ABORTED");
    env.drain_records();
    env.axil.read(block + ALC_RING_CONS, data);
    env.ring_prod[1] = int'(data[15:0]);
    env.ring_doorbell(1);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);

    // The capture under traffic takes the first error record in completion
    // ring order.
    for (int j = 0; j < 16; j++) begin
      case (j % 4)
        1: job = short_job(ALC_ST_BAD_LENGTH);
        3: job = short_job(ALC_ST_BAD_ITER);
        default: job = short_job();
      endcase
      env.submit(job, $urandom_range(ALC_NUM_RINGS - 1, 0));
    end
    wait_records(16);
    begin
      int          errors;
      logic [31:0] words[4];
      logic [31:0] first_words[4];
      errors = 0;
      for (int i = 0; i < 16; i++) begin
        int slot;
        slot = (env.cring_cons + i) & ((1 << env.cring_log2) - 1);
        for (int w = 0; w < 4; w++) words[w] = env.mem.peek32(env.cring_base + 16 * slot + 4 * w);
        if (words[1][7:0] >= ALC_ST_BAD_LENGTH) begin
          if (errors == 0) first_words = words;
          errors++;
        end
      end
      check_error_capture(int'(first_words[1][7:0]), int'(first_words[1][9:8]),
                          int'(first_words[1][31:16]), first_words[0], errors > 1);
    end
    env.drain_records();
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);

    // every ring still runs
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(short_job(), r);
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'hFF);
    fork
      env.consumer();
    join_none
  endtask

  // ==========================================================================
  // Dispatch hold, ring enables and busy flags
  // ==========================================================================

  task restore_memory();
    env.mem.fixed_lat    = 0;
    env.mem.lat_min      = 4;
    env.mem.lat_max      = 120;
    env.mem.aw_ready_pct = 70;
    env.mem.w_ready_pct  = 70;
    env.mem.ar_ready_pct = 70;
    env.mem.r_gap_pct    = 20;
    env.mem.b_gap_pct    = 20;
    env.mem.reorder      = 1'b1;
  endtask

  task test_regs_ring();
    tb_profile   prof;
    tb_job       jobs[$];
    logic [31:0] data;
    logic [31:0] prod;
    logic [15:0] block;
    int          large_n;
    int          first_slot;
    int          cons;
    int          passed;
    int          waited;
    int          open_count;
    longint      writes;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    prof = new();
    prof.set_random(env.max_couples, env.max_couples);
    env.program_profile(1, prof);
    large_n = prof.n_couples;

    // nothing is dispatched under DISPATCH_HOLD
    env.axil.write(ALC_REG_CTRL, 32'h1);
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    for (int j = 0; j < 2 * env.num_cores + 2; j++) begin
      jobs.push_back(short_job());
      env.submit(jobs[$], j % ALC_NUM_RINGS);
    end
    env.wait_cycles(5000);
    foreach (jobs[j]) begin
      if (jobs[j].first_mon >= 0 || jobs[j].llr_region[0].read_bytes != 0) begin
        tb_error($sformatf("tag %0h started under DISPATCH_HOLD", jobs[j].tag));
      end
    end
    env.axil.read_check(ALC_REG_CORE_BUSY, 32'h0);
    env.axil.read_check(ALC_REG_STATUS, 32'h0, 32'h2);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    env.axil.write(ALC_REG_CTRL, 32'h0);
    env.wait_idle();
    jobs.delete();

    // An abort under DISPATCH_HOLD ends every waiting job with ABORTED. The
    // rejected descriptor goes first, so that it is validated before the
    // abort, and keeps its own status.
    block      = ring_reg(3, 0);
    first_slot = env.ring_prod[3];
    env.axil.write(ALC_REG_CTRL, 32'h1);
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(short_job((j == 0) ? ALC_ST_BAD_LENGTH : ALC_ST_OK));
      if (j != 0) jobs[$].inject = ALC_ST_ABORTED;
      env.submit(jobs[$], 3);
    end
    for (int j = 0; j < 2; j++) env.submit(short_job(), 0);
    env.wait_cycles(3000);
    if (env.sb.jobs.exists(jobs[0].tag)) tb_info("rejected descriptor without a record under hold");
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 1000, data);
    env.axil.read(block + ALC_RING_CONS, data);
    cons   = int'(data[15:0]);
    passed = (cons - first_slot) & ((1 << env.ring_log2[3]) - 1);
    tb_info($sformatf("ring 3 aborted under DISPATCH_HOLD with %0d of 5 fetched", passed));
    foreach (jobs[j]) if (j >= passed) env.sb.forget(jobs[j]);
    env.drain_records();
    foreach (jobs[j]) begin
      if (j < passed && env.sb.jobs.exists(jobs[j].tag)) begin
        tb_error($sformatf("slot %0d has no record at ABORT_DONE", jobs[j].slot));
      end
    end
    env.axil.write(ALC_REG_CTRL, 32'h0);
    env.ring_prod[3] = cons;
    env.ring_doorbell(3);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    jobs.delete();

    // DISPATCH_HOLD set while a job decodes lets that job finish
    env.wait_idle();
    jobs.push_back(long_job(1, large_n));
    env.submit(jobs[$], 0);
    poll(ALC_REG_STATUS, 32'h2, 32'h2, 4000, data);
    env.axil.write(ALC_REG_CTRL, 32'h1);
    jobs.push_back(short_job());
    env.submit(jobs[$], 1);
    waited = 0;
    while (env.sb.jobs.exists(jobs[0].tag) && waited < 200_000) begin
      env.wait_cycles(256);
      waited += 256;
    end
    if (env.sb.jobs.exists(jobs[0].tag)) tb_error("job dispatched before the hold has no record");
    if (jobs[1].first_mon >= 0 || jobs[1].llr_region[0].read_bytes != 0) begin
      tb_error("job started under DISPATCH_HOLD");
    end
    env.axil.write(ALC_REG_CTRL, 32'h0);
    env.wait_idle();
    jobs.delete();

    // a ring of SIZE 0 fetches nothing
    block = ring_reg(3, 0);
    env.axil.write(block + ALC_RING_CTRL, 32'h0);
    env.axil.write(block + ALC_RING_SIZE, 32'h0);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    writes = env.ring_region[3].read_bytes;
    env.axil.write(block + ALC_RING_PROD, 32'h1);
    env.wait_cycles(2000);
    if (env.ring_region[3].read_bytes != writes) tb_error("ring of SIZE 0 read a descriptor");
    env.axil.read_check(block + ALC_RING_CONS, 32'h0, 32'hFFFF);
    env.axil.write(block + ALC_RING_CTRL, 32'h0);
    env.axil.write(block + ALC_RING_SIZE, 32'(env.ring_log2[3]));
    env.ring_prod[3] = 0;
    env.axil.write(block + ALC_RING_CTRL, 32'h1);

    // one job sets one busy bit
    env.submit(long_job(1, large_n), 0);
    poll(ALC_REG_STATUS, 32'h2, 32'h2, 4000, data);
    env.axil.read(ALC_REG_CORE_BUSY, data);
    if ($countones(data) != 1) tb_error($sformatf("CORE_BUSY reads %h with one job", data));
    env.wait_idle();

    // every core reports its job
    for (int j = 0; j < env.num_cores; j++) env.submit(long_job(1, large_n), 0);
    poll(ALC_REG_CORE_BUSY, 32'hFFFF, 32'((1 << env.num_cores) - 1), 4000, data);
    env.axil.read_check(ALC_REG_STATUS, 32'h2, 32'h2);
    env.wait_idle();
    env.axil.read_check(ALC_REG_CORE_BUSY, 32'h0);
    env.axil.read_check(ALC_REG_STATUS, 32'h0, 32'h2);

    // Ring 1 is disabled after six descriptors and rung for six more. Those
    // passed by CONS complete, the rest wait for the ring to be enabled.
    block      = ring_reg(1, 0);
    first_slot = env.ring_prod[1];
    for (int j = 0; j < 6; j++) begin
      jobs.push_back(long_job(1, large_n));
      env.submit(jobs[$], 1, j == 5);
    end
    poll(block + ALC_RING_CONS, 32'hFFFF, 32'(env.ring_prod[1]), 400, data);
    env.axil.write(block + ALC_RING_CTRL, 32'h0);
    env.axil.read_check(block + ALC_RING_STATUS, 32'h0, 32'h1);
    for (int j = 0; j < 6; j++) begin
      jobs.push_back(long_job(1, large_n));
      env.submit(jobs[$], 1);
    end
    env.axil.read(block + ALC_RING_CONS, data);
    cons   = int'(data[15:0]);
    passed = (cons - first_slot) & ((1 << env.ring_log2[1]) - 1);
    if (passed != 6) tb_error($sformatf("CONS moved to %0d on a disabled ring", cons));
    waited = 0;
    do begin
      env.wait_cycles(256);
      waited += 256;
      env.axil.read_check(block + ALC_RING_CONS, 32'(cons), 32'hFFFF);
      open_count = 0;
      for (int j = 0; j < passed; j++) if (env.sb.jobs.exists(jobs[j].tag)) open_count++;
    end while (open_count > 0 && waited < 400_000);
    foreach (jobs[j]) begin
      if (j >= passed && (jobs[j].llr_region[0].read_bytes != 0 || jobs[j].first_mon >= 0)) begin
        tb_error($sformatf("slot %0d started while its ring was disabled", jobs[j].slot));
      end
      if (j < passed && env.sb.jobs.exists(jobs[j].tag)) begin
        tb_error($sformatf("slot %0d passed CONS and has no record", jobs[j].slot));
      end
      if (j >= passed && !env.sb.jobs.exists(jobs[j].tag)) begin
        tb_error($sformatf("slot %0d got a record while its ring was disabled", jobs[j].slot));
      end
    end
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    env.wait_idle();
    jobs.delete();

    // No new base or size while descriptor reads are outstanding, and their
    // data is dropped once the ring is disabled.
    block      = ring_reg(2, 0);
    first_slot = env.ring_prod[2];
    env.mem.set_fixed(3000);
    for (int j = 0; j < 2; j++) begin
      jobs.push_back(short_job());
      env.submit(jobs[$], 2);
    end
    poll(block + ALC_RING_STATUS, 32'h8, 32'h8, 400, data);
    env.axil.write(block + ALC_RING_CTRL, 32'h0);
    env.axil.read(block + ALC_RING_CONS, data);
    cons = int'(data[15:0]);
    env.axil.read_check(block + ALC_RING_STATUS, 32'h8, 32'h9);
    env.axil.write(block + ALC_RING_SIZE, 32'h5, 2);
    env.axil.write(block + ALC_RING_BASE_LO, 32'h0, 2);
    env.axil.write(block + ALC_RING_BASE_HI, 32'h1, 2);
    env.axil.read_check(block + ALC_RING_SIZE, 32'(env.ring_log2[2]), 32'hF);
    env.axil.read_check(block + ALC_RING_BASE_LO, env.ring_base[2][31:0]);
    env.axil.read_check(block + ALC_RING_BASE_HI, 32'(env.ring_base[2][47:32]), 32'hFFFF);
    env.axil.read_check(block + ALC_RING_PROD, 32'(env.ring_prod[2]), 32'hFFFF);
    poll(block + ALC_RING_STATUS, 32'h8, 32'h0, 1000, data);
    env.axil.read_check(block + ALC_RING_CONS, 32'(cons), 32'hFFFF);
    passed = (cons - first_slot) & ((1 << env.ring_log2[2]) - 1);
    foreach (jobs[j]) if (j >= passed) env.sb.forget(jobs[j]);
    restore_memory();
    env.wait_cycles(2000);
    env.axil.write(block + ALC_RING_SIZE, 32'(env.ring_log2[2]));
    env.axil.read_check(block + ALC_RING_PROD, 32'h0, 32'hFFFF);
    env.axil.read_check(block + ALC_RING_CONS, 32'h0, 32'hFFFF);
    env.ring_prod[2] = 0;
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    env.submit(short_job(), 2);
    env.wait_idle();
    jobs.delete();

    // An abort waits for the descriptor reads of its ring, whose data is
    // then dropped.
    block      = ring_reg(2, 0);
    first_slot = env.ring_prod[2];
    stop_consumer();
    env.axil.read(ALC_REG_IRQ_STATUS, data);
    env.axil.write(ALC_REG_IRQ_STATUS, data);
    env.mem.set_fixed(3000);
    for (int j = 0; j < 2; j++) begin
      jobs.push_back(short_job());
      env.submit(jobs[$], 2);
    end
    poll(block + ALC_RING_STATUS, 32'h8, 32'h8, 400, data);
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    env.wait_cycles(500);
    env.axil.read_check(block + ALC_RING_CTRL, 32'h2, 32'h2);
    env.axil.read_check(block + ALC_RING_STATUS, 32'hC, 32'hD);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0, 32'h40);
    poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 1000, data);
    env.axil.read_check(block + ALC_RING_STATUS, 32'h0, 32'hD);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h40, 32'h40);
    env.axil.read(block + ALC_RING_CONS, data);
    cons   = int'(data[15:0]);
    passed = (cons - first_slot) & ((1 << env.ring_log2[2]) - 1);
    if (passed != 0) begin
      tb_error($sformatf("CONS passed %0d descriptors read after the abort", passed));
    end
    foreach (jobs[j]) if (j >= passed) env.sb.forget(jobs[j]);
    restore_memory();
    env.wait_cycles(500);
    env.drain_records();
    env.ring_prod[2] = cons;
    env.ring_doorbell(2);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    fork
      env.consumer();
    join_none
    env.submit(short_job(), 2);
    env.wait_idle();
    jobs.delete();

    // A disabled completion ring holds every record, and the abort of a
    // ring waits for them.
    block = ring_reg(0, 0);
    stop_consumer();
    env.drain_lock.get();
    env.axil.read(ALC_REG_IRQ_STATUS, data);
    env.axil.write(ALC_REG_IRQ_STATUS, data);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h0);
    first_slot = env.ring_prod[0];
    for (int j = 0; j < 4; j++) begin
      jobs.push_back(short_job());
      jobs[$].may_abort = 1'b1;
      env.submit(jobs[$], 0);
    end
    env.wait_cycles(500);
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    writes = env.cring_region.write_bytes;
    env.wait_cycles(8000);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    if (env.cring_region.write_bytes != writes) begin
      tb_error("record written while the completion ring was disabled");
    end
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    env.wait_cycles(3000);
    env.axil.read_check(block + ALC_RING_CTRL, 32'h2, 32'h2);
    env.axil.read_check(block + ALC_RING_STATUS, 32'h4, 32'h5);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0, 32'h10);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h1);
    poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 2000, data);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h10, 32'h10);
    env.axil.read(block + ALC_RING_CONS, data);
    cons   = int'(data[15:0]);
    passed = (cons - first_slot) & ((1 << env.ring_log2[0]) - 1);
    foreach (jobs[j]) if (j >= passed) env.sb.forget(jobs[j]);
    env.drain_lock.put();
    env.drain_records();
    foreach (jobs[j]) begin
      if (env.sb.jobs.exists(jobs[j].tag)) begin
        tb_error($sformatf("slot %0d has no record below PROD at ABORT_DONE", jobs[j].slot));
      end
    end
    env.ring_prod[0] = cons;
    env.ring_doorbell(0);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    fork
      env.consumer();
    join_none
    env.submit(short_job(), 0);
    jobs.delete();
  endtask

  // ==========================================================================
  // Register transfers cut by a reset
  // ==========================================================================

  task lite_reset();
    cif.rst_n <= 1'b0;
    env.axil.idle();
    env.wait_cycles(6);
    cif.rst_n <= 1'b1;
    env.sb.abandon_all();
    env.wait_cycles(3);
  endtask

  task no_response(int cycles, string what);
    repeat (cycles) begin
      @(posedge cif.clk_i);
      if (env.axil.vif.bvalid || env.axil.vif.rvalid) begin
        tb_error($sformatf("response with no request pending, %s", what));
        break;
      end
    end
  endtask

  // Valid stays high when the transfer is not taken, as the protocol asks,
  // until the caller completes it or a reset drops it.
  task offer_aw(input logic [15:0] addr, input int cycles, output bit taken);
    taken = 1'b0;
    env.axil.vif.awvalid <= 1'b1;
    env.axil.vif.awaddr  <= addr;
    repeat (cycles) begin
      @(posedge cif.clk_i);
      if (env.axil.vif.awready) begin
        taken = 1'b1;
        env.axil.vif.awvalid <= 1'b0;
        break;
      end
    end
  endtask

  task offer_w(input logic [31:0] data, input int cycles, output bit taken);
    taken = 1'b0;
    env.axil.vif.wvalid <= 1'b1;
    env.axil.vif.wdata  <= data;
    env.axil.vif.wstrb  <= 4'hF;
    repeat (cycles) begin
      @(posedge cif.clk_i);
      if (env.axil.vif.wready) begin
        taken = 1'b1;
        env.axil.vif.wvalid <= 1'b0;
        break;
      end
    end
  endtask

  task lite_read_check(logic [15:0] addr, logic [31:0] value);
    logic [31:0] data;
    int          resp;
    env.axil.send_ar(addr);
    env.axil.take_r(data, resp);
    if (resp != 0 || data != value) begin
      tb_error($sformatf("%h reads %h (RRESP %0d), expected %h", addr, data, resp, value));
    end
  endtask

  task test_regs_reset();
    int resp;
    bit taken;
    stop_consumer();
    reset_expected = 1'b1;
    env.axil.lock.get();

    // write and read responses held back through a reset
    fork
      env.axil.send_aw(ALC_REG_WDOG_LIMIT);
      env.axil.send_w(32'h1234_5678);
    join
    env.wait_cycles(12);
    lite_reset();
    no_response(40, "write response held through reset");
    env.axil.send_ar(ALC_REG_ID);
    env.wait_cycles(12);
    lite_reset();
    no_response(40, "read response held through reset");
    lite_read_check(ALC_REG_WDOG_LIMIT, 32'h0);

    // write data without its address at the reset
    offer_w(32'hAAAA_0001, 20, taken);
    if (!taken) tb_info("write data alone not taken before the reset");
    lite_reset();
    fork
      offer_aw(ALC_REG_WDOG_LIMIT, 40, taken);
      no_response(40, "write data given before a reset");
    join
    fork
      if (!taken) env.axil.send_aw(ALC_REG_WDOG_LIMIT);
      env.axil.send_w(32'hBBBB_0002);
    join
    env.axil.take_b(resp);
    if (resp != 0) tb_error($sformatf("write after reset: BRESP %0d", resp));
    lite_read_check(ALC_REG_WDOG_LIMIT, 32'hBBBB_0002);

    // write address without its data at the reset
    offer_aw(ALC_REG_IRQ_ENABLE, 20, taken);
    if (!taken) tb_info("write address alone not taken before the reset");
    lite_reset();
    fork
      offer_w(32'hCCCC_00FF, 40, taken);
      no_response(40, "write address given before a reset");
    join
    fork
      if (!taken) env.axil.send_w(32'hCCCC_00FF);
      env.axil.send_aw(ALC_REG_WDOG_LIMIT);
    join
    env.axil.take_b(resp);
    if (resp != 0) tb_error($sformatf("write after reset: BRESP %0d", resp));
    lite_read_check(ALC_REG_WDOG_LIMIT, 32'hCCCC_00FF);
    lite_read_check(ALC_REG_IRQ_ENABLE, 32'h0);

    env.axil.lock.put();
    reset_expected = 1'b0;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
    check_reset_values();
    env.setup_rings();
    fork
      env.consumer();
    join_none
  endtask

  // ==========================================================================
  // Profile table access beside validation
  // ==========================================================================

  // Table reads and refused writes of the two live profiles, and writes of
  // an idle one, run against the job queue's own reads of the tables.
  task test_regs_tables();
    int          profile_n[ALC_NUM_PROFILES];
    logic [15:0] offsets0[$];
    logic [15:0] offsets1[$];
    logic [31:0] values0[$];
    logic [31:0] values1[$];
    bit          running;
    int          accesses;
    load_random_profiles(profile_n, 2);
    env.profiles[0].table_words(offsets0, values0);
    env.profiles[1].table_words(offsets1, values1);
    running  = 1'b1;
    accesses = 0;
    env.axil.delay_pct = 0;
    fork
      begin
        tb_seed_process("table accesses");
        while (running) begin
          int          p;
          int          i;
          logic [15:0] offset;
          logic [31:0] value;
          p = $urandom_range(1, 0);
          i = $urandom_range(offsets0.size() - 1, 0);
          env.axil.read_check(prof_reg(p, p ? offsets1[i] : offsets0[i]),
                              p ? values1[i] : values0[i]);
          env.axil.write(prof_reg(p, p ? offsets1[i] : offsets0[i]), 32'h5A5A_5A5A, 2);
          offset = offsets0[$urandom_range(offsets0.size() - 1, 0)];
          value  = $urandom();
          env.axil.write(prof_reg(6, offset), value);
          env.axil.read_check(prof_reg(6, offset), value, prof_field_mask(offset));
          accesses++;
        end
      end
    join_none

    for (int batch = 0; batch < 3; batch++) begin
      for (int j = 0; j < 8 * env.num_cores; j++) begin
        tb_job job;
        int    p;
        p   = j % 2;
        job = env.new_job(p, profile_n[p]);
        env.randomize_job(job);
        job.iterations = $urandom_range(2, 1);
        env.prepare(job);
        env.submit(job, $urandom_range(ALC_NUM_RINGS - 1, 0));
      end
      env.wait_idle();
    end
    running = 1'b0;
    env.wait_cycles(200);
    env.axil.delay_pct = 30;
    tb_info($sformatf("%0d table access rounds beside the jobs", accesses));
  endtask

  // ==========================================================================
  // Watchdog at small limits
  // ==========================================================================

  // Four iterations of N = 48 decode for far longer than the largest limit,
  // so every job must end with TIMEOUT, whatever step it is in.
  task test_regs_wdog();
    tb_profile prof;
    int        limits[7] = '{1, 2, 3, 8, 40, 200, 500};
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    foreach (limits[i]) begin
      env.axil.write(ALC_REG_WDOG_LIMIT, 32'(limits[i]));
      for (int j = 0; j < 2 * env.num_cores; j++) begin
        tb_job job;
        job            = env.new_job(0, 48);
        env.randomize_job(job);
        job.iterations = 4;
        job.es_mode    = ALC_ES_OFF;
        env.prepare(job);
        job.inject = ALC_ST_TIMEOUT;
        env.submit(job, j % ALC_NUM_RINGS);
      end
      env.wait_idle(200_000);
    end

    // every core decodes again once the watchdog is off
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
    for (int j = 0; j < 4 * env.num_cores; j++) begin
      tb_job job;
      job = env.new_job(0, 48);
      env.randomize_job(job);
      env.prepare(job);
      env.submit(job, j % ALC_NUM_RINGS);
    end
    env.wait_idle();
  endtask

  // ==========================================================================
  // Rings of one usable entry
  // ==========================================================================

  task test_regs_small_rings();
    tb_profile   prof;
    logic [31:0] prod;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    stop_consumer();
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h0);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_SIZE, 32'h1);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h1);
    env.cring_log2 = 1;
    env.cring_cons = 0;
    env.axil.write(ring_reg(0, ALC_RING_CTRL), 32'h0);
    env.axil.write(ring_reg(0, ALC_RING_SIZE), 32'h1);
    env.axil.write(ring_reg(0, ALC_RING_CTRL), 32'h1);
    env.ring_log2[0] = 1;
    env.ring_prod[0] = 0;
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h0, 32'h1);

    // one record fills the completion ring, and the next one waits
    env.submit(short_job(), 0);
    wait_records(1);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1, 32'h1);
    env.submit(short_job(), 1);
    env.wait_cycles(4000);
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    if (prod[15:0] != 16'((env.cring_cons + 1) & 1)) begin
      tb_error($sformatf("completion PROD %0d passes a full ring", prod[15:0]));
    end
    env.drain_records();
    wait_records(1);
    env.drain_records();

    fork
      env.consumer();
    join_none
    for (int j = 0; j < 6 * env.num_cores; j++) env.submit(short_job(), j % 2);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Doorbells and enables racing the descriptor fetch
  // ==========================================================================

  task test_regs_doorbell();
    tb_profile   prof;
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    logic [3:0]  strobes[$];
    int          resps[$];
    int          expected[$];
    int          first_slot;
    int          descriptor_bytes;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);

    // PROD stepped by one on every write, each value written up to three
    // times, with no gap between the writes
    for (int round = 0; round < 3; round++) begin
      logic [15:0] block;
      block      = ring_reg(2, 0);
      first_slot = env.ring_prod[2];
      for (int j = 0; j < 15; j++) env.submit(short_job(), 2, 1'b0);
      addrs.delete();
      values.delete();
      strobes.delete();
      expected.delete();
      for (int j = 1; j <= 15; j++) begin
        for (int repeat_count = $urandom_range(3, 1); repeat_count > 0; repeat_count--) begin
          addrs.push_back(block + ALC_RING_PROD);
          values.push_back(32'((first_slot + j) & 15));
          strobes.push_back(4'hF);
          expected.push_back(0);
        end
      end
      env.axil.lock.get();
      stream_writes(addrs, values, strobes, resps);
      env.axil.lock.put();
      expect_resps(resps, expected, "doorbell stream");
      env.wait_idle();
    end

    // Ring 1 disabled and enabled again while its descriptors are read. The
    // data of reads issued before a disable is dropped and read again.
    descriptor_bytes = env.ring_region[1].read_bytes;
    for (int round = 0; round < 8; round++) begin
      logic [15:0] block;
      block = ring_reg(1, 0);
      if (round >= 4) env.mem.set_random(70, 20, 400);
      for (int j = 0; j < 15; j++) env.submit(short_job(), 1, 1'b0);
      addrs    = '{block + ALC_RING_PROD};
      values   = '{32'(env.ring_prod[1])};
      strobes  = '{4'hF};
      expected = '{0};
      for (int toggle = 0; toggle < 2 + round % 3; toggle++) begin
        addrs.push_back(block + ALC_RING_CTRL);
        values.push_back(32'h0);
        addrs.push_back(block + ALC_RING_CTRL);
        values.push_back(32'h1);
        strobes.push_back(4'hF);
        strobes.push_back(4'hF);
        expected.push_back(0);
        expected.push_back(0);
      end
      env.axil.lock.get();
      if (round % 2 == 1) env.wait_cycles($urandom_range(40, 4));
      stream_writes(addrs[0:0], values[0:0], strobes[0:0], resps);
      expect_resps(resps, '{0}, "doorbell before the toggles");
      env.wait_cycles($urandom_range(30, 0));
      for (int i = 1; i < addrs.size(); i++) begin
        stream_writes(addrs[i:i], values[i:i], strobes[i:i], resps);
        expect_resps(resps, '{0}, "ring enable toggle");
        env.wait_cycles($urandom_range(round * 8, 0));
      end
      env.axil.lock.put();
      env.wait_idle();
    end
    restore_memory();
    tb_info($sformatf("%0d descriptor reads for 120 descriptors across the enable toggles",
                      (env.ring_region[1].read_bytes - descriptor_bytes) / 64));
  endtask

  // ==========================================================================
  // Descriptor read errors with more descriptors behind
  // ==========================================================================

  // The first failed descriptor halts the ring, and the data of the reads
  // behind it is dropped. The ring is then disabled or aborted.
  task test_regs_desc_halt();
    tb_profile   prof;
    tb_job       jobs[$];
    logic [15:0] block;
    logic [31:0] data;
    int          first_slot;
    int          waited;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    block = ring_reg(3, 0);
    for (int round = 0; round < 4; round++) begin
      first_slot = env.ring_prod[3];
      env.mem.err_read.push_back(env.ring_region[3]);
      for (int j = 0; j < 3; j++) begin
        jobs.push_back(short_job());
        if (j == 0) jobs[$].inject = ALC_ST_DESC_READ_ERR;
        env.submit(jobs[$], 3, j == 2);
      end
      env.submit(short_job(), 0);
      poll(block + ALC_RING_STATUS, 32'h2, 32'h2, 2000, data);
      waited = 0;
      while (env.sb.jobs.exists(jobs[0].tag) && waited < 20_000) begin
        env.wait_cycles(64);
        waited += 64;
      end
      env.wait_cycles(2000);
      env.axil.read_check(block + ALC_RING_CONS, 32'((first_slot + 1) & 15), 32'hFFFF);
      env.axil.read_check(block + ALC_RING_STATUS, 32'h2, 32'hA);
      for (int j = 1; j < 3; j++) begin
        if (!env.sb.jobs.exists(jobs[j].tag) || jobs[j].llr_region[0].read_bytes != 0) begin
          tb_error($sformatf("slot %0d behind a failed descriptor was not dropped", jobs[j].slot));
        end
      end
      env.mem.err_read.delete();

      if (round % 2 == 0) begin
        env.axil.write(block + ALC_RING_CTRL, 32'h0);
        env.axil.read_check(block + ALC_RING_STATUS, 32'h0, 32'h2);
        env.axil.write(block + ALC_RING_CTRL, 32'h1);
      end else begin
        env.axil.write(block + ALC_RING_CTRL, 32'h3);
        poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 400, data);
        for (int j = 1; j < 3; j++) env.sb.forget(jobs[j]);
        env.ring_prod[3] = (first_slot + 1) & 15;
        env.ring_doorbell(3);
        env.axil.write(block + ALC_RING_CTRL, 32'h1);
      end
      env.wait_idle();
      jobs.delete();
    end
  endtask

  // ==========================================================================
  // Validation with several causes at once
  // ==========================================================================

  // Each descriptor draws up to three faults of its own on top of a profile
  // that may carry one, and the first check that fails gives the status.
  // Unused addresses and reserved bits are spoiled as well, and must be
  // ignored.
  task test_regs_reject_order();
    tb_profile prof[ALC_NUM_PROFILES];
    int        counts[int];
    foreach (prof[p]) begin
      prof[p] = new();
      prof[p].set_dvb_rcs(48);
    end
    prof[1].mask_period[4] = 0;
    prof[1].mask_period[5] = 40;
    prof[2].crc_len        = 33;
    prof[4].period         = 0;
    prof[5].prologue       = 65;
    prof[6].p0             = 48;
    prof[7].circ_valid    &= ~(1 << (48 % 7));
    for (int p = 0; p < ALC_NUM_PROFILES; p++) env.program_profile(p, prof[p], p != 3);

    for (int j = 0; j < 160; j++) begin
      tb_job       job;
      logic [15:0] block;
      longint unsigned slot_addr;
      int          faults;
      int          r;
      job            = env.new_job((j % 4 == 0) ? 0 : $urandom_range(7, 0), 48);
      env.randomize_job(job);
      job.iterations = $urandom_range(2, 1);
      faults         = (j % 4 == 0) ? 0 : $urandom_range(3, 1);
      for (int f = 0; f < faults; f++) begin
        case ($urandom_range(11, 0))
          0: job.n_couples = ($urandom_range(1, 0) == 1) ? 47 : env.max_couples + 1;
          1: job.mask = $urandom_range(7, 6);
          2: job.mask = $urandom_range(5, 4);
          3: job.iterations = ($urandom_range(1, 0) == 1) ? 0 : $urandom_range(31, 17);
          4: job.replicas = ($urandom_range(1, 0) == 1) ? 0 : $urandom_range(7, 5);
          5: job.llr_width = ($urandom_range(1, 0) == 1) ? $urandom_range(3, 0)
                                                         : $urandom_range(15, 9);
          6: job.reenc_mode = 3;
          7: job.es_mode = $urandom_range(3, 2);
          8: job.dec_offset = 4 * $urandom_range(3, 1);
          9: job.llr_offset = 64'd1 << env.address_width;
          10: job.llr_offset = 8;
          default: begin
            job.reenc_mode = $urandom_range(2, 1);
            job.es_mode    = ALC_ES_OFF;
          end
        endcase
      end
      if (job.es_mode >= ALC_ES_CRC && faults == 0) job.es_mode = ALC_ES_STABLE;
      env.prepare(job);

      // unused addresses, then reserved descriptor bits
      r = job.replicas;
      for (int u = (r < 0) ? 0 : r; u < ALC_MAX_REPLICAS; u++) job.llr_addr[u] = 64'h3 + 16 * u;
      if (job.reenc_mode == ALC_REENC_OFF) job.code_addr = 64'hFFFF_FFFF_FFFF_FFF5;
      r = $urandom_range(ALC_NUM_RINGS - 1, 0);
      slot_addr = env.ring_base[r] + 64 * env.ring_prod[r];
      env.submit(job, r, 1'b0);
      env.mem.poke32(slot_addr, env.mem.peek32(slot_addr) |
                     ($urandom() & 32'hF808_8000));
      env.mem.poke32(slot_addr + 4, env.mem.peek32(slot_addr + 4) |
                     ($urandom() & 32'hFFFF_8000));
      env.mem.poke32(slot_addr + 12, $urandom());
      env.ring_doorbell(r);
      if (!counts.exists(job.exp_status)) counts[job.exp_status] = 0;
      counts[job.exp_status]++;
      if (j % 16 == 15) env.wait_idle();
    end
    env.wait_idle();
    foreach (counts[status]) begin
      tb_info($sformatf("status %02h: %0d descriptors", status, counts[status]));
    end
  endtask
