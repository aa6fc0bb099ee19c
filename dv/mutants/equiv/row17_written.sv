// ============================================================================
// row17_written.sv : quotient bits written before alc_derm reads them
// ============================================================================

module row17_written
  import alc_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         load_valid_i,
  input alc_job_ctx_t load_ctx_i,
  input logic         abort_i,
  input logic         rd_req_ready_i,
  input logic         rd_valid_i,
  input alc_rd_beat_t rd_beat_i
);
  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StDiv  = 4'd1;
  localparam logic [3:0] StMul  = 4'd3;

  logic           load_ready;
  logic           load_we;
  alc_index_t     load_addr;
  alc_sys_word_t  [1:0] load_sys;
  alc_par2_word_t [1:0] load_par2;
  logic           load_done;
  alc_status_e    load_status;
  logic           rd_req_valid;
  alc_mem_req_t   rd_req;
  logic           rd_ready;
  logic [11:0]    written_q;
  logic           first_q = 1'b1;

  alc_derm u_derm (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .load_valid_i  (load_valid_i),
    .load_ready_o  (load_ready),
    .load_ctx_i    (load_ctx_i),
    .load_we_o     (load_we),
    .load_addr_o   (load_addr),
    .load_sys_o    (load_sys),
    .load_par2_o   (load_par2),
    .load_done_o   (load_done),
    .load_status_o (load_status),
    .abort_i       (abort_i),
    .rd_req_valid_o(rd_req_valid),
    .rd_req_ready_i(rd_req_ready_i),
    .rd_req_o      (rd_req),
    .rd_valid_i    (rd_valid_i),
    .rd_ready_o    (rd_ready),
    .rd_beat_i     (rd_beat_i)
  );

  // Quotient bits written in ST_DIV since the job was taken in ST_IDLE
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (!rst_ni) begin
      written_q <= '0;
    end else if (4'(u_derm.u_ctrl.state_q) == StIdle && load_valid_i) begin
      written_q <= '0;
    end else if (4'(u_derm.u_ctrl.state_q) == StDiv) begin
      written_q[u_derm.u_ctrl.step_q] <= 1'b1;
    end
  end

  always_comb if (first_q) assume (!rst_ni);

`ifdef ROW17_COVER
  always_comb if (!first_q) cover (4'(u_derm.u_ctrl.state_q) == StMul && u_derm.u_ctrl.quot_q != '0);
`else
  always_comb if (!first_q && 4'(u_derm.u_ctrl.state_q) == StMul) assert (written_q == '1);
`endif
endmodule
