// CRC unit with a behavioural column table, for the unit testbench
module lmt_crc_column_harness
  import lmt_pkg::*;
#(
  parameter bit CRC_ILV = 1'b0
) (
  input logic clk,
  input logic rst_n,

  input logic                  seq_crc_start,
  input lmt_prep_t             seq_crc_prep,
  input logic                  seq_crc_end,
  input logic      [CYC_W-1:0] seq_crc_cycles,

  input  logic     pm_crc_dec_valid,
  output logic     crc_pm_dec_ready,
  input  lmt_dec_t pm_crc_dec,

  // table writes, one rank a cycle (CRC_ILV)
  input logic                   tb_cols_wr_en,
  input logic         [K_W-1:0] tb_cols_wr_addr,
  input lmt_crc_col_t           tb_cols_wr_col,

  // column port when CRC_ILV = 0, driven with random values
  input lmt_crc_col_t [LANES-1:0] tb_cols_noise,

  output logic crc_cols_rd_en,

  output logic crc_seq_abort,

  input logic [L_MAX-1:0]             pm_crc_slot_valid,
  input logic [L_MAX-1:0][  PM_W-1:0] pm_crc_pm,
  input logic [L_MAX-1:0][SLOT_W-1:0] pm_crc_list_pos,

  output logic       crc_rw_final_valid,
  input  logic       rw_crc_final_ready,
  output lmt_final_t crc_rw_final,
  output lmt_prep_t  crc_rw_prep
);

  logic [K_W-1:0] crc_cols_rd_addr;
  lmt_crc_col_t [LANES-1:0] cols_crc_col;
  logic crc_seq_verdict;
  logic crc_seq_retry;
  logic unused_verdict;

  // every job is a single attempt here
  assign unused_verdict = ^{crc_seq_verdict, crc_seq_retry};

  lmt_crc_unit #(
    .CRC_ILV(CRC_ILV)
  ) u_crc_unit (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_crc_start     (seq_crc_start),
    .seq_crc_prep      (seq_crc_prep),
    .seq_crc_end       (seq_crc_end),
    .seq_crc_cycles    (seq_crc_cycles),
    .seq_dp_attempt    ('0),
    .pm_crc_flip_count ('0),
    .pm_crc_dec_valid  (pm_crc_dec_valid),
    .crc_pm_dec_ready  (crc_pm_dec_ready),
    .pm_crc_dec        (pm_crc_dec),
    .crc_cols_rd_en    (crc_cols_rd_en),
    .crc_cols_rd_addr  (crc_cols_rd_addr),
    .cols_crc_col      (cols_crc_col),
    .crc_seq_abort     (crc_seq_abort),
    .crc_seq_verdict   (crc_seq_verdict),
    .crc_seq_retry     (crc_seq_retry),
    .pm_crc_slot_valid (pm_crc_slot_valid),
    .pm_crc_pm         (pm_crc_pm),
    .pm_crc_list_pos   (pm_crc_list_pos),
    .crc_rw_final_valid(crc_rw_final_valid),
    .rw_crc_final_ready(rw_crc_final_ready),
    .crc_rw_final      (crc_rw_final),
    .crc_rw_prep       (crc_rw_prep)
  );

  // eight consecutive ranks a read, one cycle of latency; lanes past the table read zero
  if (CRC_ILV) begin : g_table
    lmt_crc_col_t table_q[K_MAX_DL];
    lmt_crc_col_t [LANES-1:0] read_q;
    logic unused_noise;

    always_ff @(posedge clk) begin
      if (tb_cols_wr_en) begin
        table_q[int'(tb_cols_wr_addr)] <= tb_cols_wr_col;
      end
      if (crc_cols_rd_en) begin
        for (int lane = 0; lane < LANES; lane++) begin
          read_q[lane] <= (int'(crc_cols_rd_addr) + lane < K_MAX_DL) ?
              table_q[int'(crc_cols_rd_addr) + lane] : '0;
        end
      end
    end

    assign cols_crc_col = read_q;
    assign unused_noise = ^tb_cols_noise;
  end else begin : g_noise
    logic unused_table;
    assign cols_crc_col = tb_cols_noise;
    assign unused_table = ^{tb_cols_wr_en, tb_cols_wr_addr, tb_cols_wr_col, crc_cols_rd_addr};
  end

endmodule
