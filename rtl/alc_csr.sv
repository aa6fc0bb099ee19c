// ============================================================================
// alc_csr.sv : AXI4-Lite registers and profile tables
// ============================================================================

`include "alc_assert.svh"

module alc_csr
  import alc_pkg::*;
#(
  parameter  int unsigned NUM_CORES     = 16,
  parameter  int unsigned MAX_COUPLES   = 2048,
  parameter  int unsigned ADDR_WIDTH    = 40,
  localparam int unsigned ProfAddrWidth = ALC_PROFILE_W + 7
) (
  input logic clk_i,
  input logic rst_ni,

  // AXI4-Lite subordinate
  input  logic                         s_axil_awvalid_i,
  output logic                         s_axil_awready_o,
  input  logic [  ALC_LITE_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [                  2:0] s_axil_awprot_i,
  input  logic                         s_axil_wvalid_i,
  output logic                         s_axil_wready_o,
  input  logic [  ALC_LITE_DATA_W-1:0] s_axil_wdata_i,
  input  logic [ALC_LITE_DATA_W/8-1:0] s_axil_wstrb_i,
  output logic                         s_axil_bvalid_o,
  input  logic                         s_axil_bready_i,
  output logic [                  1:0] s_axil_bresp_o,
  input  logic                         s_axil_arvalid_i,
  output logic                         s_axil_arready_o,
  input  logic [  ALC_LITE_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [                  2:0] s_axil_arprot_i,
  output logic                         s_axil_rvalid_o,
  input  logic                         s_axil_rready_i,
  output logic [  ALC_LITE_DATA_W-1:0] s_axil_rdata_o,
  output logic [                  1:0] s_axil_rresp_o,

  // rings
  output alc_ring_cfg_t  [ALC_NUM_RINGS-1:0] ring_cfg_o,
  input  alc_ring_stat_t [ALC_NUM_RINGS-1:0] ring_stat_i,
  input  logic           [ALC_NUM_RINGS-1:0] ring_reads_pending_i,
  output logic           [ALC_NUM_RINGS-1:0] ring_clear_o,
  output alc_cring_cfg_t                     cring_cfg_o,
  input  logic           [   ALC_SLOT_W-1:0] cring_prod_i,
  input  logic                               cring_writing_i,
  output logic                               cring_clear_o,
  output logic                               dispatch_hold_o,

  // profile table reads
  input  logic                       prof_rd_valid_i,
  output logic                       prof_rd_ready_o,
  input  logic [  ProfAddrWidth-1:0] prof_rd_addr_i,
  output logic                       prof_rd_data_valid_o,
  output logic [ALC_LITE_DATA_W-1:0] prof_rd_data_o,

  // profile references
  output logic [ALC_NUM_PROFILES-1:0] prof_enabled_o,
  input  logic                        prof_take_i,
  input  logic [   ALC_PROFILE_W-1:0] prof_take_idx_i,
  input  logic                        prof_drop_i,
  input  logic [   ALC_PROFILE_W-1:0] prof_drop_idx_i,

  // status and events
  output logic           [ALC_WDOG_W-1:0] wdog_limit_o,
  input  alc_irq_event_t                  irq_event_i,
  input  alc_err_event_t                  err_event_i,
  output logic                            cwerr_clear_o,
  input  logic           [ NUM_CORES-1:0] core_busy_i,
  output logic                            irq_o
);

  // ==========================================================================
  // Local constants
  // ==========================================================================

  localparam int unsigned DataWidth = ALC_LITE_DATA_W;
  localparam int unsigned StrbWidth = ALC_LITE_DATA_W / 8;
  localparam int unsigned WordWidth = ALC_LITE_ADDR_W - 2;
  localparam int unsigned RefWidth = 8;
  localparam int unsigned IrqWidth = 8;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // global register word indices
  localparam logic [5:0] GlbId = 6'(ALC_REG_ID >> 2);
  localparam logic [5:0] GlbConfig = 6'(ALC_REG_CONFIG >> 2);
  localparam logic [5:0] GlbCtrl = 6'(ALC_REG_CTRL >> 2);
  localparam logic [5:0] GlbStatus = 6'(ALC_REG_STATUS >> 2);
  localparam logic [5:0] GlbIrqEnable = 6'(ALC_REG_IRQ_ENABLE >> 2);
  localparam logic [5:0] GlbIrqStatus = 6'(ALC_REG_IRQ_STATUS >> 2);
  localparam logic [5:0] GlbErrStatus = 6'(ALC_REG_ERR_STATUS >> 2);
  localparam logic [5:0] GlbErrInfo = 6'(ALC_REG_ERR_INFO >> 2);
  localparam logic [5:0] GlbErrTag = 6'(ALC_REG_ERR_TAG >> 2);
  localparam logic [5:0] GlbWdogLimit = 6'(ALC_REG_WDOG_LIMIT >> 2);
  localparam logic [5:0] GlbCwerrSlot = 6'(ALC_REG_CWERR_SLOT >> 2);
  localparam logic [5:0] GlbCwerrTag = 6'(ALC_REG_CWERR_TAG >> 2);
  localparam logic [5:0] GlbCoreBusy = 6'(ALC_REG_CORE_BUSY >> 2);

  // ring register word indices
  localparam logic [2:0] RingBaseLo = 3'(ALC_RING_BASE_LO >> 2);
  localparam logic [2:0] RingBaseHi = 3'(ALC_RING_BASE_HI >> 2);
  localparam logic [2:0] RingSize = 3'(ALC_RING_SIZE >> 2);
  localparam logic [2:0] RingProd = 3'(ALC_RING_PROD >> 2);
  localparam logic [2:0] RingCons = 3'(ALC_RING_CONS >> 2);
  localparam logic [2:0] RingCtrl = 3'(ALC_RING_CTRL >> 2);
  localparam logic [2:0] RingStatus = 3'(ALC_RING_STATUS >> 2);

  // profile word indices
  localparam logic [6:0] ProfCtrl = 7'(ALC_PROF_CTRL >> 2);
  localparam logic [6:0] ProfStatus = 7'(ALC_PROF_STATUS >> 2);
  localparam logic [6:0] ProfCrcLen = 7'(ALC_PROF_CRC_LEN >> 2);
  localparam logic [6:0] ProfCircValid = 7'(ALC_PROF_CIRC_VALID >> 2);
  localparam logic [6:0] ProfCircRow0 = 7'(ALC_PROF_CIRC_ROW0 >> 2);
  localparam logic [6:0] ProfScale0 = 7'(ALC_PROF_SCALE0 >> 2);
  localparam logic [6:0] ProfMask0 = 7'(ALC_PROF_MASK0 >> 2);
  localparam logic [6:0] ProfTableEnd = 7'(ALC_PROF_TABLE_END >> 2);
  localparam int unsigned CircRows = 7;
  localparam int unsigned ScaleWords = 4;
  localparam int unsigned MaskWords = 7;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef enum logic [1:0] {
    AREA_GLOBAL,
    AREA_RING,
    AREA_CRING,
    AREA_PROFILE
  } area_e;

  typedef struct packed {
    logic                     mapped;
    logic                     table_word;
    area_e                    area;
    logic [1:0]               ring;
    logic [2:0]               ring_reg;
    logic [5:0]               global_reg;
    logic [ALC_PROFILE_W-1:0] profile;
    logic [6:0]               prof_word;
  } decode_t;

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_RAM_READ,
    WR_RAM_MERGE,
    WR_RAM_WRITE,
    WR_RESP
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_RAM_READ,
    RD_RAM_DATA,
    RD_RESP
  } rd_state_e;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  function automatic logic table_word_valid(input logic [6:0] word);
    logic valid;
    valid = 1'b0;
    if (word >= 7'd2 && word <= ProfCrcLen) begin
      valid = 1'b1;
    end else if (word == ProfCircValid) begin
      valid = 1'b1;
    end else if (word >= ProfCircRow0 && word < ProfCircRow0 + 7'(CircRows)) begin
      valid = 1'b1;
    end else if (word >= ProfScale0 && word < ProfScale0 + 7'(ScaleWords)) begin
      valid = 1'b1;
    end else if (word >= ProfMask0 && word < ProfTableEnd) begin
      valid = (word[2:0] < 3'(MaskWords));
    end
    return valid;
  endfunction

  function automatic decode_t decode(input logic [WordWidth-1:0] word);
    decode_t result;
    result            = '0;
    result.ring       = word[4:3];
    result.ring_reg   = word[2:0];
    result.global_reg = word[5:0];
    result.profile    = word[9:7];
    result.prof_word  = word[6:0];
    if (word < WordWidth'(ALC_REG_RING_BASE >> 2)) begin
      result.area   = AREA_GLOBAL;
      result.mapped = (result.global_reg <= GlbCoreBusy);
    end else if (word < WordWidth'(ALC_REG_CRING_BASE >> 2)) begin
      result.area   = AREA_RING;
      result.mapped = (result.ring_reg <= RingStatus);
    end else if (word < WordWidth'((ALC_REG_CRING_BASE + ALC_REG_RING_STRIDE) >> 2)) begin
      result.area   = AREA_CRING;
      result.mapped = (result.ring_reg <= RingStatus);
    end else if (word[13:10] == 4'h1) begin
      result.area = AREA_PROFILE;
      result.table_word = table_word_valid(result.prof_word);
      result.mapped     = result.table_word || (result.prof_word == ProfCtrl) ||
                          (result.prof_word == ProfStatus);
    end
    return result;
  endfunction

  function automatic logic [DataWidth-1:0] strobe_merge(input logic [DataWidth-1:0] old_value,
                                                        input logic [DataWidth-1:0] new_value,
                                                        input logic [StrbWidth-1:0] strobe);
    logic [DataWidth-1:0] result;
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      result[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  logic                                             live_q;

  logic                                             aw_held_q;
  logic        [ ALC_LITE_ADDR_W-1:0]               aw_addr_q;
  logic                                             w_held_q;
  logic        [       DataWidth-1:0]               w_data_q;
  logic        [       StrbWidth-1:0]               w_strb_q;
  wr_state_e                                        wr_state_q;
  logic        [       DataWidth-1:0]               wr_merge_q;
  logic        [                 1:0]               b_resp_q;

  logic                                             ar_held_q;
  logic        [ ALC_LITE_ADDR_W-1:0]               ar_addr_q;
  rd_state_e                                        rd_state_q;
  logic        [       DataWidth-1:0]               r_data_q;
  logic        [                 1:0]               r_resp_q;

  logic                                             dispatch_hold_q;
  logic        [        IrqWidth-1:0]               irq_enable_q;
  logic        [        IrqWidth-1:0]               irq_status_q;
  logic                                             err_valid_q;
  logic                                             err_overflow_q;
  alc_status_e                                      err_code_q;
  logic        [      ALC_SLOT_W-1:0]               err_slot_q;
  logic        [      ALC_RING_W-1:0]               err_ring_q;
  logic        [       ALC_TAG_W-1:0]               err_tag_q;
  logic        [      ALC_WDOG_W-1:0]               wdog_limit_q;
  logic                                             cwerr_pending_q;
  logic        [      ALC_SLOT_W-1:0]               cwerr_slot_q;
  logic        [       ALC_TAG_W-1:0]               cwerr_tag_q;

  logic        [ALC_NUM_PROFILES-1:0]               prof_enable;
  logic        [ALC_NUM_PROFILES-1:0][RefWidth-1:0] prof_refs;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  decode_t                                          wr_decode;
  decode_t                                          rd_decode;
  logic                                             wr_start;
  logic                                             rd_start;
  logic                                             wr_commit;
  logic                                             wr_locked;
  logic                                             wr_refused;

  assign wr_decode        = decode(aw_addr_q[ALC_LITE_ADDR_W-1:2]);
  assign rd_decode        = decode(ar_addr_q[ALC_LITE_ADDR_W-1:2]);

  assign s_axil_awready_o = live_q && !aw_held_q;
  assign s_axil_wready_o  = live_q && !w_held_q;
  assign s_axil_arready_o = live_q && !ar_held_q;
  assign s_axil_bvalid_o  = (wr_state_q == WR_RESP);
  assign s_axil_bresp_o   = b_resp_q;
  assign s_axil_rvalid_o  = (rd_state_q == RD_RESP);
  assign s_axil_rdata_o   = r_data_q;
  assign s_axil_rresp_o   = r_resp_q;

  assign wr_start         = (wr_state_q == WR_IDLE) && aw_held_q && w_held_q;
  assign rd_start         = (rd_state_q == RD_IDLE) && ar_held_q;

  // write refusals
  always_comb begin
    wr_locked  = prof_enable[wr_decode.profile] || (prof_refs[wr_decode.profile] != '0);
    wr_refused = !wr_decode.mapped;
    unique case (wr_decode.area)
      AREA_GLOBAL: begin
        wr_refused = wr_refused || !(wr_decode.global_reg inside
                     {GlbCtrl, GlbIrqEnable, GlbIrqStatus, GlbErrStatus, GlbWdogLimit,
                      GlbCwerrSlot});
      end
      AREA_RING: begin
        wr_refused = wr_refused || (wr_decode.ring_reg inside {RingCons, RingStatus}) ||
                     ((wr_decode.ring_reg inside {RingBaseLo, RingBaseHi, RingSize}) &&
                      (ring_cfg_o[wr_decode.ring].enable || ring_reads_pending_i[wr_decode.ring]));
      end
      AREA_CRING: begin
        wr_refused = wr_refused || (wr_decode.ring_reg inside {RingProd, RingStatus}) ||
                     ((wr_decode.ring_reg inside {RingBaseLo, RingBaseHi, RingSize}) &&
                      (cring_cfg_o.enable || cring_writing_i));
      end
      default: begin
        wr_refused = wr_refused || (wr_decode.prof_word == ProfStatus) ||
                     (wr_decode.table_word && wr_locked);
      end
    endcase
  end

  // flop registers change in the cycle the write starts
  assign wr_commit = wr_start && !wr_refused && !wr_decode.table_word;

  // ==========================================================================
  // Profile tables
  // ==========================================================================

  logic [DataWidth-1:0] ram_rdata;
  logic                 wr_ram_want;
  logic                 wr_ram_write;
  logic                 wr_ram_grant;
  logic                 rd_ram_want;
  logic                 rd_ram_grant;
  logic                 prof_enable_write;

  assign wr_ram_want = (wr_state_q == WR_RAM_READ) || (wr_state_q == WR_RAM_WRITE);
  assign wr_ram_write = (wr_state_q == WR_RAM_WRITE);
  assign rd_ram_want = (rd_state_q == RD_RAM_READ);
  assign prof_enable_write = wr_commit && (wr_decode.area == AREA_PROFILE) &&
                             (wr_decode.prof_word == ProfCtrl) && w_strb_q[0];

  alc_csr_prof #(
    .REF_WIDTH(RefWidth)
  ) u_prof (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .live_i              (live_q),
    .prof_rd_valid_i     (prof_rd_valid_i),
    .prof_rd_ready_o     (prof_rd_ready_o),
    .prof_rd_addr_i      (prof_rd_addr_i),
    .prof_rd_data_valid_o(prof_rd_data_valid_o),
    .prof_rd_data_o      (prof_rd_data_o),
    .prof_take_i         (prof_take_i),
    .prof_take_idx_i     (prof_take_idx_i),
    .prof_drop_i         (prof_drop_i),
    .prof_drop_idx_i     (prof_drop_idx_i),
    .wr_ram_want_i       (wr_ram_want),
    .wr_ram_write_i      (wr_ram_write),
    .wr_ram_grant_o      (wr_ram_grant),
    .wr_ram_addr_i       ({wr_decode.profile, wr_decode.prof_word}),
    .wr_ram_data_i       (wr_merge_q),
    .rd_ram_want_i       (rd_ram_want),
    .rd_ram_grant_o      (rd_ram_grant),
    .rd_ram_addr_i       ({rd_decode.profile, rd_decode.prof_word}),
    .ram_rdata_o         (ram_rdata),
    .enable_write_i      (prof_enable_write),
    .enable_profile_i    (wr_decode.profile),
    .enable_value_i      (w_data_q[0]),
    .prof_enabled_o      (prof_enable),
    .prof_refs_o         (prof_refs)
  );

  // ==========================================================================
  // Write channel
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      aw_held_q  <= 1'b0;
      w_held_q   <= 1'b0;
      wr_state_q <= WR_IDLE;
      b_resp_q   <= RespOkay;
    end else begin
      live_q <= 1'b1;

      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
      end

      unique case (wr_state_q)
        WR_IDLE: begin
          if (wr_start) begin
            b_resp_q <= wr_refused ? RespSlvErr : RespOkay;
            if (!wr_refused && wr_decode.table_word) begin
              wr_state_q <= (w_strb_q == '1) ? WR_RAM_WRITE : WR_RAM_READ;
            end else begin
              wr_state_q <= WR_RESP;
            end
          end
        end
        WR_RAM_READ: begin
          if (wr_ram_grant) begin
            wr_state_q <= WR_RAM_MERGE;
          end
        end
        WR_RAM_MERGE: begin
          wr_state_q <= WR_RAM_WRITE;
        end
        WR_RAM_WRITE: begin
          if (wr_ram_grant) begin
            wr_state_q <= WR_RESP;
          end
        end
        default: begin
          if (s_axil_bready_i) begin
            wr_state_q <= WR_IDLE;
            aw_held_q  <= 1'b0;
            w_held_q   <= 1'b0;
          end
        end
      endcase
    end
  end

  // The captured request and the merged table word are payload behind the
  // held flags and the write state, so they carry no reset.
  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid_i && s_axil_awready_o) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (s_axil_wvalid_i && s_axil_wready_o) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
    if (wr_start) begin
      wr_merge_q <= w_data_q;
    end else if (wr_state_q == WR_RAM_MERGE) begin
      wr_merge_q <= strobe_merge(ram_rdata, w_data_q, w_strb_q);
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================

  logic [DataWidth-1:0] flop_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q  <= 1'b0;
      rd_state_q <= RD_IDLE;
      r_resp_q   <= RespOkay;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_held_q <= 1'b1;
      end

      unique case (rd_state_q)
        RD_IDLE: begin
          if (rd_start) begin
            r_resp_q <= rd_decode.mapped ? RespOkay : RespSlvErr;
            if (rd_decode.mapped && rd_decode.table_word) begin
              rd_state_q <= RD_RAM_READ;
            end else begin
              rd_state_q <= RD_RESP;
            end
          end
        end
        RD_RAM_READ: begin
          if (rd_ram_grant) begin
            rd_state_q <= RD_RAM_DATA;
          end
        end
        RD_RAM_DATA: begin
          rd_state_q <= RD_RESP;
        end
        default: begin
          if (s_axil_rready_i) begin
            rd_state_q <= RD_IDLE;
            ar_held_q  <= 1'b0;
          end
        end
      endcase
    end
  end

  // the read address and data are payload behind ar_held_q and the read state
  always_ff @(posedge clk_i) begin
    if (s_axil_arvalid_i && s_axil_arready_o) begin
      ar_addr_q <= s_axil_araddr_i;
    end
    if (rd_start) begin
      r_data_q <= rd_decode.mapped ? flop_rdata : '0;
    end else if (rd_state_q == RD_RAM_DATA) begin
      r_data_q <= ram_rdata;
    end
  end

  // read mux of the flop registers
  logic [ALC_NUM_RINGS-1:0] rings_active;
  logic                     cring_full;
  logic [   ALC_SLOT_W-1:0] cring_mask;

  assign cring_mask = ALC_SLOT_W'((32'd1 << cring_cfg_o.log2size) - 1);
  assign cring_full = (((cring_prod_i + 1'b1) & cring_mask) == (cring_cfg_o.cons & cring_mask));

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      rings_active[ring] = ring_cfg_o[ring].enable && !ring_stat_i[ring].halted;
    end
  end

  // value of a flop register as the register port reads it
  function automatic logic [DataWidth-1:0] register_value(input decode_t target);
    logic [DataWidth-1:0] value;
    value = '0;
    if (target.mapped && !target.table_word) begin
      unique case (target.area)
        AREA_GLOBAL: begin
          unique case (target.global_reg)
            GlbId:        value = ALC_ID_VALUE;
            GlbConfig:    value = {4'd0, 8'(ADDR_WIDTH), 12'(MAX_COUPLES), 8'(NUM_CORES)};
            GlbCtrl:      value = {31'd0, dispatch_hold_q};
            GlbStatus:    value = {29'd0, cwerr_pending_q, |core_busy_i, |rings_active};
            GlbIrqEnable: value = 32'(irq_enable_q);
            GlbIrqStatus: value = 32'(irq_status_q);
            GlbErrStatus: value = {16'd0, err_code_q, 6'd0, err_overflow_q, err_valid_q};
            GlbErrInfo:   value = {14'd0, err_ring_q, err_slot_q};
            GlbErrTag:    value = err_tag_q;
            GlbWdogLimit: value = wdog_limit_q;
            GlbCwerrSlot: value = {cwerr_pending_q, 15'd0, cwerr_slot_q};
            GlbCwerrTag:  value = cwerr_tag_q;
            GlbCoreBusy:  value = 32'(core_busy_i);
            default:      value = '0;
          endcase
        end
        AREA_RING: begin
          unique case (target.ring_reg)
            RingBaseLo: value = ring_cfg_o[target.ring].base[31:0];
            RingBaseHi: value = 32'(ring_cfg_o[target.ring].base[ALC_ADDR_W-1:32]);
            RingSize: value = 32'(ring_cfg_o[target.ring].log2size);
            RingProd: value = 32'(ring_cfg_o[target.ring].prod);
            RingCons: value = 32'(ring_stat_i[target.ring].cons);
            RingCtrl:
            value = {30'd0, ring_cfg_o[target.ring].abort_req, ring_cfg_o[target.ring].enable};
            RingStatus: begin
              value = {
                28'd0,
                ring_reads_pending_i[target.ring],
                ring_stat_i[target.ring].abort_busy,
                ring_stat_i[target.ring].halted,
                ring_stat_i[target.ring].active
              };
            end
            default: value = '0;
          endcase
        end
        AREA_CRING: begin
          unique case (target.ring_reg)
            RingBaseLo: value = cring_cfg_o.base[31:0];
            RingBaseHi: value = 32'(cring_cfg_o.base[ALC_ADDR_W-1:32]);
            RingSize:   value = 32'(cring_cfg_o.log2size);
            RingProd:   value = 32'(cring_prod_i);
            RingCons:   value = 32'(cring_cfg_o.cons);
            RingCtrl:   value = {31'd0, cring_cfg_o.enable};
            RingStatus: value = {30'd0, cring_writing_i, cring_full};
            default:    value = '0;
          endcase
        end
        default: begin
          if (target.prof_word == ProfCtrl) begin
            value = {31'd0, prof_enable[target.profile]};
          end else begin
            value = {
              16'd0,
              prof_refs[target.profile],
              6'd0,
              prof_enable[target.profile] || (prof_refs[target.profile] != '0),
              prof_enable[target.profile]
            };
          end
        end
      endcase
    end
    return value;
  endfunction

  assign flop_rdata = register_value(rd_decode);

  // ==========================================================================
  // Flop registers
  // ==========================================================================

  logic [DataWidth-1:0] wr_ones;
  logic [ IrqWidth-1:0] irq_set;
  logic                 err_clear;
  logic                 ring_write;
  logic                 cring_write;
  logic                 cwerr_clear;

  // Byte lanes without a strobe keep their bits, so every register is merged
  // with its own value and the port needs no second read select.
  assign wr_ones = strobe_merge('0, w_data_q, w_strb_q);

  assign irq_set = {
    irq_event_i.abort_done,
    irq_event_i.cwrite_err,
    irq_event_i.ring_halt,
    irq_event_i.job_err,
    irq_event_i.record_done
  };

  assign ring_write = wr_commit && (wr_decode.area == AREA_RING);
  assign cring_write = wr_commit && (wr_decode.area == AREA_CRING);
  assign err_clear   = wr_commit && (wr_decode.area == AREA_GLOBAL) &&
                       (wr_decode.global_reg == GlbErrStatus) && wr_ones[0];
  assign cwerr_clear = wr_commit && (wr_decode.area == AREA_GLOBAL) &&
                       (wr_decode.global_reg == GlbCwerrSlot) && wr_ones[31] && cwerr_pending_q;

  // global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_hold_q <= 1'b0;
      irq_enable_q    <= '0;
      irq_status_q    <= '0;
      err_valid_q     <= 1'b0;
      err_overflow_q  <= 1'b0;
      err_code_q      <= ALC_ST_OK;
      err_slot_q      <= '0;
      err_ring_q      <= '0;
      err_tag_q       <= '0;
      wdog_limit_q    <= '0;
      cwerr_pending_q <= 1'b0;
      cwerr_slot_q    <= '0;
      cwerr_tag_q     <= '0;
      cwerr_clear_o   <= 1'b0;
    end else begin
      cwerr_clear_o <= cwerr_clear;

      if (wr_commit && (wr_decode.area == AREA_GLOBAL)) begin
        unique case (wr_decode.global_reg)
          GlbCtrl:      dispatch_hold_q <= w_strb_q[0] ? w_data_q[0] : dispatch_hold_q;
          GlbIrqEnable: irq_enable_q <= w_strb_q[0] ? w_data_q[IrqWidth-1:0] : irq_enable_q;
          GlbWdogLimit: wdog_limit_q <= strobe_merge(wdog_limit_q, w_data_q, w_strb_q);
          default:      ;
        endcase
      end

      // event set wins over a clear in the same cycle
      irq_status_q <= irq_set |
                      (irq_status_q & ~((wr_commit && (wr_decode.area == AREA_GLOBAL) &&
                                         (wr_decode.global_reg == GlbIrqStatus)) ?
                                        wr_ones[IrqWidth-1:0] : '0));

      // first error capture
      if (err_clear) begin
        err_valid_q    <= 1'b0;
        err_overflow_q <= 1'b0;
      end
      if (err_event_i.valid) begin
        if (!err_valid_q || err_clear) begin
          err_valid_q <= 1'b1;
          err_code_q  <= err_event_i.status;
          err_slot_q  <= err_event_i.slot;
          err_ring_q  <= err_event_i.ring;
          err_tag_q   <= err_event_i.tag;
        end else begin
          err_overflow_q <= 1'b1;
        end
      end

      // completion write error, slot and tag ride on the error event port
      if (cwerr_clear) begin
        cwerr_pending_q <= 1'b0;
      end
      if (irq_event_i.cwrite_err) begin
        cwerr_pending_q <= 1'b1;
        cwerr_slot_q    <= err_event_i.slot;
        cwerr_tag_q     <= err_event_i.tag;
      end
    end
  end

  // descriptor and completion rings
  alc_csr_ring u_ring (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ring_write_i (ring_write),
    .cring_write_i(cring_write),
    .ring_i       (wr_decode.ring),
    .reg_i        (wr_decode.ring_reg),
    .value_i      (w_data_q),
    .strobe_i     (w_strb_q),
    .abort_set_i  (wr_ones[1]),
    .abort_done_i (irq_event_i.abort_done),
    .ring_cfg_o   (ring_cfg_o),
    .ring_clear_o (ring_clear_o),
    .cring_cfg_o  (cring_cfg_o),
    .cring_clear_o(cring_clear_o)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign dispatch_hold_o = dispatch_hold_q;
  assign prof_enabled_o  = prof_enable;
  assign wdog_limit_o    = wdog_limit_q;
  assign irq_o           = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_csr_aw_hold, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `ALC_ASSERT_HANDSHAKE(a_csr_w_hold, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i,
                                                                         s_axil_wstrb_i})
  `ALC_ASSERT_HANDSHAKE(a_csr_ar_hold, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)
  `ALC_ASSERT_HANDSHAKE(a_csr_b_hold, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `ALC_ASSERT_HANDSHAKE(a_csr_r_hold, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o,
                                                                         s_axil_rresp_o})
  `ALC_ASSERT_KNOWN(a_csr_irq_known, irq_o)

  // protection and byte address bits are ignored
  logic unused_bits;
  assign unused_bits = ^{s_axil_awprot_i, s_axil_arprot_i, aw_addr_q[1:0], ar_addr_q[1:0],
                         wr_ones[30:8]};

endmodule
