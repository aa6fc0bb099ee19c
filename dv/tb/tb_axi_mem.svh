// ============================================================================
// tb_axi_mem.svh : AXI4 memory subordinate with protocol checks
// ============================================================================

// ============================================================================
// Address region with access counters
// ============================================================================

class tb_region;

  string           name;
  longint unsigned lo;
  longint unsigned hi;
  bit              can_read;
  bit              can_write;
  bit              forbidden;
  int              read_bytes;
  int              write_bytes;
  int              requested_bytes;
  int              open_writes;
  int              read_id;
  longint          first_read;
  longint          last_read;
  longint          first_write;
  longint          last_write;

  function new(string name, longint unsigned lo, longint unsigned bytes, bit can_read,
               bit can_write);
    this.name            = name;
    this.lo              = lo;
    this.hi              = lo + bytes;
    this.can_read        = can_read;
    this.can_write       = can_write;
    this.forbidden       = 1'b0;
    this.read_bytes      = 0;
    this.write_bytes     = 0;
    this.requested_bytes = 0;
    this.open_writes     = 0;
    this.read_id         = -1;
    this.first_read      = -1;
    this.last_read       = -1;
    this.first_write     = -1;
    this.last_write      = -1;
  endfunction

  function bit holds(longint unsigned addr);
    return addr >= lo && addr < hi;
  endfunction

endclass

typedef struct {
  logic [127:0]    data;
  logic [15:0]     strb;
  logic            last;
} tb_wbeat_t;

typedef struct {
  int              id;
  longint unsigned addr;
  int              beats;
  longint          due;
  longint          order;
  bit              err;
} tb_burst_t;

