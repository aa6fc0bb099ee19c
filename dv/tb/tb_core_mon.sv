// ============================================================================
// tb_core_mon.sv : dispatch, abort and write monitor of alc_core
// ============================================================================

module tb_core_mon
  import alc_pkg::*;
(
  input logic                                           clk_i,
  input logic                                           rst_ni,
  input logic                                           disp_valid_i,
  input logic                                           disp_ready_i,
  input alc_job_ctx_t                                   disp_ctx_i,
  input logic         [1:0]                             abort_i,
  input logic         [1:0][$bits(alc_half_state_e)-1:0] half_state_i,
  input logic                                           ext_we_i,
  input logic         [ALC_INDEX_W-1:0]                 ext_addr_i,
  input logic         [3*ALC_LLR_W-1:0]                 ext_data_i,
  input logic                                           dec_we_i,
  input logic         [ALC_INDEX_W-1:0]                 dec_addr_i,
  input logic         [1:0]                             dec_bits_i,
  input logic         [ALC_HALF_W-1:0]                  half_iter_i,
  input logic         [ALC_TAG_W-1:0]                   tag_i
);

  int                                      core_id;
  logic [1:0]                              abort_q;
  logic [1:0][$bits(alc_half_state_e)-1:0] state_q;
  int unsigned                             taken_tag;
  int unsigned                             half_tag  [2];

  initial core_id = tb_pkg::register_core($sformatf("%m"));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
      state_q <= {ALC_HALF_FREE, ALC_HALF_FREE};
    end else begin
      abort_q <= abort_i;
      state_q <= half_state_i;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (disp_valid_i && disp_ready_i) begin
        tb_pkg::sb.core_start(core_id, disp_ctx_i.tag);
      end

      // Load end and decode start of each half. A half leaves FREE after
      // the take, so it belongs to the job taken last, and a half that goes
      // from LOADING straight to DECODING counts as ready in that cycle.
      for (int half = 0; half < 2; half++) begin
        alc_half_state_e state;
        alc_half_state_e last;
        state = alc_half_state_e'(half_state_i[half]);
        last  = alc_half_state_e'(state_q[half]);
        if (last == ALC_HALF_FREE && state != ALC_HALF_FREE) half_tag[half] = taken_tag;
        if (state != last && state == ALC_HALF_READY) tb_pkg::sb.half_ready(half_tag[half]);
        if (state != last && state == ALC_HALF_DECODING) begin
          if (last != ALC_HALF_READY) tb_pkg::sb.half_ready(half_tag[half]);
          tb_pkg::sb.half_decoding(half_tag[half]);
        end
      end
      if (disp_valid_i && disp_ready_i) taken_tag = disp_ctx_i.tag;

      if ((half_state_i[0] == ALC_HALF_DRAINING && half_state_i[1] == ALC_HALF_LOADING) ||
          (half_state_i[1] == ALC_HALF_DRAINING && half_state_i[0] == ALC_HALF_LOADING)) begin
        tb_pkg::sb.drain_beside_load(core_id);
      end

      // abort edges, with the state of both halves
      for (int half = 0; half < 2; half++) begin
        if (abort_i[half] && !abort_q[half]) begin
          tb_pkg::sb.core_abort(core_id, alc_half_state_e'(half_state_i[half]),
                                alc_half_state_e'(half_state_i[1-half]), abort_i[1-half]);
        end
      end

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
