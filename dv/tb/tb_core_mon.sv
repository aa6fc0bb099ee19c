// ============================================================================
// tb_core_mon.sv : extrinsic and decision write monitor of alc_core
// ============================================================================

module tb_core_mon
  import alc_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     ext_we_i,
  input logic [ALC_INDEX_W-1:0]   ext_addr_i,
  input logic [3*ALC_LLR_W-1:0]   ext_data_i,
  input logic                     dec_we_i,
  input logic [ALC_INDEX_W-1:0]   dec_addr_i,
  input logic [1:0]               dec_bits_i,
  input logic [ALC_HALF_W-1:0]    half_iter_i,
  input logic [ALC_TAG_W-1:0]     tag_i
);

  int core_id;

  initial core_id = tb_pkg::register_core($sformatf("%m"));

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (ext_we_i) begin
        tb_pkg::sb.ext_write(core_id, tag_i, int'(half_iter_i), int'(ext_addr_i),
                             int'(ext_data_i));
      end
      if (dec_we_i) begin
        tb_pkg::sb.dec_write(core_id, tag_i, int'(half_iter_i), int'(dec_addr_i),
                             int'(dec_bits_i));
      end
    end
  end

endmodule
