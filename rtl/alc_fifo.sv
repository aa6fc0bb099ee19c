// ============================================================================
// alc_fifo.sv : flop-based valid/ready FIFO
// ============================================================================

`include "alc_assert.svh"

module alc_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 2,
  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  in_valid_i,
  output logic                  in_ready_o,
  input  logic [     WIDTH-1:0] in_data_i,
  output logic                  out_valid_o,
  input  logic                  out_ready_i,
  output logic [     WIDTH-1:0] out_data_o,
  output logic [CountWidth-1:0] count_o
);

  logic [     DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [  PtrWidth-1:0]            wr_ptr_q;
  logic [  PtrWidth-1:0]            rd_ptr_q;
  logic [CountWidth-1:0]            count_q;
  logic                             push;
  logic                             pop;

  assign in_ready_o  = (count_q != CountWidth'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrWidth'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrWidth'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  `ALC_ASSERT_IMPLY(a_fifo_no_overflow, count_q == CountWidth'(DEPTH), !push)
  `ALC_ASSERT_HANDSHAKE(a_fifo_out_hold, out_valid_o, out_ready_i, out_data_o)

endmodule
