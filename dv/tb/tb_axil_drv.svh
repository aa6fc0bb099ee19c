// ============================================================================
// tb_axil_drv.svh : AXI4-Lite register access tasks
// ============================================================================

class tb_axil_drv;

  virtual tb_axil_if vif;
  virtual tb_clk_if  cif;
  semaphore          lock;
  int                delay_pct = 30;

  // Delays and PROT values come from the driver's own stream, so that how
  // often a process polls a register does not move its stimulus draws. Every
  // task also puts back the caller's stream state on return, because the
  // simulator seeds the process that it makes for each nonblocking assignment
  // and fork branch from the caller's stream.
  tb_stream          rng;

  function new(virtual tb_axil_if vif, virtual tb_clk_if cif);
    this.vif  = vif;
    this.cif  = cif;
    this.lock = new(1);
    this.rng  = new("axil");
  endfunction

  function int delay();
    if (rng.range(99, 0) >= delay_pct) return 0;
    return rng.range(3, 1);
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awprot  <= 3'd0;
    vif.arprot  <= 3'd0;
  endfunction

  // ==========================================================================
  // Raw accesses, response -1 when a reset abandons the transfer
  // ==========================================================================

  task write_raw(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                 output int resp);
    bit    abandoned;
    string caller_state;
    caller_state = std::process::self().get_randstate();
    lock.get();
    abandoned = 1'b0;
    fork
      begin
        repeat (delay()) @(posedge vif.clk_i);
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr;
        vif.awprot  <= 3'(rng.range(7, 0));
        do begin
          @(posedge vif.clk_i);
          if (!cif.rst_n) abandoned = 1'b1;
        end while (!vif.awready && !abandoned);
        vif.awvalid <= 1'b0;
      end
      begin
        repeat (delay()) @(posedge vif.clk_i);
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        do begin
          @(posedge vif.clk_i);
          if (!cif.rst_n) abandoned = 1'b1;
        end while (!vif.wready && !abandoned);
        vif.wvalid <= 1'b0;
      end
    join

    if (!abandoned) begin
      repeat (delay()) @(posedge vif.clk_i);
      vif.bready <= 1'b1;
      do begin
        @(posedge vif.clk_i);
        if (!cif.rst_n) abandoned = 1'b1;
      end while (!vif.bvalid && !abandoned);
      vif.bready <= 1'b0;
    end
    resp = abandoned ? -1 : int'(vif.bresp);
    lock.put();
    std::process::self().set_randstate(caller_state);
  endtask

  task read_raw(input logic [15:0] addr, output logic [31:0] data, output int resp);
    bit    abandoned;
    string caller_state;
    caller_state = std::process::self().get_randstate();
    lock.get();
    abandoned = 1'b0;
    repeat (delay()) @(posedge vif.clk_i);
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'(rng.range(7, 0));
    do begin
      @(posedge vif.clk_i);
      if (!cif.rst_n) abandoned = 1'b1;
    end while (!vif.arready && !abandoned);
    vif.arvalid <= 1'b0;

    if (!abandoned) begin
      repeat (delay()) @(posedge vif.clk_i);
      vif.rready <= 1'b1;
      do begin
        @(posedge vif.clk_i);
        if (!cif.rst_n) abandoned = 1'b1;
      end while (!vif.rvalid && !abandoned);
      vif.rready <= 1'b0;
    end
    data = vif.rdata;
    resp = abandoned ? -1 : int'(vif.rresp);
    lock.put();
    std::process::self().set_randstate(caller_state);
  endtask

  // ==========================================================================
  // Single channel handshakes
  // ==========================================================================

  // These leave the lock to the caller, so that a test can hold one channel
  // back while it drives the others.

  int channel_timeout = 4000;

  task send_aw(input logic [15:0] addr, input int gap = 0);
    int    waited;
    string caller_state;
    caller_state = std::process::self().get_randstate();
    repeat (gap) @(posedge vif.clk_i);
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.awprot  <= 3'(rng.range(7, 0));
    waited = 0;
    do begin
      @(posedge vif.clk_i);
      waited++;
    end while (!vif.awready && waited < channel_timeout);
    vif.awvalid <= 1'b0;
    if (!vif.awready) tb_error($sformatf("write address %h not taken", addr));
    std::process::self().set_randstate(caller_state);
  endtask

  task send_w(input logic [31:0] data, input logic [3:0] strb = 4'hF, input int gap = 0);
    int    waited;
    string caller_state;
    caller_state = std::process::self().get_randstate();
    repeat (gap) @(posedge vif.clk_i);
    vif.wvalid <= 1'b1;
    vif.wdata  <= data;
    vif.wstrb  <= strb;
    waited = 0;
    do begin
      @(posedge vif.clk_i);
      waited++;
    end while (!vif.wready && waited < channel_timeout);
    vif.wvalid <= 1'b0;
    if (!vif.wready) tb_error($sformatf("write data %h not taken", data));
    std::process::self().set_randstate(caller_state);
  endtask

  task send_ar(input logic [15:0] addr, input int gap = 0);
    int    waited;
    string caller_state;
    caller_state = std::process::self().get_randstate();
    repeat (gap) @(posedge vif.clk_i);
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'(rng.range(7, 0));
    waited = 0;
    do begin
      @(posedge vif.clk_i);
      waited++;
    end while (!vif.arready && waited < channel_timeout);
    vif.arvalid <= 1'b0;
    if (!vif.arready) tb_error($sformatf("read address %h not taken", addr));
    std::process::self().set_randstate(caller_state);
  endtask

  // BREADY stays low for hold cycles first. The response is -1 on a time-out.
  task take_b(output int resp, input int hold = 0);
    int    waited;
    string caller_state;
    caller_state = std::process::self().get_randstate();
    repeat (hold) @(posedge vif.clk_i);
    vif.bready <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk_i);
      waited++;
    end while (!vif.bvalid && waited < channel_timeout);
    vif.bready <= 1'b0;
    resp = vif.bvalid ? int'(vif.bresp) : -1;
    if (!vif.bvalid) tb_error("no write response");
    std::process::self().set_randstate(caller_state);
  endtask

  task take_r(output logic [31:0] data, output int resp, input int hold = 0);
    int    waited;
    string caller_state;
    caller_state = std::process::self().get_randstate();
    repeat (hold) @(posedge vif.clk_i);
    vif.rready <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk_i);
      waited++;
    end while (!vif.rvalid && waited < channel_timeout);
    vif.rready <= 1'b0;
    data = vif.rdata;
    resp = vif.rvalid ? int'(vif.rresp) : -1;
    if (!vif.rvalid) tb_error("no read response");
    std::process::self().set_randstate(caller_state);
  endtask

  // ==========================================================================
  // Checked accesses
  // ==========================================================================

  task write(input logic [15:0] addr, input logic [31:0] data, input int expect_resp = 0);
    int resp;
    write_raw(addr, data, 4'hF, resp);
    if (resp != expect_resp && !(resp < 0 && reset_expected)) begin
      tb_error($sformatf("AXI4-Lite write %h = %h: BRESP %0d, expected %0d", addr, data, resp,
                         expect_resp));
    end
  endtask

  task write_strb(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                  input int expect_resp = 0);
    int resp;
    write_raw(addr, data, strb, resp);
    if (resp != expect_resp) begin
      tb_error($sformatf("AXI4-Lite write %h = %h strobe %b: BRESP %0d, expected %0d", addr, data,
                         strb, resp, expect_resp));
    end
  endtask

  task read(input logic [15:0] addr, output logic [31:0] data, input int expect_resp = 0);
    int resp;
    read_raw(addr, data, resp);
    if (resp != expect_resp && !(resp < 0 && reset_expected)) begin
      tb_error($sformatf("AXI4-Lite read %h: RRESP %0d, expected %0d", addr, resp,
                         expect_resp));
    end
  endtask

  task read_check(input logic [15:0] addr, input logic [31:0] expect_data,
                  input logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expect_data & mask)) begin
      tb_error($sformatf("register %h reads %h, expected %h (mask %h)", addr, data,
                         expect_data, mask));
    end
  endtask

endclass
