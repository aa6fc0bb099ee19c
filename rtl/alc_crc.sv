// ============================================================================
// alc_crc.sv : programmable CRC, several bits per cycle
// ============================================================================

`include "alc_assert.svh"

// The register is kept right-aligned in the configured length L, with the
// feedback taken from bit L - 1, so the value needs no alignment shift on
// load or on output.
module alc_crc
  import alc_pkg::*;
#(
  parameter int unsigned BITS = 2,
  localparam int unsigned CountWidth = $clog2(BITS + 1)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  alc_crc_cfg_t                  cfg_i,
  input  logic                          start_i,
  input  logic                          valid_i,
  input  logic         [      BITS-1:0] data_i,
  input  logic         [CountWidth-1:0] count_i,
  output logic         [ ALC_CRC_W-1:0] crc_o,
  output logic                          pass_o
);

  typedef logic [ALC_CRC_W-1:0] crc_t;

  crc_t                     reg_q;
  crc_t                     reg_d;
  crc_t                     poly_q;
  logic [ALC_CRC_LEN_W-1:0] len_q;
  crc_t                     keep;
  crc_t                     top;

  // length masks
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < ALC_CRC_W; bit_index++) begin
      keep[bit_index] = (bit_index < int'(len_q));
      top[bit_index]  = (bit_index + 1 == int'(len_q));
    end
  end

  // Unrolled steps, first bit in data_i[0]. Bits above L fill with
  // shifted-out values. Nothing below reads them, and the outputs clear them.
  always_comb begin
    crc_t value;
    logic feedback;
    value    = reg_q;
    feedback = 1'b0;
    for (int unsigned bit_index = 0; bit_index < BITS; bit_index++) begin
      if (bit_index < int'(count_i)) begin
        feedback = data_i[bit_index] ^ ((value & top) != '0);
        value    = value << 1;
        if (feedback) begin
          value = value ^ poly_q;
        end
      end
    end
    reg_d = value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_q  <= '0;
      poly_q <= '0;
      len_q  <= '0;
    end else if (start_i) begin
      reg_q  <= cfg_i.init;
      poly_q <= cfg_i.poly;
      len_q  <= cfg_i.len;
    end else if (valid_i) begin
      reg_q <= reg_d;
    end
  end

  assign crc_o  = reg_q & keep;
  assign pass_o = ((reg_q & keep) == '0);

  `ALC_ASSERT_IMPLY(a_crc_len_range, start_i, cfg_i.len <= ALC_CRC_LEN_W'(ALC_CRC_W))
  `ALC_ASSERT_IMPLY(a_crc_count_range, valid_i, count_i <= CountWidth'(BITS))
  `ALC_ASSERT(a_crc_start_alone, !(start_i && valid_i))

endmodule
