// ============================================================================
// tb_axil_drv.svh : AXI4-Lite register access tasks
// ============================================================================

class tb_axil_drv;

  virtual tb_axil_if vif;
  virtual tb_clk_if  cif;
  semaphore          lock;
  int                delay_pct = 30;

  function new(virtual tb_axil_if vif, virtual tb_clk_if cif);
    this.vif  = vif;
    this.cif  = cif;
    this.lock = new(1);
  endfunction

  function int delay();
    if ($urandom_range(99, 0) >= delay_pct) return 0;
    return $urandom_range(3, 1);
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
    bit abandoned;
    lock.get();
    abandoned = 1'b0;
    fork
      begin
        repeat (delay()) @(posedge vif.clk_i);
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr;
        vif.awprot  <= 3'($urandom_range(7, 0));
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
  endtask

  task read_raw(input logic [15:0] addr, output logic [31:0] data, output int resp);
    bit abandoned;
    lock.get();
    abandoned = 1'b0;
    repeat (delay()) @(posedge vif.clk_i);
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'($urandom_range(7, 0));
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
