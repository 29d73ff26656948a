// Result writer
module lmt_result_writer
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024
) (
  input  logic clk,
  input  logic rst_n,

  input  logic crc_rw_final_valid,
  output logic rw_crc_final_ready,
  input  lmt_final_t crc_rw_final,
  input  lmt_prep_t crc_rw_prep,

  // slot log, one entry per fork step
  output logic rw_psum_log_rd_en,
  output logic rw_psum_log_half,
  output logic [CNT_W-1:0] rw_psum_log_addr,
  input  lmt_slot_log_t psum_rw_log,
  input  logic [CNT_W-1:0] psum_rw_log_count,

  // message rows, eight bits a read
  output logic rw_psum_row_rd_en,
  output logic rw_psum_row_half,
  output logic [LANES-1:0][SLOT_W-1:0] rw_psum_row_slot,
  output logic [LANES-1:0][POS_W-1:0] rw_psum_row_pos,
  input  logic [LANES-1:0] psum_rw_row_bits,

  // payload-bit map
  output logic rw_ctor_map_rd_en,
  output logic rw_ctor_map_half,
  output logic [K_W-1:0] rw_ctor_map_addr,
  input  logic [LANES-1:0][POS_W-1:0] ctor_rw_map_pos,

  // releases
  output logic rw_ctor_tbl_release,
  output logic rw_ctor_tbl_release_half,
  output logic rw_psum_msg_release,
  output logic rw_psum_msg_release_half,

  // result records
  output logic core_fe_res_valid,
  input  logic fe_core_res_ready,
  output lmt_res_hdr_t core_fe_res_hdr,
  output logic [RES_DATA_W-1:0] core_fe_res_data,
  output logic core_fe_res_last
);

endmodule
