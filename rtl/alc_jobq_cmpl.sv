// ============================================================================
// alc_jobq_cmpl.sv : completion record queue and ring writer
// ============================================================================

`include "alc_assert.svh"

module alc_jobq_cmpl
  import alc_pkg::*;
#(
  parameter int unsigned NUM_CORES = 16,
  parameter int unsigned REC_DEPTH = 1
) (
  input logic clk_i,
  input logic rst_ni,

  // records from the cores and from the job queue itself
  input  logic        [ NUM_CORES-1:0] rec_valid_i,
  output logic        [ NUM_CORES-1:0] rec_ready_o,
  input  alc_record_t [ NUM_CORES-1:0] rec_i,
  input  logic                         local_valid_i,
  output logic                         local_ready_o,
  input  alc_record_t                  local_i,
  output logic                         written_o,
  output logic        [ALC_RING_W-1:0] written_ring_o,

  // completion ring
  input  alc_cring_cfg_t                  cring_cfg_i,
  input  logic                            cring_clear_i,
  output logic           [ALC_SLOT_W-1:0] cring_prod_o,
  output logic                            cring_writing_o,
  input  logic                            cwerr_clear_i,

  // write client of alc_dma
  output logic         wr_req_valid_o,
  input  logic         wr_req_ready_i,
  output alc_mem_req_t wr_req_o,
  output logic         wr_valid_o,
  input  logic         wr_ready_i,
  output alc_wr_beat_t wr_beat_o,
  input  logic         wr_rsp_valid_i,
  input  logic         wr_rsp_err_i,

  // events
  output logic           record_done_o,
  output logic           job_err_o,
  output logic           cwrite_err_o,
  output alc_err_event_t err_event_o
);

  localparam int unsigned NumSources = NUM_CORES + 1;
  localparam int unsigned SourceWidth = (NumSources > 1) ? $clog2(NumSources) : 1;
  localparam int unsigned RecordShift = $clog2(ALC_RECORD_BYTES);
  localparam int unsigned ReservedWidth = 13;
  localparam int unsigned StoredWidth = $bits(alc_record_t) - ReservedWidth;

  // ==========================================================================
  // Arrival order
  // ==========================================================================

  logic        [ NumSources-1:0] source_valid;
  logic        [ NumSources-1:0] source_grant;
  logic        [SourceWidth-1:0] grant_index;
  logic                          grant_valid;
  alc_record_t                   granted;
  logic                          fifo_in_ready;
  logic                          push;
  logic                          head_valid;
  logic                          pop;
  alc_record_t                   head;
  logic        [StoredWidth-1:0] granted_stored;
  logic        [StoredWidth-1:0] head_stored;

  // no record is taken while the queue is in reset
  logic                          live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign source_valid = {local_valid_i, rec_valid_i};

  alc_rr_arb #(
    .NUM(NumSources)
  ) u_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (source_valid),
    .advance_i    (push),
    .grant_o      (source_grant),
    .grant_idx_o  (grant_index),
    .grant_valid_o(grant_valid)
  );

  // the grant is one-hot, so the sources are merged by AND-OR
  always_comb begin
    granted = local_i & {$bits(alc_record_t) {source_grant[NUM_CORES]}};
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      granted = granted | (rec_i[core] & {$bits(alc_record_t) {source_grant[core]}});
    end
  end

  // The reserved record bits are zero from every source, so they are not
  // stored in the queue.
  assign granted_stored = {
    granted.crc_value,
    granted.chan_errors,
    granted.crc_checked,
    granted.enc_end_err,
    granted.crc_pass,
    granted.half_iters,
    granted.slot,
    granted.ring,
    granted.status,
    granted.tag
  };

  always_comb begin
    head = '0;
    {head.crc_value,
     head.chan_errors,
     head.crc_checked,
     head.enc_end_err,
     head.crc_pass,
     head.half_iters,
     head.slot,
     head.ring,
     head.status,
     head.tag} = head_stored;
  end

  assign push          = live_q && grant_valid && fifo_in_ready;
  assign rec_ready_o   = source_grant[NUM_CORES-1:0] & {NUM_CORES{live_q && fifo_in_ready}};
  assign local_ready_o = source_grant[NUM_CORES] && live_q && fifo_in_ready;

  alc_fifo #(
    .WIDTH(StoredWidth),
    .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (push),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (granted_stored),
    .out_valid_o(head_valid),
    .out_ready_i(pop),
    .out_data_o (head_stored),
    // verilator lint_off PINCONNECTEMPTY
    // occupancy is not needed beside the ready flag
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // ==========================================================================
  // Ring writer
  // ==========================================================================

  typedef enum logic [1:0] {
    C_IDLE,
    C_REQ,
    C_BEAT,
    C_RESP
  } state_e;

  state_e                  state_q;
  logic   [ALC_SLOT_W-1:0] prod_q;
  logic                    cwerr_q;
  logic   [ALC_SLOT_W-1:0] size_mask;
  logic   [ALC_SLOT_W-1:0] prod_next;
  logic                    ring_full;
  logic                    start;
  logic                    written;
  logic                    failed;

  assign size_mask = ALC_SLOT_W'((32'd1 << cring_cfg_i.log2size) - 1);
  assign prod_next = (prod_q + 1'b1) & size_mask;
  assign ring_full = (prod_next == (cring_cfg_i.cons & size_mask));
  assign start = (state_q == C_IDLE) && head_valid && cring_cfg_i.enable && !ring_full && !cwerr_q;
  assign written = (state_q == C_RESP) && wr_rsp_valid_i && !wr_rsp_err_i;
  assign failed = (state_q == C_RESP) && wr_rsp_valid_i && wr_rsp_err_i;
  assign pop = written;

  assign written_o = written;
  assign written_ring_o = head.ring;

  // A record write, once started, runs to its response whatever the ring's
  // enable, so the ring's base and size must not change until it ends.
  assign cring_writing_o = (state_q != C_IDLE);

  logic [ALC_ADDR_W-1:0] addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= C_IDLE;
      prod_q  <= '0;
      cwerr_q <= 1'b0;
    end else begin
      unique case (state_q)
        C_IDLE: begin
          if (start) begin
            state_q <= C_REQ;
          end
        end
        C_REQ: begin
          if (wr_req_ready_i) begin
            state_q <= C_BEAT;
          end
        end
        C_BEAT: begin
          if (wr_ready_i) begin
            state_q <= C_RESP;
          end
        end
        default: begin
          if (wr_rsp_valid_i) begin
            state_q <= C_IDLE;
          end
        end
      endcase

      // the producer index moves only after a clean response
      if (cring_clear_i) begin
        prod_q <= '0;
      end else if (written) begin
        prod_q <= prod_next;
      end

      if (failed) begin
        cwerr_q <= 1'b1;
      end else if (cwerr_clear_i) begin
        cwerr_q <= 1'b0;
      end
    end
  end

  // the address is payload behind state_q and carries no reset
  always_ff @(posedge clk_i) begin
    if (start) begin
      addr_q <= cring_cfg_i.base + (ALC_ADDR_W'(prod_q) << RecordShift);
    end
  end

  assign wr_req_valid_o = (state_q == C_REQ);
  assign wr_req_o.addr  = addr_q;
  assign wr_req_o.len   = '0;
  assign wr_valid_o     = (state_q == C_BEAT);
  assign wr_beat_o.data = ALC_DATA_W'(head);
  assign wr_beat_o.last = 1'b1;
  assign cring_prod_o   = prod_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  logic           head_error;
  logic           err_valid_q;
  alc_err_event_t err_info_q;

  assign head_error = (head.status >= ALC_ST_BAD_LENGTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_done_o <= 1'b0;
      job_err_o     <= 1'b0;
      cwrite_err_o  <= 1'b0;
      err_valid_q   <= 1'b0;
    end else begin
      record_done_o <= written;
      job_err_o     <= written && head_error;
      cwrite_err_o  <= failed;
      err_valid_q   <= written && head_error;
    end
  end

  // The event fields follow the unreset queue head, so they carry no reset
  // either and are read only with an event.
  always_ff @(posedge clk_i) begin
    err_info_q.valid  <= 1'b0;
    err_info_q.status <= head.status;
    err_info_q.ring   <= head.ring;
    err_info_q.tag    <= head.tag;
    // a failed record write reports its completion slot instead
    err_info_q.slot   <= failed ? prod_q : head.slot;
  end

  always_comb begin
    err_event_o       = err_info_q;
    err_event_o.valid = err_valid_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_cmpl_req_hold, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ALC_ASSERT_HANDSHAKE(a_cmpl_beat_hold, wr_valid_o, wr_ready_i, wr_beat_o)
  `ALC_ASSERT_IMPLY(a_cmpl_rsp_expected, wr_rsp_valid_i, state_q == C_RESP)
  `ALC_ASSERT_IMPLY(a_cmpl_write_room, wr_req_valid_o, head_valid)
  `ALC_ASSERT_IMPLY(a_cmpl_rec_hold, push, source_valid[grant_index])
  `ALC_ASSERT_IMPLY(a_cmpl_no_write_on_error, state_q != C_IDLE, !cwerr_q)
  `ALC_ASSERT_IMPLY(a_cmpl_no_clear_writing, cring_clear_i, state_q == C_IDLE)

  // the queue drops these bits
  logic unused_bits;
  assign unused_bits = ^{granted.reserved2b, granted.reserved2a, granted.reserved2,
                         granted.reserved1};

endmodule
