// ============================================================================
// tb_dma_pkg.sv : alc_dma testbench clients, memory model and checks
// ============================================================================

package tb_dma_pkg;

  import alc_pkg::*;

  localparam int unsigned NumIds    = 1 << ALC_ID_W;
  localparam int unsigned BeatBytes = ALC_DATA_W / 8;
  localparam logic [1:0] RespOkay   = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // Bursts a read client may have in flight while it leaves a beat untaken,
  // and the reorder slots beside the AXI read limit (unit interfaces, 2).
  localparam int unsigned HoldBursts  = 4;
  localparam int unsigned ClientSlots = 16;

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  int unsigned error_count = 0;

  function automatic void tb_error(string msg);
    error_count++;
    if (error_count <= 20) begin
      $display("ERROR: %s", msg);
    end
  endfunction

  // ==========================================================================
  // Random numbers and hashes
  // ==========================================================================

  function automatic longint unsigned mix64(longint unsigned x);
    x = x + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = mix64(seed);
    endfunction

    function longint unsigned next();
      state = mix64(state);
      return state;
    endfunction

    function int unsigned below(int unsigned bound);
      return int'(next() % longint'(bound));
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + below(hi - lo + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Memory contents and injected errors, all functions of the address
  // ==========================================================================

  function automatic logic [ALC_DATA_W-1:0] mem_word(longint unsigned addr);
    return {mix64(addr ^ 64'h1111), mix64(addr ^ 64'h2222)};
  endfunction

  // Reads and writes hash the address with their own salt, so one address
  // can fail on a read and pass on a write.
  localparam longint unsigned ReadSalt  = 64'h5EAD;
  localparam longint unsigned WriteSalt = 64'hB0B0;

  function automatic logic [1:0] mem_resp(longint unsigned addr, longint unsigned salt,
                                          int unsigned permille);
    longint unsigned h;
    h = mix64(addr ^ salt);
    if (h % 1000 >= longint'(permille)) begin
      return RespOkay;
    end
    return h[20] ? RespDecErr : RespSlvErr;
  endfunction

  // A write beat carries its own address, client, burst number and a check
  // field, so the memory model can verify placement and order on its own.
  function automatic logic [ALC_DATA_W-1:0] write_word(longint unsigned addr, int unsigned id,
                                                       int unsigned seq);
    longint unsigned check;
    check = mix64(addr ^ (longint'(id) << 48) ^ (longint'(seq) << 32));
    return {addr[47:0], id[7:0], seq[15:0], check[55:0]};
  endfunction

  // ==========================================================================
  // Settings shared by clients and memory
  // ==========================================================================

  class tb_cfg;
    int unsigned addr_width      = 40;
    int unsigned lat_min         = 1;
    int unsigned lat_max         = 300;
    int unsigned ar_ready_pct    = 100;
    int unsigned aw_ready_pct    = 100;
    int unsigned w_ready_pct     = 100;
    int unsigned r_valid_pct     = 100;
    int unsigned b_valid_pct     = 100;
    bit          reorder         = 1'b1;
    int unsigned rd_err_permille = 0;
    int unsigned wr_err_permille = 0;
    bit          wr_gaps         = 1'b0;
  endclass

  // ==========================================================================
  // One burst as the memory model and the clients track it
  // ==========================================================================

  class tb_burst;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     seq;
    longint          ready_at;
    int unsigned     beat;

    function new(int unsigned id, longint unsigned addr, int unsigned len, int unsigned seq);
      this.id       = id;
      this.addr     = addr;
      this.len      = len;
      this.seq      = seq;
      this.ready_at = 0;
      this.beat     = 0;
    endfunction

    function longint unsigned beat_addr(int unsigned index);
      return addr + longint'(index) * BeatBytes;
    endfunction
  endclass

  // ==========================================================================
  // AXI4 subordinate memory model
  // ==========================================================================

  // W beat waiting for its AW: data, strobes and last
  typedef logic [ALC_DATA_W+ALC_STRB_W:0] w_entry_t;

  class tb_axi_mem;
    tb_cfg                            cfg;
    tb_rng                            rng;

    // sampled manager outputs
    logic                             arvalid;
    logic            [  ALC_ID_W-1:0] arid;
    longint unsigned                  araddr;
    logic            [           7:0] arlen;
    logic            [           2:0] arsize;
    logic            [           1:0] arburst;
    logic            [           3:0] arcache;
    logic            [           2:0] arprot;
    logic                             rready;
    logic                             awvalid;
    logic            [  ALC_ID_W-1:0] awid;
    longint unsigned                  awaddr;
    logic            [           7:0] awlen;
    logic            [           2:0] awsize;
    logic            [           1:0] awburst;
    logic            [           3:0] awcache;
    logic            [           2:0] awprot;
    logic                             wvalid;
    logic            [ALC_DATA_W-1:0] wdata;
    logic            [ALC_STRB_W-1:0] wstrb;
    logic                             wlast;
    logic                             bready;

    // driven subordinate outputs
    logic                             arready;
    logic                             awready;
    logic                             wready;
    logic                             rvalid;
    logic            [  ALC_ID_W-1:0] rid;
    logic            [ALC_DATA_W-1:0] rdata;
    logic            [           1:0] rresp;
    logic                             rlast;
    logic                             bvalid;
    logic            [  ALC_ID_W-1:0] bid;
    logic            [           1:0] bresp;

    // bursts in flight
    tb_burst                          rd_q               [NumIds] [$];
    tb_burst                          aw_q               [     $];
    w_entry_t                         w_q                [     $];
    tb_burst                          b_q                [NumIds] [$];
    int unsigned                      w_seq              [NumIds];
    int                               r_current;
    bit                               w_open;

    // data as written, and the number of writes, per beat address
    logic            [ALC_DATA_W-1:0] stored             [longint unsigned];
    int unsigned                      stored_writes      [longint unsigned];

    // statistics
    int unsigned                      rd_outstanding;
    int unsigned                      wr_outstanding;
    int unsigned                      rd_outstanding_max;
    int unsigned                      wr_outstanding_max;
    longint                           r_beats;
    longint                           r_beats_id         [NumIds];
    longint                           w_beats;
    longint                           w_early;
    longint                           w_gap_cycles;
    longint                           b_count;

    function new(tb_cfg cfg, longint unsigned seed);
      this.cfg = cfg;
      rng      = new(seed);
      reset();
    endfunction

    function void reset();
      arready = 1'b0;
      awready = 1'b0;
      wready  = 1'b0;
      rvalid  = 1'b0;
      rid     = '0;
      rdata   = '0;
      rresp   = '0;
      rlast   = 1'b0;
      bvalid  = 1'b0;
      bid     = '0;
      bresp   = '0;
      foreach (rd_q[i]) rd_q[i].delete();
      foreach (b_q[i]) b_q[i].delete();
      aw_q.delete();
      w_q.delete();
      foreach (w_seq[i]) w_seq[i] = 0;
      foreach (r_beats_id[i]) r_beats_id[i] = 0;
      r_current          = -1;
      w_open             = 1'b0;
      rd_outstanding     = 0;
      wr_outstanding     = 0;
      rd_outstanding_max = 0;
      wr_outstanding_max = 0;
      r_beats            = 0;
      w_beats            = 0;
      w_early            = 0;
      w_gap_cycles       = 0;
      b_count            = 0;
      stored.delete();
      stored_writes.delete();
    endfunction

    function int unsigned latency();
      return rng.range(cfg.lat_min, cfg.lat_max);
    endfunction

    function void check_attrs(string chan, longint unsigned addr, logic [7:0] len, logic [2:0] size,
                              logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
      if (size != 3'd4 || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000) begin
        tb_error(
            $sformatf(
            "%s attributes size %0d burst %0d cache %0d prot %0d", chan, size, burst, cache, prot));
      end
      if (len > 8'd15) begin
        tb_error($sformatf("%s length %0d above 16 beats", chan, len));
      end
      if (addr[3:0] != 4'd0) begin
        tb_error($sformatf("%s address %h not aligned", chan, addr));
      end
      if ((addr & 64'hFFF) + (longint'(len) + 1) * BeatBytes > 4096) begin
        tb_error($sformatf("%s burst at %h length %0d crosses 4 KB", chan, addr, len));
      end
    endfunction

    // ------------------------------------------------------------------------
    // One clock edge: take the handshakes, then choose the next outputs
    // ------------------------------------------------------------------------

    function void step(longint now);
      tb_burst burst;

      // AR
      if (arvalid && arready) begin
        check_attrs("AR", araddr, arlen, arsize, arburst, arcache, arprot);
        burst          = new(int'(arid), araddr, int'(arlen), 0);
        burst.ready_at = now + longint'(latency());
        rd_q[arid].push_back(burst);
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
        if (rd_outstanding > ALC_MAX_RD_OUT) begin
          tb_error($sformatf("%0d reads outstanding", rd_outstanding));
        end
      end

      // R
      if (rvalid && !rready) begin
        tb_error("RREADY low with RVALID high");
      end
      if (rvalid && rready) begin
        burst = rd_q[rid][0];
        r_beats++;
        r_beats_id[rid]++;
        burst.beat++;
        if (burst.beat > burst.len) begin
          void'(rd_q[rid].pop_front());
          rd_outstanding--;
          r_current = -1;
        end
      end

      // AW
      if (awvalid && awready) begin
        check_attrs("AW", awaddr, awlen, awsize, awburst, awcache, awprot);
        burst = new(int'(awid), awaddr, int'(awlen), w_seq[awid]);
        w_seq[awid]++;
        aw_q.push_back(burst);
        wr_outstanding++;
        if (wr_outstanding > wr_outstanding_max) wr_outstanding_max = wr_outstanding;
        if (wr_outstanding > ALC_MAX_WR_OUT) begin
          tb_error($sformatf("%0d writes outstanding", wr_outstanding));
        end
      end

      // W, matched to the AWs in order, possibly ahead of its AW. A gap
      // inside a W burst is legal AXI and is expected only where clients
      // leave gaps.
      if (w_open && !wvalid) begin
        w_gap_cycles++;
        if (!cfg.wr_gaps) tb_error("gap inside a W burst");
      end
      if (wvalid && wready) begin
        w_q.push_back({wdata, wstrb, wlast});
        w_beats++;
        w_open = !wlast;
        if (aw_q.size() == 0) w_early++;
      end
      while (w_q.size() != 0 && aw_q.size() != 0) begin
        check_write_beat(now, w_q.pop_front());
      end

      // B
      if (bvalid && !bready) begin
        tb_error("BREADY low with BVALID high");
      end
      if (bvalid && bready) begin
        void'(b_q[bid].pop_front());
        wr_outstanding--;
        b_count++;
      end

      // next ready outputs
      arready = rng.chance(cfg.ar_ready_pct);
      awready = rng.chance(cfg.aw_ready_pct);
      wready  = rng.chance(cfg.w_ready_pct);

      // next R beat
      if (!(rvalid && !rready)) begin
        rvalid = 1'b0;
        if (rng.chance(cfg.r_valid_pct)) begin
          int id;
          id = pick(1'b0, now);
          if (id >= 0) begin
            longint unsigned addr;
            burst     = rd_q[id][0];
            addr      = burst.beat_addr(burst.beat);
            r_current = id;
            rvalid    = 1'b1;
            rid       = ALC_ID_W'(id);
            rresp     = mem_resp(addr, ReadSalt, cfg.rd_err_permille);
            rdata     = (rresp == RespOkay) ? mem_word(addr) : ~mem_word(addr);
            rlast     = (burst.beat == burst.len);
          end
        end
      end

      // next B response
      if (!(bvalid && !bready)) begin
        bvalid = 1'b0;
        if (rng.chance(cfg.b_valid_pct)) begin
          int id;
          id = pick(1'b1, now);
          if (id >= 0) begin
            burst  = b_q[id][0];
            bvalid = 1'b1;
            bid    = ALC_ID_W'(id);
            bresp  = mem_resp(burst.addr, WriteSalt, cfg.wr_err_permille);
          end
        end
      end
    endfunction

    function void check_write_beat(longint now, w_entry_t beat);
      tb_burst                  burst;
      logic    [ALC_DATA_W-1:0] data;
      logic    [ALC_STRB_W-1:0] strb;
      logic                     last;
      logic    [ALC_DATA_W-1:0] expect_data;
      longint unsigned          addr;
      {data, strb, last} = beat;
      burst = aw_q[0];
      addr = burst.beat_addr(burst.beat) & ((64'd1 << cfg.addr_width) - 1);
      expect_data = write_word(addr, burst.id, burst.seq);
      stored[addr] = data;
      if (stored_writes.exists(addr)) begin
        stored_writes[addr]++;
      end else begin
        stored_writes[addr] = 1;
      end
      if (data !== expect_data) begin
        tb_error($sformatf(
                 "W data id %0d burst %0d beat %0d: got %h expected %h",
                 burst.id,
                 burst.seq,
                 burst.beat,
                 data,
                 expect_data
                 ));
      end
      if (strb !== '1) begin
        tb_error($sformatf("W strobes %h", strb));
      end
      if (last !== (burst.beat == burst.len)) begin
        tb_error($sformatf("WLAST %0d at beat %0d of %0d", last, burst.beat, burst.len + 1));
      end
      burst.beat++;
      if (burst.beat > burst.len) begin
        void'(aw_q.pop_front());
        burst.ready_at = now + longint'(latency());
        b_q[burst.id].push_back(burst);
      end
    endfunction

    // Data of different IDs interleaves beat by beat when reordering is on,
    // otherwise the oldest ready burst goes first and a read burst runs to
    // its end.
    function int pick(bit write, longint now);
      int     candidates[$];
      int     oldest;
      longint oldest_at;
      oldest    = -1;
      oldest_at = 0;
      for (int id = 0; id < NumIds; id++) begin
        tb_burst head;
        head = null;
        if (write && b_q[id].size() != 0) head = b_q[id][0];
        if (!write && rd_q[id].size() != 0) head = rd_q[id][0];
        if (head != null && head.ready_at <= now) begin
          candidates.push_back(id);
          if (oldest < 0 || head.ready_at < oldest_at) begin
            oldest    = id;
            oldest_at = head.ready_at;
          end
        end
      end
      if (candidates.size() == 0) return -1;
      if (!write && r_current >= 0 && rd_q[r_current].size() != 0 &&
          (!cfg.reorder || rng.chance(60))) begin
        return r_current;
      end
      if (!cfg.reorder) return oldest;
      return candidates[rng.below(candidates.size())];
    endfunction

    function bit idle();
      return rd_outstanding == 0 && wr_outstanding == 0 && aw_q.size() == 0 && w_q.size() == 0;
    endfunction
  endclass

  // ==========================================================================
  // Memory client with its own reads, writes and checks
  // ==========================================================================

  class tb_client;
    int unsigned  id;
    tb_cfg        cfg;
    tb_rng        rng;

    // traffic settings
    int unsigned  rd_total;
    int unsigned  wr_total;
    int unsigned  rd_req_pct;
    int unsigned  wr_req_pct;
    int unsigned  rd_ready_pct;
    int unsigned  rd_interval;
    int unsigned  wr_first_delay;
    int unsigned  wr_gap_pct;
    int unsigned  wr_gap_max;
    bit           full_bursts;
    bit           stall;

    // sampled DUT outputs
    logic         rd_req_ready;
    logic         rd_valid;
    alc_rd_beat_t rd_beat;
    logic         wr_req_ready;
    logic         wr_ready;
    logic         wr_rsp_valid;
    logic         wr_rsp_err;

    // driven client outputs
    logic         rd_req_valid;
    alc_mem_req_t rd_req;
    logic         rd_ready;
    logic         wr_req_valid;
    alc_mem_req_t wr_req;
    logic         wr_valid;
    alc_wr_beat_t wr_beat;

    // progress
    tb_burst      rd_expect    [$];
    tb_burst      wr_expect    [$];
    tb_burst      wr_answered  [$];
    tb_burst      wr_current;
    int unsigned  rd_issued;
    int unsigned  rd_done;
    int unsigned  rd_wait;
    int unsigned  wr_issued;
    int unsigned  wr_done;
    int unsigned  wr_wait;
    longint       rd_beats;
    longint       rd_errors;
    longint       wr_errors;
    longint       wr_beats;
    longint       wr_gaps;

    function new(int unsigned id, tb_cfg cfg, longint unsigned seed);
      this.id        = id;
      this.cfg       = cfg;
      rng            = new(seed ^ (longint'(id) << 40));
      rd_total       = 0;
      wr_total       = 0;
      rd_req_pct     = 50;
      wr_req_pct     = 50;
      rd_ready_pct   = 100;
      rd_interval    = 0;
      wr_first_delay = 0;
      wr_gap_pct     = 0;
      wr_gap_max     = 1;
      full_bursts    = 1'b0;
      stall          = 1'b0;
      reset();
    endfunction

    function void reset();
      rd_req_valid = 1'b0;
      rd_req       = '0;
      rd_ready     = 1'b0;
      wr_req_valid = 1'b0;
      wr_req       = '0;
      wr_valid     = 1'b0;
      wr_beat      = '0;
      rd_expect.delete();
      wr_expect.delete();
      wr_answered.delete();
      wr_current = null;
      rd_issued  = 0;
      rd_done    = 0;
      rd_wait    = 0;
      wr_issued  = 0;
      wr_done    = 0;
      wr_wait    = 0;
      rd_beats   = 0;
      rd_errors  = 0;
      wr_errors  = 0;
      wr_beats   = 0;
      wr_gaps    = 0;
    endfunction

    // new totals on top of what has been done
    function void add_work(int unsigned reads, int unsigned writes);
      rd_total += reads;
      wr_total += writes;
    endfunction

    // stop at the bursts already issued or offered
    function void stop();
      rd_total = rd_issued + (rd_req_valid ? 1 : 0);
      wr_total = wr_issued + (wr_req_valid ? 1 : 0);
    endfunction

    // a burst under way whose next beat is held back
    function bit in_gap();
      return wr_current != null && wr_current.beat != 0 && !wr_valid;
    endfunction

    function bit done();
      return rd_done == rd_total && wr_done == wr_total && rd_expect.size() == 0 &&
             wr_expect.size() == 0 && !wr_valid;
    endfunction

    // random burst that stays inside its 4 KB page and the address width
    function alc_mem_req_t random_req();
      alc_mem_req_t    req;
      longint unsigned addr;
      int unsigned     len;
      int unsigned     room;
      addr = rng.next() & ((64'd1 << cfg.addr_width) - 1) & ~64'hF;
      if (full_bursts) begin
        addr = addr & ~64'hFF;
        len  = 15;
      end else begin
        len  = rng.below(16);
        room = (4096 - int'(addr & 64'hFFF)) / BeatBytes;
        if (len > room - 1) len = room - 1;
      end
      req.addr = ALC_ADDR_W'(addr);
      req.len  = ALC_LEN_W'(len);
      return req;
    endfunction

    // ------------------------------------------------------------------------
    // One clock edge
    // ------------------------------------------------------------------------

    function void step();
      tb_burst burst;

      // read request taken
      if (rd_req_valid && rd_req_ready) begin
        burst = new(id, longint'(rd_req.addr), int'(rd_req.len), rd_issued);
        rd_expect.push_back(burst);
        rd_issued++;
        rd_req_valid = 1'b0;
      end

      // read beat taken
      if (rd_valid && rd_ready) begin
        if (rd_expect.size() == 0) begin
          tb_error($sformatf("client %0d: read beat with no request", id));
        end else begin
          longint unsigned       addr;
          logic            [1:0] resp;
          burst = rd_expect[0];
          addr  = burst.beat_addr(burst.beat);
          resp  = mem_resp(addr, ReadSalt, cfg.rd_err_permille);
          rd_beats++;
          if (rd_beat.err !== (resp != RespOkay)) begin
            tb_error($sformatf(
                     "client %0d: burst %0d beat %0d err %0d expected %0d",
                     id,
                     burst.seq,
                     burst.beat,
                     rd_beat.err,
                     resp != RespOkay
                     ));
          end
          if (resp == RespOkay && rd_beat.data !== mem_word(addr)) begin
            tb_error($sformatf(
                     "client %0d: burst %0d beat %0d at %h data %h expected %h",
                     id,
                     burst.seq,
                     burst.beat,
                     addr,
                     rd_beat.data,
                     mem_word(
                         addr
                     )
                     ));
          end
          if (resp != RespOkay) rd_errors++;
          if (rd_beat.last !== (burst.beat == burst.len)) begin
            tb_error($sformatf(
                     "client %0d: burst %0d last %0d at beat %0d of %0d",
                     id,
                     burst.seq,
                     rd_beat.last,
                     burst.beat,
                     burst.len + 1
                     ));
          end
          burst.beat++;
          if (burst.beat > burst.len) begin
            void'(rd_expect.pop_front());
            rd_done++;
          end
        end
      end

      // write request taken, first beat follows
      if (wr_req_valid && wr_req_ready) begin
        burst = new(id, longint'(wr_req.addr), int'(wr_req.len), wr_issued);
        wr_expect.push_back(burst);
        wr_current = burst;
        wr_issued++;
        wr_req_valid = 1'b0;
        wr_wait      = wr_first_delay;
      end else if (wr_current != null && !wr_valid) begin
        if (wr_wait != 0) wr_wait--;
        if (wr_current.beat != 0) wr_gaps++;
      end else if (wr_valid && wr_ready) begin
        wr_beats++;
        wr_current.beat++;
        if (wr_current.beat > wr_current.len) begin
          wr_valid   = 1'b0;
          wr_current = null;
        end else if (wr_gap_pct != 0 && rng.chance(wr_gap_pct)) begin
          // A beat must not be taken while wr_valid is low, so the data of
          // a gap is the complement of the next beat and fails every check.
          wr_valid     = 1'b0;
          wr_wait      = rng.range(1, wr_gap_max);
          wr_beat.data = ~write_word(wr_current.beat_addr(wr_current.beat), id, wr_current.seq);
        end else begin
          wr_beat.data = write_word(wr_current.beat_addr(wr_current.beat), id, wr_current.seq);
          wr_beat.last = (wr_current.beat == wr_current.len);
        end
      end

      // next beat, offered once the first-beat delay or the gap has run out
      if (wr_current != null && !wr_valid && wr_wait == 0) begin
        wr_valid     = 1'b1;
        wr_beat.data = write_word(wr_current.beat_addr(wr_current.beat), id, wr_current.seq);
        wr_beat.last = (wr_current.beat == wr_current.len);
      end

      // write response
      if (wr_rsp_valid) begin
        if (wr_expect.size() == 0) begin
          tb_error($sformatf("client %0d: write response with no burst", id));
        end else begin
          logic [1:0] resp;
          burst = wr_expect.pop_front();
          resp  = mem_resp(burst.addr, WriteSalt, cfg.wr_err_permille);
          if (wr_rsp_err !== (resp != RespOkay)) begin
            tb_error($sformatf(
                     "client %0d: write %0d err %0d expected %0d",
                     id,
                     burst.seq,
                     wr_rsp_err,
                     resp != RespOkay
                     ));
          end
          if (resp != RespOkay) wr_errors++;
          if (burst.beat <= burst.len) begin
            tb_error($sformatf("client %0d: write %0d answered before its data", id, burst.seq));
          end
          wr_answered.push_back(burst);
          wr_done++;
        end
      end

      // next requests, at most one every rd_interval cycles when it is set
      if (rd_wait != 0) rd_wait--;
      if (!rd_req_valid && rd_issued < rd_total && rd_wait == 0 && rng.chance(rd_req_pct)) begin
        rd_req_valid = 1'b1;
        rd_req       = random_req();
        rd_wait      = rd_interval;
      end
      if (!wr_req_valid && wr_current == null && wr_issued < wr_total && rng.chance(
              wr_req_pct
          )) begin
        wr_req_valid = 1'b1;
        wr_req       = random_req();
      end
      // a beat may be left untaken only within the hold rule
      rd_ready = (!stall && rng.chance(rd_ready_pct)) || rd_expect.size() > HoldBursts;
    endfunction
  endclass

endpackage
