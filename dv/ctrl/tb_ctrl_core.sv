// ============================================================================
// tb_ctrl_core.sv : stub decoder core with two job halves
// ============================================================================

module tb_ctrl_core
  import alc_pkg::*;
  import tb_stream_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     disp_valid_i,
  output logic                     disp_ready_o,
  input  alc_job_ctx_t             disp_ctx_i,
  output logic                     idle_o,
  output logic                     busy_o,
  output logic                     rec_valid_o,
  input  logic                     rec_ready_i,
  output alc_record_t              rec_o,
  input  logic [ALC_NUM_RINGS-1:0] abort_ring_i,
  input  int unsigned              delay_i,
  input  logic                     stall_i
);

  alc_job_ctx_t    half_ctx [2];
  bit              half_used [2];
  longint unsigned half_due [2];
  int unsigned     order [$];
  longint unsigned cycle;
  tb_stream        stream = new($sformatf("%m"));

  // expected record of a finished stub job
  function automatic alc_record_t make_record(alc_job_ctx_t ctx, bit aborted);
    alc_record_t record;
    record        = '0;
    record.tag    = ctx.tag;
    record.ring   = ctx.ring;
    record.slot   = ctx.slot;
    if (aborted) begin
      record.status = ALC_ST_ABORTED;
    end else begin
      record.status      = ALC_ST_OK;
      record.half_iters  = 6'(2 * ctx.iterations);
      record.crc_value   = ctx.tag ^ 32'hC0DE_0000;
      record.chan_errors = ctx.slot;
    end
    return record;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_used[0] = 0;
      half_used[1] = 0;
      order.delete();
      cycle        <= 0;
      rec_valid_o  <= 1'b0;
      rec_o        <= '0;
      disp_ready_o <= 1'b0;
      idle_o       <= 1'b0;
      busy_o       <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      if (rec_valid_o && rec_ready_i) begin
        half_used[order[0]] = 0;
        void'(order.pop_front());
        rec_valid_o <= 1'b0;
      end

      if (disp_valid_i && disp_ready_o) begin
        int unsigned half;
        half = half_used[0] ? 1 : 0;
        half_used[half] = 1;
        half_ctx[half]  = disp_ctx_i;
        half_due[half]  = cycle + delay_i + stream.range(delay_i / 2);
        order.push_back(half);
      end

      // the record is frozen once offered, and a stalled core offers none
      if ((!rec_valid_o || rec_ready_i) && !stall_i) begin
        if (order.size() > 0) begin
          int unsigned head;
          bit aborted;
          head    = order[0];
          aborted = abort_ring_i[half_ctx[head].ring];
          if (aborted || (half_due[head] <= cycle)) begin
            rec_valid_o <= 1'b1;
            rec_o       <= make_record(half_ctx[head], aborted);
          end
        end
      end

      // outputs follow the halves one clock later, like a registered core
      disp_ready_o <= !(half_used[0] && half_used[1]);
      idle_o       <= !half_used[0] && !half_used[1];
      busy_o       <= half_used[0] || half_used[1];
    end
  end

endmodule
