// ============================================================================
// alc_ram_1rw_check.sv : random traffic and reference for alc_ram_1rw
// ============================================================================

module alc_ram_1rw_check #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 8,
  parameter int unsigned INDEX = 0,
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  int   trace_i,
  output int   errors_o,
  output int   checks_o
);

  localparam int unsigned Recent = 16;

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [WIDTH-1:0]     wdata;
  logic [WIDTH-1:0]     rdata;

  logic [WIDTH-1:0]     ref_mem [DEPTH];
  bit                   written [DEPTH];
  logic [AddrWidth-1:0] recent [Recent];
  logic [WIDTH-1:0]     expect_data;
  bit                   expect_valid;

  alc_ram_1rw #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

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
    expect_valid = 0;
    req          = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    foreach (recent[slot]) begin
      recent[slot] = random_addr();
    end
`ifdef ALC_ASAP7_MACROS
    $display("ram 1rw %0dx%0d: %0d x %0d tiles of %0dx%0d", DEPTH, WIDTH,
             u_dut.g_macro.Rows, u_dut.g_macro.Columns, u_dut.TileDepth, u_dut.TileWidth);
`endif
  end

  // stimulus
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      req <= 1'b0;
    end else begin
      req   <= (random_below(10) < 7);
      we    <= (random_below(2) == 0);
      addr  <= (random_below(2) == 0) ? recent[random_below(Recent)] : random_addr();
      wdata <= random_word();
    end
  end

  // check the registered output, then advance the reference
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (expect_valid) begin
        checks_o++;
        if (rdata !== expect_data) begin
          errors_o++;
          if (errors_o <= 5) begin
            $display("ERROR ram 1rw %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata,
                     expect_data);
          end
        end
        if (trace_i != 0) begin
          $fdisplay(trace_i, "%0d %0d %h", INDEX, $time, rdata);
        end
      end
      if (req && !we) begin
        expect_valid = written[addr];
        expect_data  = ref_mem[addr];
      end
      if (req && we) begin
        ref_mem[addr]                        = wdata;
        written[addr]                        = 1'b1;
        recent[random_below(Recent)] = addr;
      end
    end
  end

endmodule
