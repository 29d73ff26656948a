// LLR buffer checks of the uplink top: bank occupancy, collisions and ownership
module lmt_ul_top_chk
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic [BUF_BANKS-1:0] fe_buf_wr_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] fe_buf_wr_addr,
  input logic [BUF_BANKS-1:0] core_buf_rd_en,
  input logic [BUF_BANKS-1:0][BUF_BANK_ADDR_W-1:0] core_buf_rd_addr,
  input logic [BUF_BANKS-1:0] core_buf_rd_a_en,

  input logic fetch_load_start,
  input logic [JOB_ID_W-1:0] fetch_load_id,
  input logic [E_W-1:0] fetch_load_e,
  input logic fetch_write_idle,
  input logic fetch_bursts_idle,
  input logic [E_W-1:0] fe_core_llr_loaded,
  input logic core_fe_llr_done,
  input logic [JOB_ID_W-1:0] core_fe_llr_done_id,
  input logic [JOB_ID_W-1:0] rr_job_id,
  input logic [E_W-1:0] rr_job_e
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_bank
    // the triangle layout stays inside the 1,152 entries of a bank
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fe_buf_wr_en[bank] |-> fe_buf_wr_addr[bank] < BUF_BANK_ADDR_W'(BUF_DEPTH_UL));
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_buf_rd_en[bank] |-> core_buf_rd_addr[bank] < BUF_BANK_ADDR_W'(BUF_DEPTH_UL));

    // the two-port macros leave a read of the entry being written undefined
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fe_buf_wr_en[bank] && core_buf_rd_en[bank]
      |-> fe_buf_wr_addr[bank] != core_buf_rd_addr[bank]);
  end

  // buffer owner and its LLRs written so far
  logic held_q;
  logic [JOB_ID_W-1:0] held_id_q;
  logic [E_W-1:0] held_e_q;
  logic [E_W-1:0] written_q;
  logic [E_W-1:0] write_count;
  logic release_held;
  logic [E_W-1:0] loaded_in_e;

  always_comb begin
    write_count = '0;
    for (int bank = 0; bank < BUF_BANKS; bank++) begin
      write_count += E_W'(fe_buf_wr_en[bank]);
    end
  end

  assign release_held = held_q && core_fe_llr_done && core_fe_llr_done_id == held_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_id_q <= '0;
      held_e_q <= '0;
      written_q <= '0;
    end else begin
      if (fetch_load_start) begin
        held_q <= 1'b1;
        held_id_q <= fetch_load_id;
        held_e_q <= fetch_load_e;
        written_q <= '0;
      end else begin
        if (release_held) begin
          held_q <= 1'b0;
        end
        written_q <= written_q + write_count;
      end
    end
  end

  // The loaded count rounds the last beat up to eight, and a read error sets
  // it to all ones.
  assign loaded_in_e = (fe_core_llr_loaded > held_e_q) ? held_e_q : fe_core_llr_loaded;

  // a load takes the buffer only once rate recovery has released it
  a_load_after_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fetch_load_start |-> !held_q || release_held);

  // the fetch writes only the buffer it holds, and at most E LLRs of its job
  a_fetch_write_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fe_buf_wr_en != '0 |-> held_q && written_q + write_count <= held_e_q);

  // the loaded count never runs ahead of the LLRs written
  a_loaded_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    held_q && fe_core_llr_loaded != '1 |-> loaded_in_e <= written_q);

  // Once the count covers the whole job, the fetch leaves the buffer alone
  // until rate recovery releases it, because the wide gather then reads
  // every bank through port A too.
  a_fetch_quiet_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    held_q && fe_core_llr_loaded >= held_e_q |-> fe_buf_wr_en == '0);

  // every read is of the job that holds the buffer
  a_read_held_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_buf_rd_en != '0 || core_buf_rd_a_en != '0 |-> held_q && held_id_q == rr_job_id);

  // a port A read needs the whole job loaded and no write in flight
  a_wide_read_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    core_buf_rd_a_en != '0
    |-> held_e_q == rr_job_e && fe_core_llr_loaded >= rr_job_e
        && fetch_write_idle && fetch_bursts_idle && fe_buf_wr_en == '0);

endmodule

bind lmt_ul lmt_ul_top_chk u_lmt_ul_top_chk (
  .clk(clk),
  .rst_n(rst_sync_n),
  .fe_buf_wr_en(fe_buf_wr_en),
  .fe_buf_wr_addr(fe_buf_wr_addr),
  .core_buf_rd_en(core_buf_rd_en),
  .core_buf_rd_addr(core_buf_rd_addr),
  .core_buf_rd_a_en(core_buf_rd_a_en),
  .fetch_load_start(u_axi_mgr.u_fetch.load_start),
  .fetch_load_id(u_axi_mgr.u_fetch.load_id_q),
  .fetch_load_e(u_axi_mgr.u_fetch.tok_job_q.e),
  .fetch_write_idle(u_axi_mgr.u_fetch.write_idle),
  .fetch_bursts_idle(u_axi_mgr.u_fetch.outst_q == '0),
  .fe_core_llr_loaded(fe_core_llr_loaded),
  .core_fe_llr_done(core_fe_llr_done),
  .core_fe_llr_done_id(core_fe_llr_done_id),
  .rr_job_id(u_core.u_rate_recovery.job_q.job.id),
  .rr_job_e(u_core.u_rate_recovery.job_q.job.e)
);
