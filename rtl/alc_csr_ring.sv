// ============================================================================
// alc_csr_ring.sv : descriptor and completion ring registers
// ============================================================================

`include "alc_assert.svh"

module alc_csr_ring
  import alc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // committed register writes
    input logic                       ring_write_i,
    input logic                       cring_write_i,
    input logic [     ALC_RING_W-1:0] ring_i,
    input logic [                2:0] reg_i,
    input logic [ALC_LITE_DATA_W-1:0] value_i,
    input logic                       abort_set_i,
    input logic [  ALC_NUM_RINGS-1:0] abort_done_i,

    // ring registers
    output alc_ring_cfg_t  [ALC_NUM_RINGS-1:0] ring_cfg_o,
    output logic           [ALC_NUM_RINGS-1:0] ring_clear_o,
    output alc_cring_cfg_t                     cring_cfg_o,
    output logic                               cring_clear_o
);

  localparam logic [2:0] RingBaseLo = 3'(ALC_RING_BASE_LO >> 2);
  localparam logic [2:0] RingBaseHi = 3'(ALC_RING_BASE_HI >> 2);
  localparam logic [2:0] RingSize = 3'(ALC_RING_SIZE >> 2);
  localparam logic [2:0] RingProd = 3'(ALC_RING_PROD >> 2);
  localparam logic [2:0] RingCons = 3'(ALC_RING_CONS >> 2);
  localparam logic [2:0] RingCtrl = 3'(ALC_RING_CTRL >> 2);

  // ==========================================================================
  // Descriptor rings
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_cfg_o   <= '0;
      ring_clear_o <= '0;
    end else begin
      ring_clear_o <= '0;

      if (ring_write_i) begin
        unique case (reg_i)
          RingBaseLo: ring_cfg_o[ring_i].base[31:0] <= {value_i[31:6], 6'd0};
          RingBaseHi: ring_cfg_o[ring_i].base[ALC_ADDR_W-1:32] <= value_i[ALC_ADDR_W-33:0];
          RingSize: begin
            ring_cfg_o[ring_i].log2size <= value_i[ALC_LOG2SIZE_W-1:0];
            ring_cfg_o[ring_i].prod     <= '0;
            ring_clear_o[ring_i]        <= 1'b1;
          end
          RingProd:   ring_cfg_o[ring_i].prod <= value_i[ALC_SLOT_W-1:0];
          RingCtrl: begin
            ring_cfg_o[ring_i].enable <= value_i[0];
            if (abort_set_i) begin
              ring_cfg_o[ring_i].abort_req <= 1'b1;
            end
          end
          default:    ;
        endcase
      end

      // a finished abort disables its ring
      for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
        if (abort_done_i[ring]) begin
          ring_cfg_o[ring].abort_req <= 1'b0;
          ring_cfg_o[ring].enable    <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Completion ring
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cring_cfg_o   <= '0;
      cring_clear_o <= 1'b0;
    end else begin
      cring_clear_o <= 1'b0;

      if (cring_write_i) begin
        unique case (reg_i)
          RingBaseLo: cring_cfg_o.base[31:0] <= {value_i[31:4], 4'd0};
          RingBaseHi: cring_cfg_o.base[ALC_ADDR_W-1:32] <= value_i[ALC_ADDR_W-33:0];
          RingSize: begin
            cring_cfg_o.log2size <= value_i[ALC_LOG2SIZE_W-1:0];
            cring_cfg_o.cons     <= '0;
            cring_clear_o        <= 1'b1;
          end
          RingCons:   cring_cfg_o.cons <= value_i[ALC_SLOT_W-1:0];
          RingCtrl:   cring_cfg_o.enable <= value_i[0];
          default:    ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_csr_ring_one_area, ring_write_i, !cring_write_i)
  `ALC_ASSERT_KNOWN(a_csr_ring_clear_known, ring_clear_o)

endmodule
