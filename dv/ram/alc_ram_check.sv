// ============================================================================
// alc_ram_check.sv : random traffic and reference for one RAM wrapper
// ============================================================================

module alc_ram_check #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 8,
  parameter int unsigned INDEX = 0,
  parameter bit          TWO_PORT = 1'b0,
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  int   trace_i,
  output int   errors_o,
  output int   checks_o,
  output int   collisions_o
);

  localparam int unsigned Recent = 16;
  localparam string       Kind   = TWO_PORT ? "1r1w" : "1rw";

  // Read and write ports as the reference sees them
  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [WIDTH-1:0]     rdata;
  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [WIDTH-1:0]     wdata;
  logic [WIDTH-1:0]     wmask;

  logic [WIDTH-1:0]     ref_mem [DEPTH];
  logic [WIDTH-1:0]     written [DEPTH];
  logic [AddrWidth-1:0] recent [Recent];
  logic [WIDTH-1:0]     expect_data;
  logic [WIDTH-1:0]     expect_known;
  bit                   expect_valid;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // Each checker draws from its own generator, so that both builds see the
  // same traffic whatever the process order.
  int unsigned rng_state = 32'h9e37_79b9 ^ (INDEX * 32'h0101_0101 + 1);

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return next_random() % limit;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = {word[WIDTH-1:0], next_random()};
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr();
    return AddrWidth'(random_below(DEPTH));
  endfunction

  initial begin
    errors_o     = 0;
    checks_o     = 0;
    collisions_o = 0;
    expect_valid = 0;
    foreach (written[index]) begin
      written[index] = '0;
    end
    foreach (recent[slot]) begin
      recent[slot] = random_addr();
    end
  end

  // ==========================================================================
  // Wrapper and stimulus
  // ==========================================================================

  if (TWO_PORT) begin : g_1r1w
    alc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask)
    );

    initial begin
      re    = 1'b0;
      we    = 1'b0;
      raddr = '0;
      waddr = '0;
      wdata = '0;
      wmask = '1;
`ifdef ALC_ASAP7_MACROS
      $display("ram 1r1w %0dx%0d: %0d x %0d tiles of %0dx%0d, fold %0d", DEPTH, WIDTH,
               u_dut.g_macro.Rows, u_dut.g_macro.Columns, u_dut.TileDepth, u_dut.TileWidth,
               u_dut.Fold);
`endif
    end

    // reads often hit the write address or a recent one
    always @(negedge clk_i) begin
      if (!rst_ni) begin
        re <= 1'b0;
        we <= 1'b0;
      end else begin
        logic [AddrWidth-1:0] next_waddr;
        next_waddr = (random_below(2) == 0) ? recent[random_below(Recent)] : random_addr();
        re    <= (random_below(10) < 6);
        we    <= (random_below(10) < 6);
        waddr <= next_waddr;
        wdata <= random_word();
        wmask <= (random_below(2) == 0) ? '1 : random_word();
        case (random_below(4))
          0:       raddr <= next_waddr;
          1, 2:    raddr <= recent[random_below(Recent)];
          default: raddr <= random_addr();
        endcase
      end
    end
  end else begin : g_1rw
    logic                 req;
    logic                 write;
    logic [AddrWidth-1:0] addr;

    alc_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (write),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
    );

    assign re    = req && !write;
    assign we    = req && write;
    assign raddr = addr;
    assign waddr = addr;
    assign wmask = '1;

    initial begin
      req   = 1'b0;
      write = 1'b0;
      addr  = '0;
      wdata = '0;
`ifdef ALC_ASAP7_MACROS
      $display("ram 1rw %0dx%0d: %0d x %0d tiles of %0dx%0d", DEPTH, WIDTH,
               u_dut.g_macro.Rows, u_dut.g_macro.Columns, u_dut.TileDepth, u_dut.TileWidth);
`endif
    end

    always @(negedge clk_i) begin
      if (!rst_ni) begin
        req <= 1'b0;
      end else begin
        req   <= (random_below(10) < 7);
        write <= (random_below(2) == 0);
        addr  <= (random_below(2) == 0) ? recent[random_below(Recent)] : random_addr();
        wdata <= random_word();
      end
    end
  end

  // ==========================================================================
  // Reference
  // ==========================================================================

  // check the registered output on the bits written so far, then advance
  // the reference
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (expect_valid) begin
        checks_o++;
        if (((rdata ^ expect_data) & expect_known) != '0 ||
            $isunknown(rdata & expect_known)) begin
          errors_o++;
          if (errors_o <= 5) begin
            $display("ERROR ram %s %0dx%0d: read %h, expected %h on mask %h", Kind, DEPTH, WIDTH,
                     rdata, expect_data, expect_known);
          end
        end
        if (trace_i != 0) begin
          $fdisplay(trace_i, "%0d %0d %h", INDEX, $time, rdata & expect_known);
        end
      end
      if (re) begin
        expect_valid = (written[raddr] != '0);
        expect_data  = ref_mem[raddr];
        expect_known = written[raddr];
        if (we && raddr == waddr && written[raddr] != '0) begin
          collisions_o++;
        end
      end
      if (we) begin
        ref_mem[waddr]               = (ref_mem[waddr] & ~wmask) | (wdata & wmask);
        written[waddr]               = written[waddr] | wmask;
        recent[random_below(Recent)] = waddr;
      end
    end
  end

endmodule
