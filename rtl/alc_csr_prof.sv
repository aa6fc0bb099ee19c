// ============================================================================
// alc_csr_prof.sv : profile table RAM, enables and references
// ============================================================================

`include "alc_assert.svh"

module alc_csr_prof
  import alc_pkg::*;
#(
  parameter  int unsigned REF_WIDTH     = 8,
  localparam int unsigned ProfAddrWidth = ALC_PROFILE_W + 7
) (
  input logic clk_i,
  input logic rst_ni,
  input logic live_i,

  // table reads of the job queue
  input  logic                       prof_rd_valid_i,
  output logic                       prof_rd_ready_o,
  input  logic [  ProfAddrWidth-1:0] prof_rd_addr_i,
  output logic                       prof_rd_data_valid_o,
  output logic [ALC_LITE_DATA_W-1:0] prof_rd_data_o,

  // references of the job queue
  input logic                     prof_take_i,
  input logic [ALC_PROFILE_W-1:0] prof_take_idx_i,
  input logic                     prof_drop_i,
  input logic [ALC_PROFILE_W-1:0] prof_drop_idx_i,

  // table access of the register port
  input  logic                       wr_ram_want_i,
  input  logic                       wr_ram_write_i,
  output logic                       wr_ram_grant_o,
  input  logic [  ProfAddrWidth-1:0] wr_ram_addr_i,
  input  logic [ALC_LITE_DATA_W-1:0] wr_ram_data_i,
  input  logic                       rd_ram_want_i,
  output logic                       rd_ram_grant_o,
  input  logic [  ProfAddrWidth-1:0] rd_ram_addr_i,
  output logic [ALC_LITE_DATA_W-1:0] ram_rdata_o,

  // enable register
  input logic                     enable_write_i,
  input logic [ALC_PROFILE_W-1:0] enable_profile_i,
  input logic                     enable_value_i,

  output logic [ALC_NUM_PROFILES-1:0]                prof_enabled_o,
  output logic [ALC_NUM_PROFILES-1:0][REF_WIDTH-1:0] prof_refs_o
);

  localparam int unsigned ProfWords = 128;

  logic [ALC_NUM_PROFILES-1:0] prof_enable_q;
  logic                        ref_valid_q;
  logic [   ALC_PROFILE_W-1:0] ref_profile_q;
  logic [ALC_NUM_PROFILES-1:0] referenced;

  // ==========================================================================
  // RAM port
  // ==========================================================================

  logic                        ram_req;
  logic                        ram_we;
  logic [   ProfAddrWidth-1:0] ram_addr;
  logic                        jobq_read_q;

  // the job queue always wins, then the register write, then the read
  assign prof_rd_ready_o = live_i;
  assign wr_ram_grant_o  = wr_ram_want_i && !prof_rd_valid_i;
  assign rd_ram_grant_o  = rd_ram_want_i && !prof_rd_valid_i && !wr_ram_want_i;

  always_comb begin
    ram_req  = 1'b0;
    ram_we   = 1'b0;
    ram_addr = '0;
    if (prof_rd_valid_i && live_i) begin
      ram_req  = 1'b1;
      ram_addr = prof_rd_addr_i;
    end else if (wr_ram_grant_o) begin
      ram_req  = 1'b1;
      ram_we   = wr_ram_write_i;
      ram_addr = wr_ram_addr_i;
    end else if (rd_ram_grant_o) begin
      ram_req  = 1'b1;
      ram_addr = rd_ram_addr_i;
    end
  end

  alc_ram_1rw #(
    .DEPTH(ALC_NUM_PROFILES * ProfWords),
    .WIDTH(ALC_LITE_DATA_W)
  ) u_prof_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(wr_ram_data_i),
    .rdata_o(ram_rdata_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobq_read_q <= 1'b0;
    end else begin
      jobq_read_q <= prof_rd_valid_i && live_i;
    end
  end

  assign prof_rd_data_valid_o = jobq_read_q;
  assign prof_rd_data_o       = ram_rdata_o;

  // ==========================================================================
  // Enables and references
  // ==========================================================================

  // The job queue validates one descriptor at a time and drops its
  // reference before it takes the next, so at most one reference is held.
  // The profile it names is kept instead of a count per profile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prof_enable_q <= '0;
      ref_valid_q   <= 1'b0;
      ref_profile_q <= '0;
    end else begin
      if (enable_write_i) begin
        prof_enable_q[enable_profile_i] <= enable_value_i;
      end
      if (prof_take_i) begin
        ref_valid_q   <= 1'b1;
        ref_profile_q <= prof_take_idx_i;
      end else if (prof_drop_i) begin
        ref_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned profile = 0; profile < ALC_NUM_PROFILES; profile++) begin
      referenced[profile]  = ref_valid_q && (ref_profile_q == ALC_PROFILE_W'(profile));
      prof_refs_o[profile] = REF_WIDTH'(referenced[profile]);
    end
  end

  assign prof_enabled_o = prof_enable_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [ALC_PROFILE_W-1:0] ram_profile;

  assign ram_profile = ram_addr[ProfAddrWidth-1:7];

  `ALC_ASSERT_HANDSHAKE(a_csr_prof_req_hold, prof_rd_valid_i, prof_rd_ready_o, prof_rd_addr_i)
  `ALC_ASSERT_IMPLY(a_csr_ram_write_unlocked, ram_req && ram_we,
                    !prof_enable_q[ram_profile] && !referenced[ram_profile])
  `ALC_ASSERT_IMPLY(a_csr_take_enabled, prof_take_i, prof_enable_q[prof_take_idx_i])
  `ALC_ASSERT_IMPLY(a_csr_ref_single, prof_take_i, !ref_valid_q && !prof_drop_i)
  `ALC_ASSERT_IMPLY(a_csr_ref_underflow, prof_drop_i,
                    ref_valid_q && (ref_profile_q == prof_drop_idx_i))
  `ALC_ASSERT_IMPLY(a_csr_grant_one, wr_ram_grant_o, !rd_ram_grant_o)

endmodule
