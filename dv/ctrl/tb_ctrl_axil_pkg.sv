// ============================================================================
// tb_ctrl_axil_pkg.sv : AXI4-Lite register driver
// ============================================================================

package tb_ctrl_axil_pkg;

  // Every signal is driven and sampled at the falling edge, so a handshake
  // seen there completes at the next rising edge.
  class axil_drv_c;
    virtual tb_axil_if vif;
    int unsigned       errors;
    string             name;

    function new(virtual tb_axil_if bus);
      vif = bus;
    endfunction

    task write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
               output logic [1:0] resp);
      bit aw_done;
      bit w_done;
      bit aw_fire;
      bit w_fire;
      bit b_fire;
      @(negedge vif.clk_i);
      vif.awvalid = 1'b1;
      vif.awaddr  = addr;
      vif.wvalid  = 1'b1;
      vif.wdata   = data;
      vif.wstrb   = strb;
      aw_done = 0;
      w_done  = 0;
      while (!(aw_done && w_done)) begin
        aw_fire = vif.awvalid && vif.awready;
        w_fire  = vif.wvalid && vif.wready;
        @(negedge vif.clk_i);
        if (aw_fire) begin
          vif.awvalid = 1'b0;
          aw_done = 1;
        end
        if (w_fire) begin
          vif.wvalid = 1'b0;
          w_done = 1;
        end
      end
      vif.bready = 1'b1;
      do begin
        b_fire = vif.bvalid && vif.bready;
        resp   = vif.bresp;
        @(negedge vif.clk_i);
      end while (!b_fire);
      vif.bready = 1'b0;
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      bit ar_fire;
      bit r_fire;
      @(negedge vif.clk_i);
      vif.arvalid = 1'b1;
      vif.araddr  = addr;
      do begin
        ar_fire = vif.arvalid && vif.arready;
        @(negedge vif.clk_i);
      end while (!ar_fire);
      vif.arvalid = 1'b0;
      vif.rready  = 1'b1;
      do begin
        r_fire = vif.rvalid && vif.rready;
        data   = vif.rdata;
        resp   = vif.rresp;
        @(negedge vif.clk_i);
      end while (!r_fire);
      vif.rready = 1'b0;
    endtask

    function void check(bit condition, string message);
      if (!condition) begin
        errors++;
        $display("ERROR %s @%0t: %s", name, $time, message);
      end
    endfunction

    task wr(input logic [15:0] addr, input logic [31:0] data);
      logic [1:0] resp;
      write(addr, data, 4'hF, resp);
      check(resp == 2'b00, $sformatf("write 0x%04x got response %0d", addr, resp));
    endtask

    task rd(input logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read(addr, data, resp);
      check(resp == 2'b00, $sformatf("read 0x%04x got response %0d", addr, resp));
    endtask

    task expect_reg(input logic [15:0] addr, input logic [31:0] value);
      logic [31:0] data;
      rd(addr, data);
      check(data == value, $sformatf("reg 0x%04x = 0x%08x, expected 0x%08x", addr, data, value));
    endtask
  endclass

endpackage
