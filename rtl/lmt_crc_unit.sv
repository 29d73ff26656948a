// CRC unit
module lmt_crc_unit
  import lmt_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // job start and end from the sequencer
  input  logic seq_crc_start,
  input  lmt_prep_t seq_crc_prep,
  input  logic seq_crc_end,
  input  logic [CYC_W-1:0] seq_crc_cycles,

  // decisions of each leaf or fork step
  input  logic pm_crc_dec_valid,
  output logic crc_pm_dec_ready,
  input  lmt_dec_t pm_crc_dec,

  // syndrome columns
  output logic crc_ctor_col_rd_en,
  output logic crc_ctor_col_half,
  output logic [K_W-1:0] crc_ctor_col_addr,
  input  lmt_crc_col_t [LANES-1:0] ctor_crc_col,

  // early termination
  output logic crc_pm_drop_valid,
  output logic [L_MAX-1:0] crc_pm_drop_mask,
  output logic crc_seq_abort,

  // path metrics and list order at the end of the job
  input  logic [L_MAX-1:0] pm_crc_slot_valid,
  input  logic [L_MAX-1:0][PM_W-1:0] pm_crc_pm,
  input  logic [L_MAX-1:0][SLOT_W-1:0] pm_crc_list_pos,

  // final choice to the result writer
  output logic crc_rw_final_valid,
  input  logic rw_crc_final_ready,
  output lmt_final_t crc_rw_final,
  output lmt_prep_t crc_rw_prep
);

endmodule
