// ============================================================================
// core_tb_if.sv : alc_core testbench signal bundle
// ============================================================================

interface core_tb_if (
  input logic clk_i
);
  import alc_pkg::*;

  logic                             rst_ni;

  // dispatch
  logic                             disp_valid;
  logic                             disp_ready;
  alc_job_ctx_t                     disp_ctx;
  logic                             idle;
  logic                             busy;

  // loading
  logic                             load_valid;
  logic                             load_ready;
  alc_load_ctx_t                    load_ctx;
  logic                             load_we;
  alc_index_t                       load_addr;
  alc_sys_word_t  [            1:0] load_sys;
  alc_par2_word_t [            1:0] load_par2;
  logic                             load_done;
  alc_status_e                      load_status;
  logic           [            1:0] abort;

  // decision writes
  logic                             hi_start;
  logic                             hi_dec2;
  logic                             hi_end;
  logic                             hi_last;
  logic                             dw_valid;
  logic           [            1:0] dw_bits;
  logic                             dw_swap;
  logic           [  ALC_RES_W-1:0] dw_nat_res;
  logic           [  ALC_RES_W-1:0] dw_ord_res;
  alc_dec_ctx_t                     dec_ctx;

  // draining
  logic                             drain_valid;
  logic                             drain_ready;
  alc_drain_ctx_t                   drain_ctx;
  alc_status_e                      drain_status;
  logic           [ ALC_HALF_W-1:0] drain_half_iters;
  logic                             drain_last_dec2;
  logic                             drain_rd;
  alc_index_t                       drain_nat_addr;
  alc_index_t                       drain_int_addr;
  logic           [            1:0] drain_nat_dec;
  logic           [            1:0] drain_int_dec;
  alc_sys_word_t                    drain_sys;
  alc_par2_word_t                   drain_par2;
  logic                             drain_done;

  // monitor
  logic                             mon_ext_we;
  alc_index_t                       mon_ext_addr;
  logic           [3*ALC_LLR_W-1:0] mon_ext_data;
  logic                             mon_dec_we;
  alc_index_t                       mon_dec_addr;
  logic           [            1:0] mon_dec_bits;
  logic           [ ALC_HALF_W-1:0] mon_half_iter;
  logic           [  ALC_TAG_W-1:0] mon_tag;

  // half owners as the core's ports show them
  alc_half_state_e  [            1:0] port_half_state;
  logic                             load_ptr;
  logic                             dec_ptr;
  logic                             drain_ptr;

  // half states and tags read from inside the core
  logic           [            2:0] half_state       [2];
  logic           [  ALC_TAG_W-1:0] half_tag         [2];
  logic                             crc_hold;
  logic                             crc_check;

endinterface
