// Core dispatch at two cores: handshakes, route occupancy, reuse rule and result order
module lmt_core_dispatch_fv
  import lmt_pkg::*;
#(
  parameter int ROUTE_DEPTH = 12,
  parameter int CORE_DEPTH = ROUTE_DEPTH / 2,
  parameter int BEAT_W = 2
) (
  input logic clk,
  input logic rst_n,

  input logic any_search_start,
  input logic any_job_valid,
  input logic any_watch,
  input logic [1:0] any_e,
  input logic [1:0] any_base,
  input logic any_share,
  input logic [1:0] any_job_ready,
  input logic [1:0] any_res_valid,
  input logic [1:0] any_res_last,
  input logic any_res_ready
);

  localparam int CORES = 2;
  localparam int EPOCH_W = 2;
  localparam int QUEUE_W = $clog2(CORE_DEPTH);
  localparam int COUNT_W = $clog2(CORE_DEPTH + 1);
  localparam int ROUTE_CNT_W = $clog2(ROUTE_DEPTH + 1);

  // A token varies only in its id, tag, watch mark (in cand), span and reuse
  // flag, and every other field is zero. A span field has its top and bottom
  // bits free.
  function automatic lmt_job_t token(input logic [JOB_ID_W-1:0] id, input logic [EPOCH_W-1:0] tag,
                                     input logic watch, input logic [1:0] e, input logic [1:0] base,
                                     input logic share);
    token = '0;
    token.id = id;
    token.tag = TAG_W'(tag);
    token.cand = CAND_W'(watch);
    token.e = {e[1], (E_W - 2)'(0), e[0]};
    token.llr_base = {base[1], (BUF_ADDR_W - 2)'(0), base[0]};
    token.share_llr = share;
  endfunction

  // design under proof
  logic fe_disp_search_start;
  logic fe_disp_job_valid;
  logic disp_fe_job_ready;
  lmt_job_t fe_disp_job;
  logic [CORES-1:0] disp_core_job_valid;
  logic [CORES-1:0] core_disp_job_ready;
  lmt_job_t [CORES-1:0] disp_core_job;
  logic [CORES-1:0] core_disp_res_valid;
  logic [CORES-1:0] disp_core_res_ready;
  lmt_res_hdr_t [CORES-1:0] core_disp_res_hdr;
  logic [CORES-1:0][RES_DATA_W-1:0] core_disp_res_data;
  logic [CORES-1:0] core_disp_res_last;
  logic disp_fe_res_valid;
  logic fe_disp_res_ready;
  lmt_res_hdr_t disp_fe_res_hdr;
  logic [RES_DATA_W-1:0] disp_fe_res_data;
  logic disp_fe_res_last;
  logic [JOB_ID_W-1:0] disp_port_head_id;

  lmt_core_dispatch #(
    .CORES(CORES),
    .ROUTE_DEPTH(ROUTE_DEPTH)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .fe_disp_search_start(fe_disp_search_start),
    .fe_disp_job_valid(fe_disp_job_valid),
    .disp_fe_job_ready(disp_fe_job_ready),
    .fe_disp_job(fe_disp_job),
    .disp_core_job_valid(disp_core_job_valid),
    .core_disp_job_ready(core_disp_job_ready),
    .disp_core_job(disp_core_job),
    .core_disp_res_valid(core_disp_res_valid),
    .disp_core_res_ready(disp_core_res_ready),
    .core_disp_res_hdr(core_disp_res_hdr),
    .core_disp_res_data(core_disp_res_data),
    .core_disp_res_last(core_disp_res_last),
    .disp_fe_res_valid(disp_fe_res_valid),
    .fe_disp_res_ready(fe_disp_res_ready),
    .disp_fe_res_hdr(disp_fe_res_hdr),
    .disp_fe_res_data(disp_fe_res_data),
    .disp_fe_res_last(disp_fe_res_last),
    .disp_port_head_id(disp_port_head_id)
  );

  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // front end
  // A token carries the number of search starts before it in its tag, so the
  // reuse check can tell searches apart. We assume that a search never starts
  // while an offer is held, which is what lets the tag stay fixed.
  logic [JOB_ID_W-1:0] fe_id_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic fe_hold_q;
  logic fe_watch_q;
  logic [1:0] fe_e_q;
  logic [1:0] fe_base_q;
  logic fe_share_q;
  logic watch_seen_q;
  logic [EPOCH_W-1:0] epoch;
  logic fe_watch;
  logic fe_take;

  always_comb begin
    epoch = epoch_q + EPOCH_W'(any_search_start);
    fe_watch = fe_hold_q ? fe_watch_q : any_watch;
    fe_disp_search_start = any_search_start;
    fe_disp_job_valid = fe_hold_q || any_job_valid;
    fe_disp_job = token(
      fe_id_q,
      epoch,
      fe_watch,
      fe_hold_q ? fe_e_q : any_e,
      fe_hold_q ? fe_base_q : any_base,
      fe_hold_q ? fe_share_q : any_share
    );
    fe_take = fe_disp_job_valid && disp_fe_job_ready;
  end

  always_comb begin
    if (fe_hold_q) begin
      assume (!any_search_start);
    end
    if (!fe_disp_job_valid || watch_seen_q) begin
      assume (!fe_watch);
    end
  end

  // the first id is any value
  always_ff @(posedge clk) begin
    if (fe_take) begin
      fe_id_q <= fe_id_q + JOB_ID_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
      fe_hold_q <= 1'b0;
      fe_watch_q <= 1'b0;
      fe_e_q <= '0;
      fe_base_q <= '0;
      fe_share_q <= 1'b0;
      watch_seen_q <= 1'b0;
    end else begin
      epoch_q   <= epoch;
      fe_hold_q <= fe_disp_job_valid && !disp_fe_job_ready;
      if (fe_take && fe_watch) begin
        watch_seen_q <= 1'b1;
      end
      if (any_job_valid && !fe_hold_q) begin
        fe_watch_q <= any_watch;
        fe_e_q <= any_e;
        fe_base_q <= any_base;
        fe_share_q <= any_share;
      end
    end
  end

  // cores
  // A core takes tokens whenever it has room for them and returns one record a
  // token, in the order it took them, in one to four beats. The header carries
  // the token id and the data its beat number, last flag and watch mark.
  logic [CORES-1:0][CORE_DEPTH-1:0][JOB_ID_W-1:0] core_ids_q;
  logic [CORES-1:0][CORE_DEPTH-1:0] core_marks_q;
  logic [CORES-1:0][QUEUE_W-1:0] core_rd_q;
  logic [CORES-1:0][QUEUE_W-1:0] core_wr_q;
  logic [CORES-1:0][COUNT_W-1:0] core_count_q;
  logic [CORES-1:0][BEAT_W-1:0] core_beat_q;
  logic [CORES-1:0] core_hold_q;
  logic [CORES-1:0] core_last_q;
  logic [CORES-1:0] core_take;
  logic [CORES-1:0] core_beat_done;
  logic [CORES-1:0] core_pop;

  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      core_disp_job_ready[c] = any_job_ready[c] && (core_count_q[c] != COUNT_W'(CORE_DEPTH));
      core_take[c] = disp_core_job_valid[c] && core_disp_job_ready[c];

      core_disp_res_valid[c] = core_hold_q[c] || (any_res_valid[c] && (core_count_q[c] != '0));
      core_disp_res_last[c] = core_hold_q[c] ? core_last_q[c]
          : (any_res_last[c] || (core_beat_q[c] == '1));
      core_disp_res_hdr[c] = '0;
      core_disp_res_hdr[c].id = core_ids_q[c][core_rd_q[c]];
      core_disp_res_data[c] = RES_DATA_W'({
        core_disp_res_last[c], core_beat_q[c], core_marks_q[c][core_rd_q[c]]
      });
      core_beat_done[c] = core_disp_res_valid[c] && disp_core_res_ready[c];
      core_pop[c] = core_beat_done[c] && core_disp_res_last[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_ids_q <= '0;
      core_marks_q <= '0;
      core_rd_q <= '0;
      core_wr_q <= '0;
      core_count_q <= '0;
      core_beat_q <= '0;
      core_hold_q <= '0;
      core_last_q <= '0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (core_take[c]) begin
          core_ids_q[c][core_wr_q[c]] <= disp_core_job[c].id;
          core_marks_q[c][core_wr_q[c]] <= disp_core_job[c].cand[0];
          core_wr_q[c] <= (core_wr_q[c] == QUEUE_W'(CORE_DEPTH - 1)) ? '0
              : core_wr_q[c] + QUEUE_W'(1);
        end
        if (core_pop[c]) begin
          core_rd_q[c] <= (core_rd_q[c] == QUEUE_W'(CORE_DEPTH - 1)) ? '0
              : core_rd_q[c] + QUEUE_W'(1);
        end
        core_count_q[c] <= core_count_q[c] + COUNT_W'(core_take[c]) - COUNT_W'(core_pop[c]);
        if (core_beat_done[c]) begin
          core_beat_q[c] <= core_pop[c] ? '0 : core_beat_q[c] + BEAT_W'(1);
        end
        core_hold_q[c] <= core_disp_res_valid[c] && !disp_core_res_ready[c];
        core_last_q[c] <= core_disp_res_last[c];
      end
    end
  end

  // result sink
  always_comb begin
    fe_disp_res_ready = any_res_ready;
  end

  // ghost: tokens taken and not yet returned, beat of the record in flight, and
  // the watched token with the number of records still ahead of it
  //
  // The solver may mark any one token. Its record must leave the merge whole,
  // once, and right after the records of every token taken before it, which
  // for every choice of token is the dispatch order.
  logic [ROUTE_CNT_W:0] outstanding_q;
  logic [BEAT_W-1:0] out_beat_q;
  logic watch_pending_q;
  logic watch_open_q;
  logic [JOB_ID_W-1:0] watch_id_q;
  logic [ROUTE_CNT_W:0] watch_ahead_q;
  logic out_take;
  logic out_done;
  logic out_watch;

  always_comb begin
    out_take  = disp_fe_res_valid && fe_disp_res_ready;
    out_done  = out_take && disp_fe_res_last;
    out_watch = disp_fe_res_data[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      out_beat_q <= '0;
      watch_pending_q <= 1'b0;
      watch_open_q <= 1'b0;
      watch_id_q <= '0;
      watch_ahead_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (ROUTE_CNT_W + 1)'(fe_take) - (ROUTE_CNT_W + 1)'(out_done);
      if (out_take) begin
        out_beat_q <= disp_fe_res_last ? '0 : out_beat_q + BEAT_W'(1);
      end
      if (fe_take && fe_watch) begin
        watch_pending_q <= 1'b1;
        watch_id_q <= fe_id_q;
        watch_ahead_q <= outstanding_q - (ROUTE_CNT_W + 1)'(out_done);
      end else if (out_done && watch_pending_q) begin
        if (out_watch) begin
          watch_pending_q <= 1'b0;
        end else begin
          watch_ahead_q <= watch_ahead_q - (ROUTE_CNT_W + 1)'(1);
        end
      end
      if (out_take && out_watch) begin
        watch_open_q <= !disp_fe_res_last;
      end
    end
  end

  // ghost: each core's offer last cycle, and the span of the last token it took
  logic [CORES-1:0] offer_valid_q;
  logic [CORES-1:0] offer_ready_q;
  logic [CORES-1:0][JOB_ID_W-1:0] offer_id_q;
  logic [CORES-1:0][EPOCH_W-1:0] offer_tag_q;
  logic [CORES-1:0] offer_watch_q;
  logic [CORES-1:0][1:0] offer_e_q;
  logic [CORES-1:0][1:0] offer_base_q;
  logic [CORES-1:0] offer_share_q;
  logic [CORES-1:0] span_valid_q;
  logic [CORES-1:0][EPOCH_W-1:0] span_tag_q;
  logic [CORES-1:0][1:0] span_e_q;
  logic [CORES-1:0][1:0] span_base_q;
  logic [CORES-1:0][EPOCH_W-1:0] core_tag;
  logic [CORES-1:0][1:0] core_e;
  logic [CORES-1:0][1:0] core_base;

  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      core_tag[c] = disp_core_job[c].tag[EPOCH_W-1:0];
      core_e[c] = {disp_core_job[c].e[E_W-1], disp_core_job[c].e[0]};
      core_base[c] = {disp_core_job[c].llr_base[BUF_ADDR_W-1], disp_core_job[c].llr_base[0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= '0;
      offer_ready_q <= '0;
      offer_id_q <= '0;
      offer_tag_q <= '0;
      offer_watch_q <= '0;
      offer_e_q <= '0;
      offer_base_q <= '0;
      offer_share_q <= '0;
      span_valid_q <= '0;
      span_tag_q <= '0;
      span_e_q <= '0;
      span_base_q <= '0;
    end else begin
      offer_valid_q <= disp_core_job_valid;
      offer_ready_q <= core_disp_job_ready;
      for (int c = 0; c < CORES; c++) begin
        offer_id_q[c] <= disp_core_job[c].id;
        offer_tag_q[c] <= core_tag[c];
        offer_watch_q[c] <= disp_core_job[c].cand[0];
        offer_e_q[c] <= core_e[c];
        offer_base_q[c] <= core_base[c];
        offer_share_q[c] <= disp_core_job[c].share_llr;
        if (core_take[c]) begin
          span_valid_q[c] <= 1'b1;
          span_tag_q[c] <= core_tag[c];
          span_e_q[c] <= core_e[c];
          span_base_q[c] <= core_base[c];
        end
      end
    end
  end

  // nothing moves in reset
  always_comb begin
    if (!rst_n) begin
      assert (!disp_fe_job_ready);
      assert (disp_core_job_valid == '0);
      assert (disp_core_res_ready == '0);
      assert (!disp_fe_res_valid);
    end
  end

  // offers to the cores: fields pass unchanged, held until taken, reuse only on the same span
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        if (disp_core_job_valid[c]) begin
          assert (disp_core_job[c] == token(
              disp_core_job[c].id,
              core_tag[c],
              disp_core_job[c].cand[0],
              core_e[c],
              core_base[c],
              disp_core_job[c].share_llr
          ));
        end
        if (offer_valid_q[c] && !offer_ready_q[c]) begin
          assert (disp_core_job_valid[c]);
          assert (disp_core_job[c] == token(
              offer_id_q[c],
              offer_tag_q[c],
              offer_watch_q[c],
              offer_e_q[c],
              offer_base_q[c],
              offer_share_q[c]
          ));
        end
        if (disp_core_job_valid[c] && disp_core_job[c].share_llr) begin
          assert (span_valid_q[c]);
          assert (span_tag_q[c] == core_tag[c]);
          assert (span_base_q[c] == core_base[c]);
          assert (span_e_q[c] == core_e[c]);
        end
      end
    end
  end

  // route occupancy
  always_comb begin
    if (rst_n) begin
      assert (outstanding_q <= (ROUTE_CNT_W + 1)'(ROUTE_DEPTH));
      assert (u_dut.route_count <= ROUTE_CNT_W'(ROUTE_DEPTH));
    end
  end

  // merged results: a beat leaves a core only through the merge, records whole and in order
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        if (core_beat_done[c]) begin
          assert (out_take);
          assert (disp_fe_res_hdr == core_disp_res_hdr[c]);
          assert (disp_fe_res_data == core_disp_res_data[c]);
          assert (disp_fe_res_last == core_disp_res_last[c]);
        end
      end
      if (out_take) begin
        assert ((core_beat_done & (core_beat_done - CORES'(1))) == '0);
        assert (core_beat_done != '0);
      end
      if (disp_fe_res_valid) begin
        assert (outstanding_q != '0);
        assert (disp_fe_res_data[BEAT_W:1] == out_beat_q);
        if (out_watch) begin
          assert (watch_pending_q);
          assert (watch_ahead_q == '0);
          assert (disp_fe_res_hdr.id == watch_id_q);
        end else begin
          assert (!watch_open_q);
        end
      end
      if (out_done && !out_watch && watch_pending_q) begin
        assert (watch_ahead_q != '0);
      end
    end
  end

  // invariants for induction
  // We restate what the route FIFO, the output slots and the cores hold, entry
  // by entry in dispatch order, so that the properties are inductive in one
  // step at any route depth. The k-th FIFO entry from the head that names core c
  // is that core's rank-th token, counting its queue from the read pointer and
  // then its output slot. The watched token is the entry at watch_ahead_q.
  localparam int ROUTE_PTR_W = (ROUTE_DEPTH > 1) ? $clog2(ROUTE_DEPTH) : 1;

  logic [ROUTE_DEPTH-1:0] route_live;
  logic [ROUTE_DEPTH-1:0] route_core;
  logic [ROUTE_DEPTH-1:0][JOB_ID_W-1:0] route_id;
  logic [ROUTE_DEPTH-1:0][ROUTE_CNT_W-1:0] route_rank;
  logic [ROUTE_DEPTH-1:0] route_marked;
  logic [ROUTE_CNT_W-1:0] route_ones;
  logic [ROUTE_PTR_W-1:0] route_rd;
  logic [ROUTE_PTR_W-1:0] route_wr;
  logic [ROUTE_CNT_W-1:0] route_cnt;
  logic [CORES-1:0][ROUTE_CNT_W-1:0] core_tokens;

  always_comb begin
    route_rd   = u_dut.u_route_fifo.rd_ptr_q;
    route_wr   = u_dut.u_route_fifo.wr_ptr_q;
    route_cnt  = u_dut.u_route_fifo.count_q;
    route_ones = '0;
    for (int k = 0; k < ROUTE_DEPTH; k++) begin
      automatic int position = int'(route_rd) + k;
      automatic logic [JOB_ID_W:0] entry;
      if (position >= ROUTE_DEPTH) begin
        position -= ROUTE_DEPTH;
      end
      entry = u_dut.u_route_fifo.entry_q[position];
      route_live[k] = ROUTE_CNT_W'(k) < route_cnt;
      route_core[k] = entry[JOB_ID_W];
      route_id[k] = entry[JOB_ID_W-1:0];
      route_rank[k] = route_core[k] ? route_ones : ROUTE_CNT_W'(k) - route_ones;
      route_marked[k] = watch_pending_q && (watch_ahead_q == (ROUTE_CNT_W + 1)'(k));
      if (route_live[k] && route_core[k]) begin
        route_ones = route_ones + ROUTE_CNT_W'(1);
      end
    end
    for (int c = 0; c < CORES; c++) begin
      core_tokens[c] = ROUTE_CNT_W'(core_count_q[c]) + ROUTE_CNT_W'(u_dut.slot_valid_q[c]);
    end
  end

  // route FIFO against the cores and the output slots
  always_comb begin
    if (rst_n) begin
      assert (int'(route_rd) < ROUTE_DEPTH);
      assert (int'(route_wr) < ROUTE_DEPTH);
      if (int'(route_rd) + int'(route_cnt) < ROUTE_DEPTH) begin
        assert (int'(route_wr) == int'(route_rd) + int'(route_cnt));
      end else begin
        assert (int'(route_wr) == int'(route_rd) + int'(route_cnt) - ROUTE_DEPTH);
      end
      assert (outstanding_q == (ROUTE_CNT_W + 1)'(route_cnt));
      assert (core_tokens[1] == route_ones);
      assert (core_tokens[0] == route_cnt - route_ones);
      for (int k = 0; k < ROUTE_DEPTH; k++) begin
        if (route_live[k]) begin
          automatic int c = int'(route_core[k]);
          automatic int slot = int'(core_rd_q[c]) + int'(route_rank[k]);
          if (slot >= CORE_DEPTH) begin
            slot -= CORE_DEPTH;
          end
          if (route_rank[k] < ROUTE_CNT_W'(core_count_q[c])) begin
            assert (core_ids_q[c][slot] == route_id[k]);
            assert (core_marks_q[c][slot] == route_marked[k]);
          end else begin
            assert (route_rank[k] == ROUTE_CNT_W'(core_count_q[c]));
            assert (u_dut.slot_valid_q[c]);
            assert (u_dut.slot_job_q[c].id == route_id[k]);
            assert (u_dut.slot_job_q[c].cand[0] == route_marked[k]);
          end
        end
        if (route_marked[k]) begin
          assert (route_live[k]);
          assert (route_id[k] == watch_id_q);
        end
      end
    end
  end

  // cores, beats and the watched record
  always_comb begin
    if (rst_n) begin
      if (watch_pending_q) begin
        assert (watch_seen_q);
        assert (watch_ahead_q < outstanding_q);
      end
      assert (watch_open_q == (watch_pending_q && (watch_ahead_q == '0) && (out_beat_q != '0)));
      if (route_cnt == '0) begin
        assert (out_beat_q == '0);
      end else begin
        assert (out_beat_q == core_beat_q[route_core[0]]);
      end
      for (int c = 0; c < CORES; c++) begin
        assert (int'(core_rd_q[c]) < CORE_DEPTH);
        assert (int'(core_wr_q[c]) < CORE_DEPTH);
        assert (core_count_q[c] <= COUNT_W'(CORE_DEPTH));
        if (int'(core_rd_q[c]) + int'(core_count_q[c]) < CORE_DEPTH) begin
          assert (int'(core_wr_q[c]) == int'(core_rd_q[c]) + int'(core_count_q[c]));
        end else begin
          assert (int'(core_wr_q[c]) == int'(core_rd_q[c]) + int'(core_count_q[c]) - CORE_DEPTH);
        end
        if (core_hold_q[c]) begin
          assert (core_count_q[c] != '0);
          assert (core_last_q[c] || (core_beat_q[c] != '1));
        end
        if ((route_cnt == '0) || (route_core[0] != 1'(c))) begin
          assert (core_beat_q[c] == '0);
        end
      end
    end
  end

  // router state against the ghost offers and spans
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        assert (u_dut.core_ready_q[c] == offer_ready_q[c]);
        assert (u_dut.core_took_q[c] == (offer_valid_q[c] && offer_ready_q[c]));
        if (u_dut.core_took_q[c]) begin
          assert (!u_dut.slot_valid_q[c]);
        end
        if (u_dut.slot_valid_q[c]) begin
          assert (u_dut.slot_job_q[c].e == u_dut.last_span_q[c].e);
          assert (u_dut.slot_job_q[c].llr_base == u_dut.last_span_q[c].llr_base);
          if (u_dut.last_valid_q[c]) begin
            assert (core_tag[c] == epoch_q);
          end
        end else if (u_dut.last_valid_q[c]) begin
          assert (span_valid_q[c]);
          assert (span_tag_q[c] == epoch_q);
          assert (span_e_q[c] == {u_dut.last_span_q[c].e[E_W-1], u_dut.last_span_q[c].e[0]});
          assert (span_base_q[c] == {
            u_dut.last_span_q[c].llr_base[BUF_ADDR_W-1], u_dut.last_span_q[c].llr_base[0]
          });
        end
      end
    end
  end

  // interesting states, run by core_dispatch_cover.sby
  logic [CORES-1:0] core_holds_watch;

  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      core_holds_watch[c] = (core_count_q[c] != '0) && core_marks_q[c][core_rd_q[c]]
          && (watch_ahead_q == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover ((core_count_q[0] != '0) && (core_count_q[1] != '0));
      cover (core_disp_res_valid[0] && core_disp_res_valid[1]);
      cover (u_dut.route_count == ROUTE_CNT_W'(ROUTE_DEPTH));
      cover ((outstanding_q == (ROUTE_CNT_W + 1)'(ROUTE_DEPTH)) && fe_disp_job_valid);
      cover (core_disp_res_valid[1] && !disp_core_res_ready[1] && core_holds_watch[0]);
      cover (core_disp_res_valid[0] && !disp_core_res_ready[0] && core_holds_watch[1]);
      cover (core_take[0] && disp_core_job[0].share_llr);
      cover (core_take[1] && disp_core_job[1].share_llr);
      cover (fe_take && any_search_start && (epoch_q != '0));
      cover (disp_core_job_valid[0] && !core_disp_job_ready[0] && disp_core_job_valid[1]);
      cover (out_done && out_watch && (watch_id_q == '1));
    end
  end

endmodule
