// ============================================================================
// alc_csr_ring.sv : descriptor and completion ring registers
// ============================================================================

`include "alc_assert.svh"

module alc_csr_ring
  import alc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // committed register writes, byte lanes without a strobe unchanged
  input logic                         ring_write_i,
  input logic                         cring_write_i,
  input logic [       ALC_RING_W-1:0] ring_i,
  input logic [                  2:0] reg_i,
  input logic [  ALC_LITE_DATA_W-1:0] value_i,
  input logic [ALC_LITE_DATA_W/8-1:0] strobe_i,
  input logic                         abort_set_i,
  input logic [    ALC_NUM_RINGS-1:0] abort_done_i,

  // ring registers
  output alc_ring_cfg_t  [ALC_NUM_RINGS-1:0] ring_cfg_o,
  output logic           [ALC_NUM_RINGS-1:0] ring_clear_o,
  output alc_cring_cfg_t                     cring_cfg_o,
  output logic                               cring_clear_o
);

  localparam int unsigned HighWidth = ALC_ADDR_W - 32;

  localparam logic [2:0] RingBaseLo = 3'(ALC_RING_BASE_LO >> 2);
  localparam logic [2:0] RingBaseHi = 3'(ALC_RING_BASE_HI >> 2);
  localparam logic [2:0] RingSize = 3'(ALC_RING_SIZE >> 2);
  localparam logic [2:0] RingProd = 3'(ALC_RING_PROD >> 2);
  localparam logic [2:0] RingCons = 3'(ALC_RING_CONS >> 2);
  localparam logic [2:0] RingCtrl = 3'(ALC_RING_CTRL >> 2);

  // bits of a register value, each from the write data where its lane is
  // strobed and from the old value elsewhere
  function automatic logic [ALC_LITE_DATA_W-1:0] lanes(input logic [ALC_LITE_DATA_W-1:0] old_value,
                                                       input logic [ALC_LITE_DATA_W-1:0] new_value,
                                                       input logic [ALC_LITE_DATA_W/8-1:0] strobe);
    logic [ALC_LITE_DATA_W-1:0] result;
    for (int unsigned lane = 0; lane < ALC_LITE_DATA_W / 8; lane++) begin
      result[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  // ==========================================================================
  // Descriptor rings
  // ==========================================================================

  logic [ALC_NUM_RINGS-1:0] ring_selected;

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      ring_selected[ring] = ring_write_i && (ring_i == ALC_RING_W'(ring));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_cfg_o   <= '0;
      ring_clear_o <= '0;
    end else begin
      ring_clear_o <= '0;

      for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
        if (ring_selected[ring]) begin
          unique case (reg_i)
            RingBaseLo: begin
              ring_cfg_o[ring].base[31:0] <=
                lanes(ring_cfg_o[ring].base[31:0], value_i, strobe_i) & ~32'h3F;
            end
            RingBaseHi: begin
              ring_cfg_o[ring].base[ALC_ADDR_W-1:32] <=
                HighWidth'(lanes(32'(ring_cfg_o[ring].base[ALC_ADDR_W-1:32]), value_i, strobe_i));
            end
            RingSize: begin
              if (strobe_i[0]) begin
                ring_cfg_o[ring].log2size <= value_i[ALC_LOG2SIZE_W-1:0];
              end
              ring_cfg_o[ring].prod <= '0;
              ring_clear_o[ring]    <= 1'b1;
            end
            RingProd: begin
              ring_cfg_o[ring].prod <=
                ALC_SLOT_W'(lanes(32'(ring_cfg_o[ring].prod), value_i, strobe_i));
            end
            RingCtrl: begin
              if (strobe_i[0]) begin
                ring_cfg_o[ring].enable <= value_i[0];
              end
              if (abort_set_i) begin
                ring_cfg_o[ring].abort_req <= 1'b1;
              end
            end
            default: ;
          endcase
        end

        // a finished abort disables its ring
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
          RingBaseLo: begin
            cring_cfg_o.base[31:0] <= lanes(cring_cfg_o.base[31:0], value_i, strobe_i) & ~32'hF;
          end
          RingBaseHi: begin
            cring_cfg_o.base[ALC_ADDR_W-1:32] <=
              HighWidth'(lanes(32'(cring_cfg_o.base[ALC_ADDR_W-1:32]), value_i, strobe_i));
          end
          RingSize: begin
            if (strobe_i[0]) begin
              cring_cfg_o.log2size <= value_i[ALC_LOG2SIZE_W-1:0];
            end
            cring_cfg_o.cons <= '0;
            cring_clear_o    <= 1'b1;
          end
          RingCons: begin
            cring_cfg_o.cons <= ALC_SLOT_W'(lanes(32'(cring_cfg_o.cons), value_i, strobe_i));
          end
          RingCtrl: begin
            if (strobe_i[0]) begin
              cring_cfg_o.enable <= value_i[0];
            end
          end
          default: ;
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
