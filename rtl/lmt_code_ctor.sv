// Code construction
module lmt_code_ctor
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024
) (
  input  logic clk,
  input  logic rst_n,

  // job tokens
  input  logic fe_ctor_job_valid,
  output logic ctor_fe_job_ready,
  input  lmt_job_t fe_ctor_job,

  // prepared code to rate recovery and to the schedule builder
  output logic ctor_rr_prep_valid,
  input  logic rr_ctor_prep_ready,
  output lmt_prep_t ctor_rr_prep,
  output logic ctor_seq_prep_valid,
  input  logic seq_ctor_prep_ready,
  output lmt_prep_t ctor_seq_prep,

  // frozen map, 64 positions a word, 1 = frozen
  input  logic seq_ctor_frz_rd_en,
  input  logic seq_ctor_frz_half,
  input  logic [N_LOG_W-1:0] seq_ctor_frz_addr,
  output logic [63:0] ctor_seq_frz_data,

  // syndrome columns, eight consecutive information bits a read
  input  logic crc_ctor_col_rd_en,
  input  logic crc_ctor_col_half,
  input  logic [K_W-1:0] crc_ctor_col_addr,
  output lmt_crc_col_t [LANES-1:0] ctor_crc_col,

  // payload-bit map, eight consecutive payload bits a read
  input  logic rw_ctor_map_rd_en,
  input  logic rw_ctor_map_half,
  input  logic [K_W-1:0] rw_ctor_map_addr,
  output logic [LANES-1:0][POS_W-1:0] ctor_rw_map_pos,

  // table half released by the last reader of a job
  input  logic rw_ctor_tbl_release,
  input  logic rw_ctor_tbl_release_half
);

endmodule
