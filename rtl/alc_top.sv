// ============================================================================
// alc_top.sv : Allalin-CTC turbo decoder subsystem
// ============================================================================

`include "alc_assert.svh"

module alc_top
  import alc_pkg::*;
#(
  parameter int unsigned NUM_CORES   = 16,
  parameter int unsigned MAX_COUPLES = 2048,
  parameter int unsigned ADDR_WIDTH  = 40
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // AXI4-Lite subordinate
  input  logic                  s_axil_awvalid_i,
  output logic                  s_axil_awready_o,
  input  logic [          15:0] s_axil_awaddr_i,
  input  logic [           2:0] s_axil_awprot_i,
  input  logic                  s_axil_wvalid_i,
  output logic                  s_axil_wready_o,
  input  logic [          31:0] s_axil_wdata_i,
  input  logic [           3:0] s_axil_wstrb_i,
  output logic                  s_axil_bvalid_o,
  input  logic                  s_axil_bready_i,
  output logic [           1:0] s_axil_bresp_o,
  input  logic                  s_axil_arvalid_i,
  output logic                  s_axil_arready_o,
  input  logic [          15:0] s_axil_araddr_i,
  input  logic [           2:0] s_axil_arprot_i,
  output logic                  s_axil_rvalid_o,
  input  logic                  s_axil_rready_i,
  output logic [          31:0] s_axil_rdata_o,
  output logic [           1:0] s_axil_rresp_o,
  // AXI4 manager
  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [           4:0] m_axi_awid_o,
  output logic [ADDR_WIDTH-1:0] m_axi_awaddr_o,
  output logic [           7:0] m_axi_awlen_o,
  output logic [           2:0] m_axi_awsize_o,
  output logic [           1:0] m_axi_awburst_o,
  output logic [           3:0] m_axi_awcache_o,
  output logic [           2:0] m_axi_awprot_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  output logic [         127:0] m_axi_wdata_o,
  output logic [          15:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,
  input  logic [           4:0] m_axi_bid_i,
  input  logic [           1:0] m_axi_bresp_i,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  output logic [           4:0] m_axi_arid_o,
  output logic [ADDR_WIDTH-1:0] m_axi_araddr_o,
  output logic [           7:0] m_axi_arlen_o,
  output logic [           2:0] m_axi_arsize_o,
  output logic [           1:0] m_axi_arburst_o,
  output logic [           3:0] m_axi_arcache_o,
  output logic [           2:0] m_axi_arprot_o,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,
  input  logic [           4:0] m_axi_rid_i,
  input  logic [         127:0] m_axi_rdata_i,
  input  logic [           1:0] m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  output logic                  irq_o
);

  // ==========================================================================
  // Port register stage
  // ==========================================================================

  // Every port of the top is driven by a flop or lands on one, so the top
  // wires between the pins and alc_shared carry a whole cycle each way.
  // Each channel crosses a two-entry skid buffer and still takes one transfer
  // per clock. The buffers sit behind the synchronized reset, so no ready
  // rises before alc_shared leaves reset.

  typedef struct packed {
    logic [15:0] addr;
    logic [2:0]  prot;
  } axil_addr_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  strb;
  } axil_wdata_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  resp;
  } axil_rdata_t;

  typedef struct packed {
    logic [4:0]            id;
    logic [ADDR_WIDTH-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } axi_addr_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } axi_wdata_t;

  typedef struct packed {
    logic [4:0] id;
    logic [1:0] resp;
  } axi_bresp_t;

  typedef struct packed {
    logic [4:0]   id;
    logic [127:0] data;
    logic [1:0]   resp;
    logic         last;
  } axi_rdata_t;

  logic                         rst_n;

  logic                         s_axil_awvalid;
  logic                         s_axil_awready;
  logic        [          15:0] s_axil_awaddr;
  logic        [           2:0] s_axil_awprot;
  logic                         s_axil_wvalid;
  logic                         s_axil_wready;
  logic        [          31:0] s_axil_wdata;
  logic        [           3:0] s_axil_wstrb;
  logic                         s_axil_bvalid;
  logic                         s_axil_bready;
  logic        [           1:0] s_axil_bresp;
  logic                         s_axil_arvalid;
  logic                         s_axil_arready;
  logic        [          15:0] s_axil_araddr;
  logic        [           2:0] s_axil_arprot;
  logic                         s_axil_rvalid;
  logic                         s_axil_rready;
  logic        [          31:0] s_axil_rdata;
  logic        [           1:0] s_axil_rresp;

  logic                         m_axi_awvalid;
  logic                         m_axi_awready;
  logic        [           4:0] m_axi_awid;
  logic        [ADDR_WIDTH-1:0] m_axi_awaddr;
  logic        [           7:0] m_axi_awlen;
  logic        [           2:0] m_axi_awsize;
  logic        [           1:0] m_axi_awburst;
  logic        [           3:0] m_axi_awcache;
  logic        [           2:0] m_axi_awprot;
  logic                         m_axi_wvalid;
  logic                         m_axi_wready;
  logic        [         127:0] m_axi_wdata;
  logic        [          15:0] m_axi_wstrb;
  logic                         m_axi_wlast;
  logic                         m_axi_bvalid;
  logic                         m_axi_bready;
  logic        [           4:0] m_axi_bid;
  logic        [           1:0] m_axi_bresp;
  logic                         m_axi_arvalid;
  logic                         m_axi_arready;
  logic        [           4:0] m_axi_arid;
  logic        [ADDR_WIDTH-1:0] m_axi_araddr;
  logic        [           7:0] m_axi_arlen;
  logic        [           2:0] m_axi_arsize;
  logic        [           1:0] m_axi_arburst;
  logic        [           3:0] m_axi_arcache;
  logic        [           2:0] m_axi_arprot;
  logic                         m_axi_rvalid;
  logic                         m_axi_rready;
  logic        [           4:0] m_axi_rid;
  logic        [         127:0] m_axi_rdata;
  logic        [           1:0] m_axi_rresp;
  logic                         m_axi_rlast;
  logic                         irq;
  logic                         irq_q;
  logic                         axil_aw_valid;
  logic                         axil_aw_ready;
  logic                         axil_w_valid;
  logic                         axil_w_ready;
  logic                         axil_aw_busy_q;
  logic                         axil_w_busy_q;
  logic                         axil_b_taken;

  axil_addr_t                   axil_aw_in;
  axil_addr_t                   axil_aw_out;
  axil_wdata_t                  axil_w_in;
  axil_wdata_t                  axil_w_out;
  axil_addr_t                   axil_ar_in;
  axil_addr_t                   axil_ar_out;
  axil_rdata_t                  axil_r_in;
  axil_rdata_t                  axil_r_out;
  axi_addr_t                    axi_aw_in;
  axi_addr_t                    axi_aw_out;
  axi_wdata_t                   axi_w_in;
  axi_wdata_t                   axi_w_out;
  axi_bresp_t                   axi_b_in;
  axi_bresp_t                   axi_b_out;
  axi_addr_t                    axi_ar_in;
  axi_addr_t                    axi_ar_out;
  axi_rdata_t                   axi_r_in;
  axi_rdata_t                   axi_r_out;

  // AXI4-Lite write address
  assign axil_aw_in = '{addr: s_axil_awaddr_i, prot: s_axil_awprot_i};
  assign s_axil_awaddr = axil_aw_out.addr;
  assign s_axil_awprot = axil_aw_out.prot;

  alc_skid #(
    .WIDTH($bits(axil_addr_t))
  ) u_axil_aw (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (s_axil_awvalid_i),
    .in_ready_o (s_axil_awready_o),
    .in_data_i  (axil_aw_in),
    .out_valid_o(axil_aw_valid),
    .out_ready_i(axil_aw_ready),
    .out_data_o (axil_aw_out)
  );

  // AXI4-Lite write data
  assign axil_w_in = '{data: s_axil_wdata_i, strb: s_axil_wstrb_i};
  assign s_axil_wdata = axil_w_out.data;
  assign s_axil_wstrb = axil_w_out.strb;

  alc_skid #(
    .WIDTH($bits(axil_wdata_t))
  ) u_axil_w (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (s_axil_wvalid_i),
    .in_ready_o (s_axil_wready_o),
    .in_data_i  (axil_w_in),
    .out_valid_o(axil_w_valid),
    .out_ready_i(axil_w_ready),
    .out_data_o (axil_w_out)
  );

  // A register write is handed to alc_shared only after the response of
  // the write before it has been taken at the port. Otherwise the B buffer
  // would take that response while the port holds it, and the next write
  // would act before the cycle ahead of its own BVALID.
  assign axil_b_taken   = s_axil_bvalid_o && s_axil_bready_i;
  assign s_axil_awvalid = axil_aw_valid && !axil_aw_busy_q;
  assign axil_aw_ready  = s_axil_awready && !axil_aw_busy_q;
  assign s_axil_wvalid  = axil_w_valid && !axil_w_busy_q;
  assign axil_w_ready   = s_axil_wready && !axil_w_busy_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      axil_aw_busy_q <= 1'b0;
      axil_w_busy_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        axil_aw_busy_q <= 1'b1;
      end else if (axil_b_taken) begin
        axil_aw_busy_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        axil_w_busy_q <= 1'b1;
      end else if (axil_b_taken) begin
        axil_w_busy_q <= 1'b0;
      end
    end
  end

  // AXI4-Lite write response
  alc_skid #(
    .WIDTH(2)
  ) u_axil_b (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (s_axil_bvalid),
    .in_ready_o (s_axil_bready),
    .in_data_i  (s_axil_bresp),
    .out_valid_o(s_axil_bvalid_o),
    .out_ready_i(s_axil_bready_i),
    .out_data_o (s_axil_bresp_o)
  );

  // AXI4-Lite read address
  assign axil_ar_in = '{addr: s_axil_araddr_i, prot: s_axil_arprot_i};
  assign s_axil_araddr = axil_ar_out.addr;
  assign s_axil_arprot = axil_ar_out.prot;

  alc_skid #(
    .WIDTH($bits(axil_addr_t))
  ) u_axil_ar (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (s_axil_arvalid_i),
    .in_ready_o (s_axil_arready_o),
    .in_data_i  (axil_ar_in),
    .out_valid_o(s_axil_arvalid),
    .out_ready_i(s_axil_arready),
    .out_data_o (axil_ar_out)
  );

  // AXI4-Lite read data
  assign axil_r_in = '{data: s_axil_rdata, resp: s_axil_rresp};
  assign s_axil_rdata_o = axil_r_out.data;
  assign s_axil_rresp_o = axil_r_out.resp;

  alc_skid #(
    .WIDTH($bits(axil_rdata_t))
  ) u_axil_r (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (s_axil_rvalid),
    .in_ready_o (s_axil_rready),
    .in_data_i  (axil_r_in),
    .out_valid_o(s_axil_rvalid_o),
    .out_ready_i(s_axil_rready_i),
    .out_data_o (axil_r_out)
  );

  // AXI4 write address
  assign axi_aw_in = '{
      id: m_axi_awid,
      addr: m_axi_awaddr,
      len: m_axi_awlen,
      size: m_axi_awsize,
      burst: m_axi_awburst,
      cache: m_axi_awcache,
      prot: m_axi_awprot
    };
  assign m_axi_awid_o = axi_aw_out.id;
  assign m_axi_awaddr_o = axi_aw_out.addr;
  assign m_axi_awlen_o = axi_aw_out.len;
  assign m_axi_awsize_o = axi_aw_out.size;
  assign m_axi_awburst_o = axi_aw_out.burst;
  assign m_axi_awcache_o = axi_aw_out.cache;
  assign m_axi_awprot_o = axi_aw_out.prot;

  alc_skid #(
    .WIDTH($bits(axi_addr_t))
  ) u_axi_aw (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (m_axi_awvalid),
    .in_ready_o (m_axi_awready),
    .in_data_i  (axi_aw_in),
    .out_valid_o(m_axi_awvalid_o),
    .out_ready_i(m_axi_awready_i),
    .out_data_o (axi_aw_out)
  );

  // AXI4 write data
  assign axi_w_in = '{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast};
  assign m_axi_wdata_o = axi_w_out.data;
  assign m_axi_wstrb_o = axi_w_out.strb;
  assign m_axi_wlast_o = axi_w_out.last;

  alc_skid #(
    .WIDTH($bits(axi_wdata_t))
  ) u_axi_w (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (m_axi_wvalid),
    .in_ready_o (m_axi_wready),
    .in_data_i  (axi_w_in),
    .out_valid_o(m_axi_wvalid_o),
    .out_ready_i(m_axi_wready_i),
    .out_data_o (axi_w_out)
  );

  // AXI4 write response
  assign axi_b_in = '{id: m_axi_bid_i, resp: m_axi_bresp_i};
  assign m_axi_bid = axi_b_out.id;
  assign m_axi_bresp = axi_b_out.resp;

  alc_skid #(
    .WIDTH($bits(axi_bresp_t))
  ) u_axi_b (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (m_axi_bvalid_i),
    .in_ready_o (m_axi_bready_o),
    .in_data_i  (axi_b_in),
    .out_valid_o(m_axi_bvalid),
    .out_ready_i(m_axi_bready),
    .out_data_o (axi_b_out)
  );

  // AXI4 read address
  assign axi_ar_in = '{
      id: m_axi_arid,
      addr: m_axi_araddr,
      len: m_axi_arlen,
      size: m_axi_arsize,
      burst: m_axi_arburst,
      cache: m_axi_arcache,
      prot: m_axi_arprot
    };
  assign m_axi_arid_o = axi_ar_out.id;
  assign m_axi_araddr_o = axi_ar_out.addr;
  assign m_axi_arlen_o = axi_ar_out.len;
  assign m_axi_arsize_o = axi_ar_out.size;
  assign m_axi_arburst_o = axi_ar_out.burst;
  assign m_axi_arcache_o = axi_ar_out.cache;
  assign m_axi_arprot_o = axi_ar_out.prot;

  alc_skid #(
    .WIDTH($bits(axi_addr_t))
  ) u_axi_ar (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (m_axi_arvalid),
    .in_ready_o (m_axi_arready),
    .in_data_i  (axi_ar_in),
    .out_valid_o(m_axi_arvalid_o),
    .out_ready_i(m_axi_arready_i),
    .out_data_o (axi_ar_out)
  );

  // AXI4 read data
  assign axi_r_in = '{
      id: m_axi_rid_i,
      data: m_axi_rdata_i,
      resp: m_axi_rresp_i,
      last: m_axi_rlast_i
    };
  assign m_axi_rid = axi_r_out.id;
  assign m_axi_rdata = axi_r_out.data;
  assign m_axi_rresp = axi_r_out.resp;
  assign m_axi_rlast = axi_r_out.last;

  alc_skid #(
    .WIDTH($bits(axi_rdata_t))
  ) u_axi_r (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (m_axi_rvalid_i),
    .in_ready_o (m_axi_rready_o),
    .in_data_i  (axi_r_in),
    .out_valid_o(m_axi_rvalid),
    .out_ready_i(m_axi_rready),
    .out_data_o (axi_r_out)
  );

  // interrupt
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq;
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Shared units
  // ==========================================================================

  logic         [    NUM_CORES-1:0] disp_valid;
  logic         [    NUM_CORES-1:0] disp_ready;
  alc_job_ctx_t                     disp_ctx;
  logic         [    NUM_CORES-1:0] core_idle;
  logic         [    NUM_CORES-1:0] core_busy;
  logic         [    NUM_CORES-1:0] rec_valid;
  logic         [    NUM_CORES-1:0] rec_ready;
  alc_record_t  [    NUM_CORES-1:0] rec;
  logic         [ALC_NUM_RINGS-1:0] abort_ring;
  logic         [   ALC_WDOG_W-1:0] wdog_limit;
  logic         [    NUM_CORES-1:0] rd_req_valid;
  logic         [    NUM_CORES-1:0] rd_req_ready;
  alc_mem_req_t [    NUM_CORES-1:0] rd_req;
  logic         [    NUM_CORES-1:0] rd_valid;
  logic         [    NUM_CORES-1:0] rd_ready;
  alc_rd_beat_t [    NUM_CORES-1:0] rd_beat;
  logic         [    NUM_CORES-1:0] wr_req_valid;
  logic         [    NUM_CORES-1:0] wr_req_ready;
  alc_mem_req_t [    NUM_CORES-1:0] wr_req;
  logic         [    NUM_CORES-1:0] wr_valid;
  logic         [    NUM_CORES-1:0] wr_ready;
  alc_wr_beat_t [    NUM_CORES-1:0] wr_beat;
  logic         [    NUM_CORES-1:0] wr_rsp_valid;
  logic         [    NUM_CORES-1:0] wr_rsp_err;

  alc_shared #(
    .NUM_CORES  (NUM_CORES),
    .MAX_COUPLES(MAX_COUPLES),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_shared (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rst_no          (rst_n),
    .s_axil_awvalid_i(s_axil_awvalid),
    .s_axil_awready_o(s_axil_awready),
    .s_axil_awaddr_i (s_axil_awaddr),
    .s_axil_awprot_i (s_axil_awprot),
    .s_axil_wvalid_i (s_axil_wvalid),
    .s_axil_wready_o (s_axil_wready),
    .s_axil_wdata_i  (s_axil_wdata),
    .s_axil_wstrb_i  (s_axil_wstrb),
    .s_axil_bvalid_o (s_axil_bvalid),
    .s_axil_bready_i (s_axil_bready),
    .s_axil_bresp_o  (s_axil_bresp),
    .s_axil_arvalid_i(s_axil_arvalid),
    .s_axil_arready_o(s_axil_arready),
    .s_axil_araddr_i (s_axil_araddr),
    .s_axil_arprot_i (s_axil_arprot),
    .s_axil_rvalid_o (s_axil_rvalid),
    .s_axil_rready_i (s_axil_rready),
    .s_axil_rdata_o  (s_axil_rdata),
    .s_axil_rresp_o  (s_axil_rresp),
    .m_axi_awvalid_o (m_axi_awvalid),
    .m_axi_awready_i (m_axi_awready),
    .m_axi_awid_o    (m_axi_awid),
    .m_axi_awaddr_o  (m_axi_awaddr),
    .m_axi_awlen_o   (m_axi_awlen),
    .m_axi_awsize_o  (m_axi_awsize),
    .m_axi_awburst_o (m_axi_awburst),
    .m_axi_awcache_o (m_axi_awcache),
    .m_axi_awprot_o  (m_axi_awprot),
    .m_axi_wvalid_o  (m_axi_wvalid),
    .m_axi_wready_i  (m_axi_wready),
    .m_axi_wdata_o   (m_axi_wdata),
    .m_axi_wstrb_o   (m_axi_wstrb),
    .m_axi_wlast_o   (m_axi_wlast),
    .m_axi_bvalid_i  (m_axi_bvalid),
    .m_axi_bready_o  (m_axi_bready),
    .m_axi_bid_i     (m_axi_bid),
    .m_axi_bresp_i   (m_axi_bresp),
    .m_axi_arvalid_o (m_axi_arvalid),
    .m_axi_arready_i (m_axi_arready),
    .m_axi_arid_o    (m_axi_arid),
    .m_axi_araddr_o  (m_axi_araddr),
    .m_axi_arlen_o   (m_axi_arlen),
    .m_axi_arsize_o  (m_axi_arsize),
    .m_axi_arburst_o (m_axi_arburst),
    .m_axi_arcache_o (m_axi_arcache),
    .m_axi_arprot_o  (m_axi_arprot),
    .m_axi_rvalid_i  (m_axi_rvalid),
    .m_axi_rready_o  (m_axi_rready),
    .m_axi_rid_i     (m_axi_rid),
    .m_axi_rdata_i   (m_axi_rdata),
    .m_axi_rresp_i   (m_axi_rresp),
    .m_axi_rlast_i   (m_axi_rlast),
    .irq_o           (irq),
    .disp_valid_o    (disp_valid),
    .disp_ready_i    (disp_ready),
    .disp_ctx_o      (disp_ctx),
    .idle_i          (core_idle),
    .busy_i          (core_busy),
    .rec_valid_i     (rec_valid),
    .rec_ready_o     (rec_ready),
    .rec_i           (rec),
    .abort_ring_o    (abort_ring),
    .wdog_limit_o    (wdog_limit),
    .rd_req_valid_i  (rd_req_valid),
    .rd_req_ready_o  (rd_req_ready),
    .rd_req_i        (rd_req),
    .rd_valid_o      (rd_valid),
    .rd_ready_i      (rd_ready),
    .rd_beat_o       (rd_beat),
    .wr_req_valid_i  (wr_req_valid),
    .wr_req_ready_o  (wr_req_ready),
    .wr_req_i        (wr_req),
    .wr_valid_i      (wr_valid),
    .wr_ready_o      (wr_ready),
    .wr_beat_i       (wr_beat),
    .wr_rsp_valid_o  (wr_rsp_valid),
    .wr_rsp_err_o    (wr_rsp_err)
  );

  // ==========================================================================
  // Decoder slices
  // ==========================================================================

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_slice
    alc_slice #(
      .MAX_COUPLES(MAX_COUPLES)
    ) u_slice (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .disp_valid_i  (disp_valid[core]),
      .disp_ready_o  (disp_ready[core]),
      .disp_ctx_i    (disp_ctx),
      .idle_o        (core_idle[core]),
      .busy_o        (core_busy[core]),
      .rec_valid_o   (rec_valid[core]),
      .rec_ready_i   (rec_ready[core]),
      .rec_o         (rec[core]),
      .abort_ring_i  (abort_ring),
      .wdog_limit_i  (wdog_limit),
      .rd_req_valid_o(rd_req_valid[core]),
      .rd_req_ready_i(rd_req_ready[core]),
      .rd_req_o      (rd_req[core]),
      .rd_valid_i    (rd_valid[core]),
      .rd_ready_o    (rd_ready[core]),
      .rd_beat_i     (rd_beat[core]),
      .wr_req_valid_o(wr_req_valid[core]),
      .wr_req_ready_i(wr_req_ready[core]),
      .wr_req_o      (wr_req[core]),
      .wr_valid_o    (wr_valid[core]),
      .wr_ready_i    (wr_ready[core]),
      .wr_beat_o     (wr_beat[core]),
      .wr_rsp_valid_i(wr_rsp_valid[core]),
      .wr_rsp_err_i  (wr_rsp_err[core])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_top_axil_one_write, !(axil_b_taken && s_axil_awvalid && s_axil_awready))
  `ALC_ASSERT_IMPLY(a_top_axil_b_owner, s_axil_bvalid, axil_aw_busy_q && axil_w_busy_q)
  `ALC_ASSERT_HANDSHAKE(a_top_aw_hold, m_axi_awvalid_o, m_axi_awready_i, {
                        m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o})
  `ALC_ASSERT_HANDSHAKE(a_top_ar_hold, m_axi_arvalid_o, m_axi_arready_i, {
                        m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o})
  `ALC_ASSERT_HANDSHAKE(a_top_w_hold, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o
                        })
  `ALC_ASSERT_IMPLY(a_top_ar_len, m_axi_arvalid_o, m_axi_arlen_o < 8'(ALC_MAX_BEATS))
  `ALC_ASSERT_IMPLY(a_top_aw_len, m_axi_awvalid_o, m_axi_awlen_o < 8'(ALC_MAX_BEATS))
  `ALC_ASSERT_IMPLY(a_top_ar_4k, m_axi_arvalid_o,
                    9'(m_axi_araddr_o[11:4]) + 9'(m_axi_arlen_o) < 9'd256)
  `ALC_ASSERT_IMPLY(a_top_aw_4k, m_axi_awvalid_o,
                    9'(m_axi_awaddr_o[11:4]) + 9'(m_axi_awlen_o) < 9'd256)

endmodule
