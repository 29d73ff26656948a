// Checker for lmt_csr_dl: AXI4-Lite outputs and queue occupancy
module lmt_csr_dl_chk
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic s_axil_awready,
  input logic s_axil_wready,
  input logic s_axil_arready,
  input logic s_axil_bvalid,
  input logic s_axil_bready,
  input logic [1:0] s_axil_bresp,
  input logic s_axil_rvalid,
  input logic s_axil_rready,
  input logic [31:0] s_axil_rdata,
  input logic [1:0] s_axil_rresp,
  input logic [JOBQ_CNT_W-1:0] jobq_count_q,
  input lmt_search_t [JOBQ_DEPTH-1:0] jobq_search_q,
  input logic [FLIPS_W-1:0] cfg_flips_q,
  input logic [RESQ_CNT_W-1:0] resq_count_q,
  input logic [REC_WORD_W-1:0] resq_word_q,
  input logic csr_fe_jobq_push,
  input logic csr_fe_jobq_pop,
  input logic rec_write,
  input logic res_pop,
  input logic ctrl_csr_rec_valid
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // no ready while in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // responses held until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // one write and one read at a time
  a_no_aw_while_b :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_axil_bvalid |-> !s_axil_awready);
  a_no_ar_while_r :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_axil_rvalid |-> !s_axil_arready);

  // job queue
  a_jobq_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) jobq_count_q <= JOBQ_CNT_W'(JOBQ_DEPTH));
  a_jobq_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    csr_fe_jobq_push |-> jobq_count_q != JOBQ_CNT_W'(JOBQ_DEPTH));
  a_jobq_flips_at_submit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    csr_fe_jobq_push |=> jobq_search_q[jobq_count_q-1'b1].flips == $past(
      cfg_flips_q
  ));
  a_jobq_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) csr_fe_jobq_pop |-> jobq_count_q != '0);

  // result queue
  a_resq_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) resq_count_q <= RESQ_CNT_W'(RESQ_DEPTH));
  a_resq_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    rec_write |-> resq_count_q != RESQ_CNT_W'(RESQ_DEPTH));
  a_resq_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) res_pop |-> resq_count_q != '0);
  a_resq_record_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) resq_word_q != '0 |-> ctrl_csr_rec_valid);

endmodule

bind lmt_csr_dl lmt_csr_dl_chk u_chk (.*);
