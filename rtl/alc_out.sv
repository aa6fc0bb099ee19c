// ============================================================================
// alc_out.sv : output packing, final CRC, writes and record
// ============================================================================

`include "alc_assert.svh"

module alc_out
  import alc_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // drain handshake of alc_enc and the context of the draining half
  input  logic                                 drain_take_i,
  // Only the ids, addresses, re-encode mode and CRC are read.
  // verilator lint_off UNUSEDSIGNAL
  input  alc_drain_ctx_t                       drain_ctx_i,
  // verilator lint_on UNUSEDSIGNAL
  // job from alc_enc
  input  logic                                 job_valid_i,
  output logic                                 job_ready_o,
  input  alc_status_e                          job_status_i,
  input  logic           [     ALC_HALF_W-1:0] job_half_iters_i,
  input  logic                                 job_write_i,
  // couples from alc_enc
  input  logic                                 cpl_valid_i,
  output logic                                 cpl_ready_o,
  input  logic           [                1:0] cpl_dec_i,
  input  logic           [ALC_NUM_STREAMS-1:0] cpl_code_i,
  input  logic           [ALC_NUM_STREAMS-1:0] cpl_code_en_i,
  input  logic                                 cpl_last_i,
  // job summary from alc_enc
  input  logic                                 sum_valid_i,
  output logic                                 sum_ready_o,
  input  logic                                 sum_end_err_i,
  input  logic           [   ALC_ERRCNT_W-1:0] sum_chan_errors_i,
  // write client of alc_dma
  output logic                                 wr_req_valid_o,
  input  logic                                 wr_req_ready_i,
  output alc_mem_req_t                         wr_req_o,
  output logic                                 wr_valid_o,
  input  logic                                 wr_ready_i,
  output alc_wr_beat_t                         wr_beat_o,
  input  logic                                 wr_rsp_valid_i,
  input  logic                                 wr_rsp_err_i,
  // record towards alc_jobq and release of the half
  output logic                                 rec_valid_o,
  input  logic                                 rec_ready_i,
  output alc_record_t                          rec_o,
  output logic                                 drain_done_o,
  // abort of the draining job and the status its record takes
  input  logic                                 abort_i,
  input  alc_status_e                          abort_status_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NumOut = 2;
  localparam int unsigned StreamDec = 0;
  localparam int unsigned StreamCode = 1;
  localparam int unsigned BufBeats = 2 * ALC_MAX_BEATS;
  localparam int unsigned BufIndexW = $clog2(BufBeats);
  localparam int unsigned BeatCountW = 11;
  localparam int unsigned BeatAddrW = ALC_ADDR_W - 4;
  localparam int unsigned FillW = $clog2(ALC_DATA_W);
  localparam int unsigned PackWidth = ALC_DATA_W + ALC_NUM_STREAMS;
  localparam int unsigned CouplesBeat = ALC_DATA_W / 2;
  localparam int unsigned CoupleIndexW = $clog2(CouplesBeat);
  localparam int unsigned BurstDepth = 2;
  localparam int unsigned PageBeats = 256;
  localparam int unsigned PageBeatW = 9;
  localparam int unsigned RspCountW = 8;

  typedef enum logic [2:0] {
    OU_IDLE,
    OU_RUN,
    OU_FLUSH,
    OU_SUM,
    OU_DRAIN,
    OU_RECORD,
    OU_RELEASE
  } state_e;

  typedef struct packed {
    logic                 stream;
    logic [ALC_LEN_W-1:0] len;
  } burst_t;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  state_e                         state_q;
  alc_status_e                    status_q;
  logic        [  ALC_HALF_W-1:0] half_iters_q;
  logic                           write_q;
  logic                           reenc_on;
  logic                           code_on_q;
  logic                           crc_on_q;
  logic                           end_err_q;
  logic        [ALC_ERRCNT_W-1:0] errors_q;
  logic                           wr_err_q;
  logic                           abort_q;
  alc_status_e                    abort_status_q;

  logic                           job_take;
  logic                           couple_take;
  logic                           drained;

  // The ids and mode fields are read from the drain port, whose half stays
  // in DRAINING until drain_done_o, so they need no copy here.
  assign reenc_on    = (drain_ctx_i.reenc_mode != ALC_REENC_OFF);
  assign job_ready_o = (state_q == OU_IDLE);
  assign job_take    = job_valid_i && job_ready_o;
  assign sum_ready_o = (state_q == OU_SUM);

  // ==========================================================================
  // Burst buffer bookkeeping
  // ==========================================================================

  logic [NumOut-1:0][ BeatAddrW-1:0] base_beat;
  logic [NumOut-1:0][ BeatAddrW-1:0] next_beat;
  logic [NumOut-1:0][BeatCountW-1:0] written_q;
  logic [NumOut-1:0][BeatCountW-1:0] requested_q;
  logic [NumOut-1:0][BeatCountW-1:0] read_q;
  logic [NumOut-1:0]                 finished_q;
  logic [NumOut-1:0]                 space;
  logic [NumOut-1:0]                 burst_ready;
  logic [NumOut-1:0][ ALC_LEN_W-1:0] burst_len;
  logic [NumOut-1:0]                 burst_ready_q;
  logic [NumOut-1:0][ ALC_LEN_W-1:0] burst_len_q;
  logic [NumOut-1:0]                 write_beat;
  logic [NumOut-1:0][ALC_DATA_W-1:0] write_data;
  logic [NumOut-1:0]                 read_beat;

  // The next burst starts after the beats already requested, so its address
  // is formed from the base on the drain port rather than kept.
  assign base_beat[StreamDec]  = drain_ctx_i.dec_addr[ALC_ADDR_W-1:4];
  assign base_beat[StreamCode] = drain_ctx_i.code_addr[ALC_ADDR_W-1:4];

  always_comb begin
    for (int unsigned stream = 0; stream < NumOut; stream++) begin
      next_beat[stream] = base_beat[stream] + BeatAddrW'(requested_q[stream]);
    end
  end

  always_comb begin
    for (int unsigned stream = 0; stream < NumOut; stream++) begin
      logic [BeatCountW-1:0] avail;
      logic [ PageBeatW-1:0] page_left;
      logic [BeatCountW-1:0] limit;
      avail = written_q[stream] - requested_q[stream];
      page_left = PageBeatW'(PageBeats) - PageBeatW'(next_beat[stream][7:0]);
      limit     = (page_left < PageBeatW'(ALC_MAX_BEATS)) ? BeatCountW'(page_left) :
                                                            BeatCountW'(ALC_MAX_BEATS);
      space[stream] = (written_q[stream] - read_q[stream]) < BeatCountW'(BufBeats);
      burst_ready[stream] = (avail >= limit) || (finished_q[stream] && (avail != '0));
      burst_len[stream] = (avail < limit) ? ALC_LEN_W'(avail - 1'b1) : ALC_LEN_W'(limit - 1'b1);
    end
  end

  // At least two cycles pass between two picks, so a burst decision taken
  // from the registered counts one cycle late is never stale.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_ready_q <= '0;
      burst_len_q   <= '0;
    end else if (job_take) begin
      burst_ready_q <= '0;
    end else begin
      burst_ready_q <= burst_ready;
      burst_len_q   <= burst_len;
    end
  end

  // ==========================================================================
  // Decision packing
  // ==========================================================================

  logic [  ALC_DATA_W-1:0] dec_beat_q;
  logic [CoupleIndexW-1:0] dec_index_q;
  logic [  ALC_DATA_W-1:0] dec_beat_next;

  always_comb begin
    dec_beat_next = dec_beat_q;
    dec_beat_next[{dec_index_q, 1'b0}] = cpl_dec_i[1];
    dec_beat_next[{dec_index_q, 1'b1}] = cpl_dec_i[0];
  end

  // ==========================================================================
  // Re-encoded bit packing
  // ==========================================================================

  logic [      PackWidth-1:0] pack_q;
  logic [          FillW-1:0] fill_q;
  logic [ALC_NUM_STREAMS-1:0] gathered;
  logic [                2:0] gathered_count;
  logic [      PackWidth-1:0] pack_merged;
  logic [            FillW:0] fill_sum;
  logic                       pack_full;

  always_comb begin
    gathered       = '0;
    gathered_count = '0;
    for (int unsigned lane = 0; lane < ALC_NUM_STREAMS; lane++) begin
      if (cpl_code_en_i[lane]) begin
        gathered[gathered_count] = cpl_code_i[lane];
        gathered_count           = gathered_count + 1'b1;
      end
    end
  end

  assign pack_merged = pack_q | (PackWidth'(gathered) << fill_q);
  assign fill_sum    = {1'b0, fill_q} + (FillW + 1)'(gathered_count);
  assign pack_full   = fill_sum[FillW];

  // ==========================================================================
  // Couple intake
  // ==========================================================================

  logic crc_pass;
  logic [ALC_CRC_W-1:0] crc_value;

  // After an abort the couples still in alc_enc are taken and dropped.
  assign cpl_ready_o = ((state_q == OU_RUN) && space[StreamDec] && space[StreamCode]) ||
                       (abort_q && (state_q inside {OU_RUN, OU_FLUSH, OU_SUM}));
  assign couple_take = cpl_valid_i && cpl_ready_o;

  always_comb begin
    write_beat = '0;
    write_data[StreamDec] = dec_beat_next;
    write_data[StreamCode] = pack_merged[ALC_DATA_W-1:0];
    if (couple_take) begin
      write_beat[StreamDec]  = (dec_index_q == '1) || cpl_last_i;
      write_beat[StreamCode] = code_on_q && pack_full;
    end
    if (state_q == OU_FLUSH) begin
      write_data[StreamCode] = pack_q[ALC_DATA_W-1:0];
      write_beat[StreamCode] = code_on_q && (fill_q != '0) && space[StreamCode];
    end
    if (abort_q) begin
      write_beat = '0;
    end
  end

  alc_crc #(
    .BITS(2)
  ) u_crc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .cfg_i  (drain_ctx_i.crc),
    .start_i(drain_take_i),
    .valid_i(couple_take),
    .data_i ({cpl_dec_i[0], cpl_dec_i[1]}),
    .count_i(2'd2),
    .crc_o  (crc_value),
    .pass_o (crc_pass)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_beat_q  <= '0;
      dec_index_q <= '0;
      pack_q      <= '0;
      fill_q      <= '0;
    end else if (job_take) begin
      dec_beat_q  <= '0;
      dec_index_q <= '0;
      pack_q      <= '0;
      fill_q      <= '0;
    end else if (couple_take) begin
      dec_index_q <= dec_index_q + 1'b1;
      dec_beat_q  <= write_beat[StreamDec] ? '0 : dec_beat_next;
      if (code_on_q) begin
        pack_q <= pack_full ? (pack_merged >> ALC_DATA_W) : pack_merged;
        fill_q <= fill_sum[FillW-1:0];
      end
    end
  end

  // ==========================================================================
  // Burst buffers
  // ==========================================================================

  logic [NumOut-1:0][ALC_DATA_W-1:0] buf_rdata;

  for (genvar stream = 0; stream < NumOut; stream++) begin : g_buffer
    alc_ram_1r1w #(
      .DEPTH(BufBeats),
      .WIDTH(ALC_DATA_W)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read_beat[stream]),
      .raddr_i(read_q[stream][BufIndexW-1:0]),
      .rdata_o(buf_rdata[stream]),
      .we_i   (write_beat[stream]),
      .waddr_i(written_q[stream][BufIndexW-1:0]),
      .wdata_i(write_data[stream])
    );
  end

  // ==========================================================================
  // Write requests
  // ==========================================================================

  logic                         req_valid_q;
  logic                         req_stream_q;
  alc_mem_req_t                 req_q;
  logic                         prefer_code_q;
  logic                         pick;
  logic                         pick_stream;
  logic                         req_fire;
  logic                         burst_push_ready;
  logic                         burst_valid;
  logic                         burst_pop;
  burst_t                       burst_head;
  logic         [RspCountW-1:0] responses_q;

  assign req_fire = req_valid_q && wr_req_ready_i;

  always_comb begin
    pick_stream = burst_ready_q[StreamCode] && (prefer_code_q || !burst_ready_q[StreamDec]);
    pick        = (state_q != OU_IDLE) && !abort_q && !req_valid_q && burst_push_ready &&
                  (burst_ready_q[StreamDec] || burst_ready_q[StreamCode]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q   <= 1'b0;
      req_stream_q  <= 1'b0;
      req_q         <= '0;
      prefer_code_q <= 1'b0;
    end else begin
      if (req_fire) begin
        req_valid_q <= 1'b0;
      end
      if (pick) begin
        req_valid_q   <= 1'b1;
        req_stream_q  <= pick_stream;
        req_q.addr    <= {next_beat[pick_stream], 4'h0};
        req_q.len     <= burst_len_q[pick_stream];
        prefer_code_q <= !pick_stream;
      end
    end
  end

  assign wr_req_valid_o = req_valid_q;
  assign wr_req_o       = req_q;

  // granted bursts in request order
  alc_fifo #(
    .WIDTH($bits(burst_t)),
    .DEPTH(BurstDepth)
  ) u_burst_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (req_fire),
    .in_ready_o (burst_push_ready),
    .in_data_i  ({req_stream_q, req_q.len}),
    .out_valid_o(burst_valid),
    .out_ready_i(burst_pop),
    .out_data_o (burst_head),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      responses_q <= '0;
      wr_err_q    <= 1'b0;
    end else begin
      responses_q <= responses_q + RspCountW'(req_fire) - RspCountW'(wr_rsp_valid_i);
      if (job_take) begin
        wr_err_q <= 1'b0;
      end else if (wr_rsp_valid_i && wr_rsp_err_i) begin
        wr_err_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Beat reader
  // ==========================================================================

  // The read register of the burst buffer is the beat register of the write
  // port. A beat is read only when the port is empty or its beat is taken,
  // and the buffer output holds between reads, so no beat FIFO is needed.
  logic [ALC_LEN_W-1:0] beat_index_q;
  logic                 fetch;
  logic                 fetch_last;
  logic                 beat_valid_q;
  logic                 beat_stream_q;
  logic                 beat_last_q;

  assign fetch      = burst_valid && (!beat_valid_q || wr_ready_i);
  assign fetch_last = (beat_index_q == burst_head.len);
  assign burst_pop  = fetch && fetch_last;

  always_comb begin
    read_beat = '0;
    if (fetch) begin
      read_beat[burst_head.stream] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q  <= '0;
      beat_valid_q  <= 1'b0;
      beat_stream_q <= 1'b0;
      beat_last_q   <= 1'b0;
    end else begin
      if (fetch) begin
        beat_index_q  <= fetch_last ? '0 : beat_index_q + 1'b1;
        beat_valid_q  <= 1'b1;
        beat_stream_q <= burst_head.stream;
        beat_last_q   <= fetch_last;
      end else if (wr_ready_i) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  assign wr_valid_o     = beat_valid_q;
  assign wr_beat_o.data = buf_rdata[beat_stream_q];
  assign wr_beat_o.last = beat_last_q;

  // ==========================================================================
  // Stream pointers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q   <= '0;
      requested_q <= '0;
      read_q      <= '0;
      finished_q  <= '0;
    end else if (job_take) begin
      written_q              <= '0;
      requested_q            <= '0;
      read_q                 <= '0;
      finished_q[StreamDec]  <= !job_write_i;
      finished_q[StreamCode] <= !job_write_i || !reenc_on;
    end else begin
      for (int unsigned stream = 0; stream < NumOut; stream++) begin
        if (write_beat[stream]) begin
          written_q[stream] <= written_q[stream] + 1'b1;
        end
        if (read_beat[stream]) begin
          read_q[stream] <= read_q[stream] + 1'b1;
        end
        if (pick && (pick_stream == stream[0])) begin
          requested_q[stream] <= requested_q[stream] + BeatCountW'(burst_len_q[stream]) + 1'b1;
        end
      end
      if (couple_take && cpl_last_i) begin
        finished_q[StreamDec] <= 1'b1;
      end
      if ((state_q == OU_FLUSH) && ((fill_q == '0) || write_beat[StreamCode] || !code_on_q)) begin
        finished_q[StreamCode] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sequencing and record
  // ==========================================================================

  // An aborted job writes no more bursts but still sends the beats of every
  // granted burst and waits for all responses.
  assign drained = (abort_q || ((finished_q == '1) && (written_q == requested_q))) &&
                   !req_valid_q && !burst_valid && !wr_valid_o &&
                   (responses_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q        <= 1'b0;
      abort_status_q <= ALC_ST_ABORTED;
    end else if (job_take) begin
      abort_q        <= abort_i;
      abort_status_q <= abort_status_i;
    end else if (abort_i && !abort_q && (state_q inside {OU_RUN, OU_FLUSH, OU_SUM, OU_DRAIN})) begin
      abort_q        <= 1'b1;
      abort_status_q <= abort_status_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= OU_IDLE;
      status_q     <= ALC_ST_OK;
      half_iters_q <= '0;
      write_q      <= 1'b0;
      code_on_q    <= 1'b0;
      crc_on_q     <= 1'b0;
      end_err_q    <= 1'b0;
      errors_q     <= '0;
    end else begin
      unique case (state_q)
        OU_IDLE: begin
          if (job_take) begin
            status_q     <= job_status_i;
            half_iters_q <= job_half_iters_i;
            write_q      <= job_write_i;
            code_on_q    <= job_write_i && reenc_on;
            crc_on_q     <= job_write_i && (drain_ctx_i.crc.len != '0);
            end_err_q    <= 1'b0;
            errors_q     <= '0;
            state_q      <= job_write_i ? OU_RUN : OU_SUM;
          end
        end

        OU_RUN: begin
          if (abort_q) begin
            state_q <= OU_SUM;
          end else if (couple_take && cpl_last_i) begin
            state_q <= OU_FLUSH;
          end
        end

        OU_FLUSH: begin
          if (abort_q || (fill_q == '0) || write_beat[StreamCode] || !code_on_q) begin
            state_q <= OU_SUM;
          end
        end

        OU_SUM: begin
          if (sum_valid_i) begin
            end_err_q <= sum_end_err_i;
            errors_q  <= sum_chan_errors_i;
            state_q   <= OU_DRAIN;
          end
        end

        OU_DRAIN: begin
          if (drained && (abort_q || !abort_i)) begin
            state_q <= OU_RECORD;
          end
        end

        OU_RECORD: begin
          if (rec_ready_i) begin
            state_q <= OU_RELEASE;
          end
        end

        OU_RELEASE: begin
          state_q <= OU_IDLE;
        end

        default: begin
          state_q <= OU_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    rec_o        = '0;
    rec_o.tag    = drain_ctx_i.tag;
    rec_o.ring   = drain_ctx_i.ring;
    rec_o.slot   = drain_ctx_i.slot;
    rec_o.status = abort_q ? abort_status_q : wr_err_q ? ALC_ST_WRITE_ERR : status_q;
    if (write_q && !abort_q) begin
      rec_o.half_iters  = half_iters_q;
      rec_o.crc_checked = crc_on_q;
      rec_o.crc_pass    = crc_on_q && crc_pass;
      rec_o.crc_value   = crc_on_q ? crc_value : '0;
      rec_o.chan_errors = errors_q;
      rec_o.enc_end_err = end_err_q;
    end
  end

  assign rec_valid_o  = (state_q == OU_RECORD);
  assign drain_done_o = (state_q == OU_RELEASE);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_out_req_hold, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ALC_ASSERT_HANDSHAKE(a_out_beat_hold, wr_valid_o, wr_ready_i, wr_beat_o)
  `ALC_ASSERT_HANDSHAKE(a_out_rec_hold, rec_valid_o, rec_ready_i, rec_o)
  `ALC_ASSERT_HANDSHAKE(a_out_job_hold, job_valid_i, job_ready_o, job_status_i)
  `ALC_ASSERT_HANDSHAKE(a_out_cpl_hold, cpl_valid_i, cpl_ready_o, cpl_dec_i)
  `ALC_ASSERT_HANDSHAKE(a_out_sum_hold, sum_valid_i, sum_ready_o, sum_chan_errors_i)
  `ALC_ASSERT_IMPLY(a_out_no_4k_cross, wr_req_valid_o,
                    {1'b0, wr_req_o.addr[11:4]} + 9'(wr_req_o.len) < 9'(PageBeats))
  `ALC_ASSERT_IMPLY(
    a_out_aligned, drain_take_i,
    (drain_ctx_i.dec_addr[3:0] == '0) && (!reenc_on || (drain_ctx_i.code_addr[3:0] == '0)))
  `ALC_ASSERT_IMPLY(a_out_rsp_expected, wr_rsp_valid_i, responses_q != '0)
  `ALC_ASSERT_IMPLY(a_out_buffer_dec, write_beat[StreamDec], space[StreamDec])
  `ALC_ASSERT_IMPLY(a_out_buffer_code, write_beat[StreamCode], space[StreamCode])
  `ALC_ASSERT_IMPLY(a_out_abort_no_pick, abort_q, !pick)
  `ALC_ASSERT_IMPLY(a_out_abort_no_write, abort_q, write_beat == '0)
  `ALC_ASSERT_IMPLY(a_out_abort_status, rec_valid_o && abort_q,
                    (rec_o.status == ALC_ST_ABORTED) || (rec_o.status == ALC_ST_TIMEOUT))
  `ALC_ASSERT_IMPLY(a_out_take_idle, drain_take_i, (state_q == OU_IDLE) && !job_valid_i)
  `ALC_ASSERT_NEXT(a_out_ctx_stable,
                   drain_take_i || ((state_q != OU_IDLE) && (state_q != OU_RELEASE)),
                   $stable(drain_ctx_i))
  `ALC_ASSERT_IMPLY(a_out_beat_in_buffer, fetch,
                    read_q[burst_head.stream] != written_q[burst_head.stream])

endmodule