class tb_axi_mem;

  localparam int W_BUFFER_BEATS = 32;

  virtual tb_axi_if #(.ADDR_WIDTH(TB_ADDR_WIDTH)) vif;
  virtual tb_clk_if                                cif;

  byte unsigned    mem[longint unsigned];
  byte unsigned    uncommitted[longint unsigned];

  // ==========================================================================
  // Timing and error knobs
  // ==========================================================================

  int              lat_min      = 4;
  int              lat_max      = 120;
  int              fixed_lat    = 0;
  int              b_lat_min    = 0;
  int              b_lat_max    = 0;
  int              aw_ready_pct = 70;
  int              w_ready_pct  = 70;
  int              ar_ready_pct = 70;
  int              r_gap_pct    = 20;
  int              b_gap_pct    = 20;
  bit              reorder      = 1'b1;
  bit              interleave   = 1'b0;
  int              stall_max    = 0;
  int              stall_permil = 0;
  int              b_hold       = 0;
  int              b_hold_max   = 0;
  int              err_resp     = 2;
  bit              keep_failed  = 1'b0;
  bit              commit_at_b  = 1'b0;

  tb_region        regions[$];
  tb_region        err_read[$];
  tb_region        err_write[$];
  tb_region        err_read_beat[$];

  // ==========================================================================
  // Burst state
  // ==========================================================================

  tb_burst_t       rd_q[ALC_NUM_CLIENTS][$];
  tb_burst_t       aw_q[$];
  tb_wbeat_t       w_q[$];
  tb_burst_t       b_q[ALC_NUM_CLIENTS][$];
  int              rd_outstanding;
  int              wr_outstanding;
  int              rd_peak;
  int              wr_peak;
  longint          order_count;
  longint          rd_beats;
  longint          rd_bursts;
  longint          rd_pending_sum;
  longint          wr_beats;
  longint          w_early;
  int              w_beat;
  int              rd_beat[ALC_NUM_CLIENTS];
  int              ar_stall;
  int              r_stall;
  int              aw_stall;
  int              w_stall;
  int              b_stall;
  longint          rd_err_beats;
  longint          rd_mixed_beats;
  tb_burst_t       w_failed[$];

  function new(virtual tb_axi_if #(.ADDR_WIDTH(TB_ADDR_WIDTH)) vif, virtual tb_clk_if cif);
    this.vif = vif;
    this.cif = cif;
    clear();
  endfunction

  function void clear();
    foreach (rd_q[i]) rd_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    aw_q.delete();
    w_q.delete();
    rd_outstanding = 0;
    wr_outstanding = 0;
    w_beat         = 0;
    foreach (rd_beat[i]) rd_beat[i] = 0;
  endfunction

  function void set_fixed(int latency);
    fixed_lat    = latency;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    ar_ready_pct = 100;
    r_gap_pct    = 0;
    b_gap_pct    = 0;
    reorder      = 1'b0;
  endfunction

  function void set_random(int ready_pct, int gap_pct, int latency_max);
    fixed_lat    = 0;
    lat_max      = latency_max;
    aw_ready_pct = ready_pct;
    w_ready_pct  = ready_pct;
    ar_ready_pct = ready_pct;
    r_gap_pct    = gap_pct;
    b_gap_pct    = gap_pct;
    reorder      = 1'b1;
  endfunction

  // ==========================================================================
  // Backdoor access
  // ==========================================================================

  // Unwritten bytes read as an address hash, so that a stray read of padding
  // returns data the decoder must ignore rather than zero.
  function byte unsigned peek(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return byte'((addr * 37) ^ (addr >> 7) ^ 8'h5A);
  endfunction

  function void poke(longint unsigned addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function int unsigned peek32(longint unsigned addr);
    return {peek(addr + 3), peek(addr + 2), peek(addr + 1), peek(addr)};
  endfunction

  function void poke32(longint unsigned addr, int unsigned value);
    for (int i = 0; i < 4; i++) mem[addr+i] = byte'(value >> (8 * i));
  endfunction

  function void add_region(tb_region region);
    regions.push_back(region);
  endfunction

  function void remove_region(tb_region region);
    foreach (regions[i]) begin
      if (regions[i] == region) begin
        regions.delete(i);
        return;
      end
    end
  endfunction

  function tb_region find_region(longint unsigned addr);
    foreach (regions[i]) if (regions[i].holds(addr)) return regions[i];
    return null;
  endfunction

  function bit in_error(ref tb_region list[$], longint unsigned addr, int beats);
    foreach (list[i]) begin
      if (addr < list[i].hi && addr + 16 * beats > list[i].lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  function longint latency();
    if (fixed_lat != 0) return fixed_lat;
    return $urandom_range(lat_max, lat_min);
  endfunction

  // last beat to write response, slowed apart from reads when b_lat_max is set
  function longint write_latency();
    if (b_lat_max == 0) return latency();
    return $urandom_range(b_lat_max, b_lat_min);
  endfunction

  // Long stalls are drawn only when stall_max is set, so that the random
  // sequence of the other knobs stays as it was without them.
  function bit stall_step(ref int count);
    if (stall_max == 0) return 1'b0;
    if (count > 0) begin
      count--;
      return 1'b1;
    end
    if ($urandom_range(999, 0) < stall_permil) begin
      count = $urandom_range(stall_max, 1);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function logic [1:0] read_resp(bit burst_err, longint unsigned addr);
    int one_beat;
    one_beat = 1;
    if (burst_err || (err_read_beat.size() != 0 && in_error(err_read_beat, addr, one_beat))) begin
      rd_err_beats++;
      return 2'(err_resp);
    end
    return 2'd0;
  endfunction

  // ==========================================================================
  // Request checks
  // ==========================================================================

  function void check_request(string kind, longint unsigned addr, int len, int size, int burst,
                              int cache, int prot);
    if (burst != 1) tb_error($sformatf("%s burst type %0d, not INCR", kind, burst));
    if (size != 4) tb_error($sformatf("%s size %0d, not 16 bytes", kind, size));
    if (len > 15) tb_error($sformatf("%s len %0d above 15", kind, len));
    if (addr[3:0] != 0) tb_error($sformatf("%s address %h not 16-byte aligned", kind, addr));
    if ((addr & 64'hFFF) + 16 * (len + 1) > 4096) begin
      tb_error($sformatf("%s at %h len %0d crosses 4 KB", kind, addr, len));
    end
    if (cache != 3) tb_error($sformatf("%s cache %0d, not 3", kind, cache));
    if (prot != 0) tb_error($sformatf("%s prot %0d, not 0", kind, prot));
  endfunction

  // ==========================================================================
  // Channel processes
  // ==========================================================================

  task run();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bvalid  <= 1'b0;
    fork
      ar_loop();
      r_loop();
      aw_loop();
      w_loop();
      b_loop();
    join_none
  endtask

  task ar_loop();
    tb_burst_t burst;
    tb_region  region;
    tb_seed_process("mem ar");
    forever begin
      @(posedge vif.clk_i);
      if (!cif.rst_n) begin
        foreach (rd_q[i]) rd_q[i].delete();
        rd_outstanding = 0;
        vif.arready <= 1'b0;
        continue;
      end

      rd_pending_sum += rd_outstanding;
      if (vif.arvalid && vif.arready) begin
        rd_bursts++;
        burst.id    = int'(vif.arid);
        burst.addr  = longint'(vif.araddr);
        if (burst.id >= ALC_NUM_CLIENTS) begin
          tb_error($sformatf("AR id %0d beyond the last client", burst.id));
          burst.id = 0;
        end
        burst.beats = int'(vif.arlen) + 1;
        burst.due   = cif.cycle + latency();
        burst.order = order_count++;
        burst.err   = in_error(err_read, burst.addr, burst.beats);
        check_request("AR", burst.addr, int'(vif.arlen), int'(vif.arsize), int'(vif.arburst),
                      int'(vif.arcache), int'(vif.arprot));
        for (int i = 0; i < burst.beats; i++) begin
          region = find_region(burst.addr + 16 * i);
          if (region == null || !region.can_read) begin
            tb_error($sformatf("AR id %0d reads %h outside every readable buffer", burst.id,
                               burst.addr + 16 * i));
            break;
          end
          region.requested_bytes += 16;
          if (region.forbidden) begin
            tb_error($sformatf("AR id %0d reads %s of a rejected job", burst.id, region.name));
          end
          if (region.read_id < 0) region.read_id = burst.id;
          else if (region.read_id != burst.id) begin
            tb_error($sformatf("%s read by ids %0d and %0d", region.name, region.read_id,
                               burst.id));
          end
        end
        rd_outstanding++;
        if (rd_outstanding > rd_peak) rd_peak = rd_outstanding;
        if (rd_outstanding > ALC_MAX_RD_OUT) begin
          tb_error($sformatf("%0d read bursts outstanding", rd_outstanding));
        end
        rd_q[burst.id].push_back(burst);
      end

      vif.arready <= !stall_step(ar_stall) && ($urandom_range(99, 0) < ar_ready_pct);
    end
  endtask

  task r_loop();
    tb_burst_t       current;
    bit              active;
    int              beat;
    int              pick;
    longint          oldest;
    longint unsigned addr;
    logic [127:0]    data;
    tb_region        region;
    tb_seed_process("mem r");
    active = 1'b0;
    beat   = 0;
    forever begin
      @(posedge vif.clk_i);
      if (!cif.rst_n) begin
        active = 1'b0;
        foreach (rd_beat[i]) rd_beat[i] = 0;
        vif.rvalid <= 1'b0;
        continue;
      end

      if (vif.rvalid && !vif.rready) tb_error("RREADY low while RVALID is high");
      if (interleave) begin
        r_interleaved();
        continue;
      end

      // beat taken
      if (vif.rvalid && vif.rready) begin
        addr   = current.addr + 16 * beat;
        region = find_region(addr);
        if (region != null) begin
          region.read_bytes += 16;
          if (region.first_read < 0) region.first_read = cif.cycle;
          region.last_read = cif.cycle;
        end
        rd_beats++;
        beat++;
        if (beat == current.beats) begin
          active = 1'b0;
          rd_outstanding--;
        end
      end

      // keep an offered beat until it is taken
      if (vif.rvalid && !vif.rready) continue;

      if (!active) begin
        pick   = -1;
        oldest = -1;
        foreach (rd_q[i]) begin
          if (rd_q[i].size() == 0 || rd_q[i][0].due > cif.cycle) continue;
          if (reorder) begin
            if (pick < 0 || $urandom_range(1, 0) == 1) pick = i;
          end else if (oldest < 0 || rd_q[i][0].order < oldest) begin
            pick   = i;
            oldest = rd_q[i][0].order;
          end
        end
        if (pick >= 0) begin
          current = rd_q[pick].pop_front();
          active  = 1'b1;
          beat    = 0;
        end
      end

      if (active && !stall_step(r_stall) && $urandom_range(99, 0) >= r_gap_pct) begin
        addr = current.addr + 16 * beat;
        for (int i = 0; i < 16; i++) data[8*i+:8] = peek(addr + i);
        vif.rvalid <= 1'b1;
        vif.rid    <= 5'(current.id);
        vif.rdata  <= data;
        vif.rresp  <= read_resp(current.err, addr);
        vif.rlast  <= (beat == current.beats - 1);
      end else begin
        vif.rvalid <= 1'b0;
      end
    end
  endtask

  // Beats of bursts of different IDs are mixed beat by beat, as AXI4 allows.
  // Each ID keeps its head burst in rd_q while it is served.
  task r_interleaved();
    int              ready_ids[$];
    int              pick;
    longint unsigned addr;
    logic [127:0]    data;
    tb_region        region;
    if (vif.rvalid && vif.rready) begin
      pick   = int'(vif.rid);
      addr   = rd_q[pick][0].addr + 16 * rd_beat[pick];
      region = find_region(addr);
      if (region != null) begin
        region.read_bytes += 16;
        if (region.first_read < 0) region.first_read = cif.cycle;
        region.last_read = cif.cycle;
      end
      rd_beats++;
      rd_beat[pick]++;
      if (rd_beat[pick] == rd_q[pick][0].beats) begin
        void'(rd_q[pick].pop_front());
        rd_beat[pick] = 0;
        rd_outstanding--;
      end
    end
    if (vif.rvalid && !vif.rready) return;

    foreach (rd_q[i]) begin
      if (rd_q[i].size() != 0 && rd_q[i][0].due <= cif.cycle) ready_ids.push_back(i);
    end
    if (ready_ids.size() == 0 || stall_step(r_stall) || $urandom_range(99, 0) < r_gap_pct) begin
      vif.rvalid <= 1'b0;
      return;
    end
    pick = ready_ids[$urandom_range(ready_ids.size() - 1, 0)];
    foreach (rd_beat[i]) if (i != pick && rd_beat[i] != 0) rd_mixed_beats++;
    addr = rd_q[pick][0].addr + 16 * rd_beat[pick];
    for (int i = 0; i < 16; i++) data[8*i+:8] = peek(addr + i);
    vif.rvalid <= 1'b1;
    vif.rid    <= 5'(pick);
    vif.rdata  <= data;
    vif.rresp  <= read_resp(rd_q[pick][0].err, addr);
    vif.rlast  <= (rd_beat[pick] == rd_q[pick][0].beats - 1);
  endtask

  task aw_loop();
    tb_burst_t burst;
    tb_region  region;
    tb_seed_process("mem aw");
    forever begin
      @(posedge vif.clk_i);
      if (!cif.rst_n) begin
        aw_q.delete();
        wr_outstanding = 0;
        vif.awready <= 1'b0;
        continue;
      end

      if (vif.awvalid && vif.awready) begin
        burst.id    = int'(vif.awid);
        burst.addr  = longint'(vif.awaddr);
        if (burst.id >= ALC_NUM_CLIENTS) begin
          tb_error($sformatf("AW id %0d beyond the last client", burst.id));
          burst.id = 0;
        end
        burst.beats = int'(vif.awlen) + 1;
        burst.order = order_count++;
        burst.err   = in_error(err_write, burst.addr, burst.beats);
        check_request("AW", burst.addr, int'(vif.awlen), int'(vif.awsize), int'(vif.awburst),
                      int'(vif.awcache), int'(vif.awprot));
        wr_outstanding++;
        if (wr_outstanding > wr_peak) wr_peak = wr_outstanding;
        region = find_region(burst.addr);
        if (region != null) region.open_writes++;
        if (wr_outstanding > ALC_MAX_WR_OUT) begin
          tb_error($sformatf("%0d write bursts outstanding", wr_outstanding));
        end
        aw_q.push_back(burst);
      end

      vif.awready <= !stall_step(aw_stall) && ($urandom_range(99, 0) < aw_ready_pct);
    end
  endtask

  // Write beats are buffered, so data may arrive ahead of its address.
  task w_loop();
    tb_burst_t       burst;
    tb_wbeat_t       beat;
    longint unsigned addr;
    tb_region        region;
    tb_seed_process("mem w");
    forever begin
      @(posedge vif.clk_i);
      if (!cif.rst_n) begin
        w_beat = 0;
        w_q.delete();
        vif.wready <= 1'b0;
        continue;
      end

      if (vif.wvalid && vif.wready) begin
        if (aw_q.size() == 0) w_early++;
        beat.data = vif.wdata;
        beat.strb = vif.wstrb;
        beat.last = vif.wlast;
        w_q.push_back(beat);
      end

      while (w_q.size() > 0 && aw_q.size() > 0) begin
        beat  = w_q.pop_front();
        burst = aw_q[0];
        addr  = burst.addr + 16 * w_beat;
        if (beat.strb != '1) tb_error($sformatf("W strobe %h at %h", beat.strb, addr));
        if (beat.last != (w_beat == burst.beats - 1)) begin
          tb_error($sformatf("WLAST %0d on beat %0d of %0d at %h", beat.last, w_beat,
                             burst.beats, burst.addr));
        end
        region = find_region(addr);
        if (region == null || !region.can_write) begin
          tb_error($sformatf("W id %0d writes %h outside every writable buffer", burst.id, addr));
        end else begin
          region.write_bytes += 16;
          if (region.first_write < 0) region.first_write = cif.cycle;
          region.last_write = cif.cycle;
        end
        if (!burst.err || keep_failed) begin
          for (int i = 0; i < 16; i++) begin
            if (commit_at_b) uncommitted[addr+i] = beat.data[8*i+:8];
            else mem[addr+i] = beat.data[8*i+:8];
          end
        end
        wr_beats++;
        w_beat++;
        if (w_beat == burst.beats) begin
          void'(aw_q.pop_front());
          w_beat    = 0;
          burst.due = cif.cycle + write_latency();
          if (burst.err) w_failed.push_back(burst);
          b_q[burst.id].push_back(burst);
        end
      end

      vif.wready <= (w_q.size() < W_BUFFER_BEATS) && !stall_step(w_stall) &&
                    ($urandom_range(99, 0) < w_ready_pct);
    end
  endtask

  // Written data becomes visible with its write response, so that a reader
  // that runs ahead of the response sees the old contents.
  function void commit(tb_burst_t burst);
    for (longint unsigned a = burst.addr; a < burst.addr + 16 * burst.beats; a++) begin
      if (uncommitted.exists(a)) begin
        mem[a] = uncommitted[a];
        uncommitted.delete(a);
      end
    end
  endfunction

  // With b_hold set, responses wait until that many writes are outstanding
  // or the oldest has waited b_hold_max cycles past its due time.
  function bit b_held();
    if (b_hold == 0 || wr_outstanding >= b_hold) return 1'b0;
    foreach (b_q[i]) begin
      if (b_q[i].size() != 0 && cif.cycle - b_q[i][0].due > b_hold_max) return 1'b0;
    end
    return 1'b1;
  endfunction

  task b_loop();
    tb_burst_t current;
    tb_region  region;
    int        pick;
    longint    oldest;
    tb_seed_process("mem b");
    forever begin
      @(posedge vif.clk_i);
      if (!cif.rst_n) begin
        foreach (b_q[i]) b_q[i].delete();
        vif.bvalid <= 1'b0;
        continue;
      end

      if (vif.bvalid && !vif.bready) tb_error("BREADY low while BVALID is high");
      if (vif.bvalid && vif.bready) begin
        wr_outstanding--;
        region = find_region(current.addr);
        if (region != null) region.open_writes--;
      end
      if (vif.bvalid && !vif.bready) continue;

      pick   = -1;
      oldest = -1;
      if (!stall_step(b_stall) && !b_held() && $urandom_range(99, 0) >= b_gap_pct) begin
        foreach (b_q[i]) begin
          if (b_q[i].size() == 0 || b_q[i][0].due > cif.cycle) continue;
          if (reorder) begin
            if (pick < 0 || $urandom_range(1, 0) == 1) pick = i;
          end else if (oldest < 0 || b_q[i][0].order < oldest) begin
            pick   = i;
            oldest = b_q[i][0].order;
          end
        end
      end

      if (pick >= 0) begin
        current = b_q[pick].pop_front();
        if (commit_at_b) commit(current);
        vif.bvalid <= 1'b1;
        vif.bid    <= 5'(current.id);
        vif.bresp  <= current.err ? 2'(err_resp) : 2'd0;
      end else begin
        vif.bvalid <= 1'b0;
      end
    end
  endtask

endclass
