// Copy-on-write pointers of the path LLRs through whole decodes at N = 32
//
// We play the tree sequencer and the PM unit around lmt_llr_mem: a depth-first
// walk of F and G steps over leaves of 1 to 16 bits, where every block covers
// all list positions, and after a forking leaf a commit whose paths come from
// any slots that held one, as the path manager proof allows. A ghost follows
// the copy that holds each slot's rows of every stage, and every register-stage
// read is checked against it.
module lmt_llr_ptr_fv
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic any_start,
  input logic [LIST_LOG_W-1:0] any_list_log2,
  input logic any_stall,
  input logic [2:0] any_leaf_log2,
  input logic any_fork,
  input logic [1:0] any_grow,
  input logic [L_MAX-1:0][SLOT_W-1:0] any_src_slot
);

  localparam int N = 32;
  localparam int N_LOG2 = 5;
  localparam int CHUNK_W = POS_W - 4;

  localparam logic [L_MAX-1:0][SLOT_W-1:0] SLOT_ORDER = {
    3'd7, 3'd3, 3'd5, 3'd1, 3'd6, 3'd2, 3'd4, 3'd0
  };
  localparam logic [3:0][L_MAX-1:0] SLOTS_IN_USE = {
    8'b1111_1111, 8'b0101_0101, 8'b0001_0001, 8'b0000_0001
  };

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_STEP,
    ST_COMMIT
  } state_e;

  // design under proof
  logic seq_dp_start;
  logic step_valid_s0;
  logic step_leaf_s0;
  logic [N_LOG_W-1:0] step_stage_s0;
  logic [PE_GROUPS-1:0] grp_valid_s0;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] grp_slot_s0;
  logic [PE_GROUPS-1:0][CHUNK_W-1:0] grp_chunk_s0;
  logic step_valid_s1;
  logic step_leaf_s1;
  logic [N_LOG_W-1:0] step_stage_s1;
  logic [PE_GROUPS-1:0] grp_valid_s1;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] grp_slot_s1;
  logic [PE_GROUPS-1:0][CHUNK_W-1:0] grp_chunk_s1;
  logic commit_valid;
  lmt_prep_t prep;
  lmt_dec_t commit;
  logic signed [PE_NUM-1:0][LLR_W-1:0] llr_a;
  logic signed [PE_NUM-1:0][LLR_W-1:0] llr_b;

  lmt_llr_mem #(
    .N_MAX(N)
  ) u_llr_mem (
    .clk(clk),
    .rst_n(rst_n),
    .rr_ch_wr_en('0),
    .rr_ch_wr_half(1'b0),
    .rr_ch_wr_acc(1'b0),
    .rr_ch_wr_addr('0),
    .rr_ch_wr_llr('0),
    .seq_dp_start(seq_dp_start),
    .seq_dp_prep(prep),
    .seq_dp_step_valid_s0(step_valid_s0),
    .seq_dp_step_stage_s0(step_stage_s0),
    .seq_dp_grp_valid_s0(grp_valid_s0),
    .seq_dp_grp_slot_s0(grp_slot_s0),
    .seq_dp_grp_chunk_s0(grp_chunk_s0),
    .seq_dp_step_valid_s1(step_valid_s1),
    .seq_dp_step_leaf_s1(step_leaf_s1),
    .seq_dp_step_stage_s1(step_stage_s1),
    .seq_dp_grp_valid_s1(grp_valid_s1),
    .seq_dp_grp_slot_s1(grp_slot_s1),
    .seq_dp_grp_chunk_s1(grp_chunk_s1),
    .mem_pe_llr_a(llr_a),
    .mem_pe_llr_b(llr_b),
    .pe_dp_llr('0),
    .pm_dp_commit_valid(commit_valid),
    .pm_dp_commit_fork(commit_valid),
    .pm_dp_commit(commit)
  );

  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // sequencer and PM unit
  state_e state_q;
  logic [N_LOG2:0] bit_q;
  logic [2:0] leaf_log2_q;
  logic [N_LOG_W-1:0] stage_q;
  logic block_q;
  logic leaf_begin_q;
  logic [LIST_LOG_W-1:0] list_log2_q;
  logic [LIST_LOG_W-1:0] active_log2_q;

  logic [N_LOG_W-1:0] top_stage;
  logic [2:0] leaf_log2;
  logic [N_LOG_W-1:0] stage;
  logic step_done;
  logic [1:0] groups_log2;
  logic [N_LOG2:0] bit_next;
  logic [LIST_LOG_W:0] grown_log2;

  always_comb begin
    top_stage = N_LOG_W'(N_LOG2);
    for (int b = N_LOG2 - 1; b >= 0; b--) begin
      if (bit_q[b]) begin
        top_stage = N_LOG_W'(b + 1);
      end
    end
    leaf_log2 = leaf_begin_q ? any_leaf_log2 : leaf_log2_q;
    stage = leaf_begin_q ? top_stage : stage_q;
    bit_next = bit_q + ((N_LOG2 + 1)'(1) << leaf_log2);
    grown_log2 = (LIST_LOG_W + 1)'(active_log2_q) + (LIST_LOG_W + 1)'(any_grow);

    // a step of 16 outputs a path takes two blocks when each path has one group
    groups_log2 = 2'd3 - active_log2_q;
    step_done = !((stage == N_LOG_W'(N_LOG2)) && (active_log2_q == 2'd3)) || block_q;

    seq_dp_start = (state_q == ST_IDLE) && any_start;
    step_valid_s0 = (state_q == ST_STEP) && !any_stall;
    step_leaf_s0 = (stage == N_LOG_W'(leaf_log2) + N_LOG_W'(1));
    step_stage_s0 = stage;
    for (int g = 0; g < PE_GROUPS; g++) begin
      logic [SLOT_W-1:0] position;
      logic [SLOT_W-1:0] lane_group;
      logic [CHUNK_W-1:0] chunk;
      position = SLOT_W'(g) >> groups_log2;
      lane_group = SLOT_W'(g) & ((SLOT_W'(1) << groups_log2) - SLOT_W'(1));
      chunk = (CHUNK_W'(block_q) << groups_log2) | CHUNK_W'(lane_group);
      grp_slot_s0[g] = SLOT_ORDER[position];
      grp_chunk_s0[g] = chunk;
      grp_valid_s0[g] = step_valid_s0 && (position < (SLOT_W + 1)'(1) << active_log2_q)
          && (chunk < ((stage == N_LOG_W'(N_LOG2)) ? CHUNK_W'(2) : CHUNK_W'(1)));
    end

    commit_valid = (state_q == ST_COMMIT) && !any_stall;
    prep = '0;
    prep.code.n_log2 = N_LOG_W'(N_LOG2);
    commit = '0;
    commit.slot_valid = SLOTS_IN_USE[grown_log2];
    commit.src_slot = any_src_slot;
  end

  // leaves are aligned and at most 16 bits; the list grows by at most two fork steps
  always_comb begin
    if ((state_q == ST_STEP) && leaf_begin_q) begin
      assume (any_leaf_log2 <= 3'd4);
      assume ((bit_q & ((N_LOG2 + 1)'(1) << any_leaf_log2) - (N_LOG2 + 1)'(1)) == '0);
    end
    if (commit_valid) begin
      assume (any_grow <= 2'd2);
      assume (grown_log2 <= (LIST_LOG_W + 1)'(list_log2_q));
      for (int q = 0; q < L_MAX; q++) begin
        if (commit.slot_valid[q]) begin
          assume (SLOTS_IN_USE[active_log2_q][any_src_slot[q]]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      bit_q <= '0;
      leaf_log2_q <= '0;
      stage_q <= '0;
      block_q <= 1'b0;
      leaf_begin_q <= 1'b0;
      list_log2_q <= '0;
      active_log2_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (any_start) begin
            state_q <= ST_STEP;
            bit_q <= '0;
            leaf_begin_q <= 1'b1;
            block_q <= 1'b0;
            list_log2_q <= any_list_log2;
            active_log2_q <= '0;
          end
        end
        ST_STEP: begin
          if (!any_stall) begin
            leaf_begin_q <= 1'b0;
            leaf_log2_q <= leaf_log2;
            block_q <= !step_done;
            stage_q <= stage;
            if (step_done) begin
              stage_q <= stage - N_LOG_W'(1);
              if (step_leaf_s0) begin
                leaf_begin_q <= 1'b1;
                bit_q <= bit_next;
                if (any_fork) begin
                  state_q <= ST_COMMIT;
                end else if (bit_next == (N_LOG2 + 1)'(N)) begin
                  state_q <= ST_IDLE;
                end
              end
            end
          end
        end
        default: begin
          if (!any_stall) begin
            active_log2_q <= grown_log2[LIST_LOG_W-1:0];
            state_q <= (bit_q == (N_LOG2 + 1)'(N)) ? ST_IDLE : ST_STEP;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s1 <= 1'b0;
      step_leaf_s1 <= 1'b0;
      step_stage_s1 <= '0;
      grp_valid_s1 <= '0;
      grp_slot_s1 <= '0;
      grp_chunk_s1 <= '0;
    end else begin
      step_valid_s1 <= step_valid_s0;
      step_leaf_s1 <= step_leaf_s0;
      step_stage_s1 <= step_stage_s0;
      grp_valid_s1 <= grp_valid_s0;
      grp_slot_s1 <= grp_slot_s0;
      grp_chunk_s1 <= grp_chunk_s0;
    end
  end

  // ghost: copy holding each slot's rows of a stage, and whether no other path wrote it since
  logic [L_MAX-1:0][N_LOG2-1:0][SLOT_W-1:0] owner_q;
  logic [L_MAX-1:0][N_LOG2-1:0] intact_q;
  logic write_now;
  logic [N_LOG_W-1:0] write_stage;
  logic [L_MAX-1:0] written;

  always_comb begin
    write_stage = step_stage_s1 - N_LOG_W'(1);
    write_now = step_valid_s1 && !step_leaf_s1 && (write_stage != '0);
    written = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      if (write_now && grp_valid_s1[g]) begin
        written[grp_slot_s1[g]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intact_q <= '0;
      owner_q <= '0;
    end else if (seq_dp_start) begin
      intact_q <= '0;
    end else begin
      if (commit_valid) begin
        for (int q = 0; q < L_MAX; q++) begin
          if (commit.slot_valid[q]) begin
            owner_q[q] <= owner_q[any_src_slot[q]];
            intact_q[q] <= intact_q[any_src_slot[q]];
          end
        end
      end
      if (write_now) begin
        for (int q = 0; q < L_MAX; q++) begin
          if (written[q]) begin
            owner_q[q][write_stage[2:0]] <= SLOT_W'(q);
            intact_q[q][write_stage[2:0]] <= 1'b1;
          end else if (written[owner_q[q][write_stage[2:0]]]) begin
            intact_q[q][write_stage[2:0]] <= 1'b0;
          end
        end
      end
    end
  end

  // every register-stage read of a path finds the rows its own ancestry wrote
  always_comb begin
    if (rst_n && step_valid_s1 && (step_stage_s1 < N_LOG_W'(N_LOG2))) begin
      for (int g = 0; g < PE_GROUPS; g++) begin
        if (grp_valid_s1[g]) begin
          assert (intact_q[grp_slot_s1[g]][step_stage_s1[2:0]]);
          assert (u_llr_mem.u_ctrl.copy_s1_q[g] == owner_q[grp_slot_s1[g]][step_stage_s1[2:0]]);
        end
      end
    end
  end

  // Rows a later step reads without rewriting them first: the stage of the next
  // step, the stages written earlier in this leaf, and every stage above whose
  // node still waits for its G step.
  logic [N_LOG_W-1:0] leaf_top_stage;
  logic [N_LOG2-1:0] needed;
  logic [L_MAX-1:0] active_slots;

  always_comb begin
    leaf_top_stage = N_LOG_W'(N_LOG2);
    for (int b = N_LOG2 - 1; b >= 0; b--) begin
      if (bit_q[b]) begin
        leaf_top_stage = N_LOG_W'(b + 1);
      end
    end
    active_slots = SLOTS_IN_USE[active_log2_q];
    needed = '0;
    for (int s = 1; s < N_LOG2; s++) begin
      if ((state_q != ST_IDLE) && (bit_q != '0 || !leaf_begin_q)) begin
        if ((N_LOG_W'(s) > leaf_top_stage) && !bit_q[s-1]) begin
          needed[s] = 1'b1;
        end
        if (leaf_begin_q && (N_LOG_W'(s) == leaf_top_stage)) begin
          needed[s] = 1'b1;
        end
        if (!leaf_begin_q && ((N_LOG_W'(s) == stage_q)
            || ((N_LOG_W'(s) > stage_q) && (N_LOG_W'(s) < leaf_top_stage)))) begin
          needed[s] = 1'b1;
        end
      end
    end
  end

  // inductive strengthening: walk shape, pointers agree with the ghost, needed rows intact
  always_comb begin
    if (rst_n) begin
      assert (active_log2_q <= list_log2_q);
      assert (bit_q <= (N_LOG2 + 1)'(N));
      if (state_q == ST_STEP) begin
        assert (bit_q < (N_LOG2 + 1)'(N));
        assert (leaf_log2_q <= 3'd4);
      end
      if ((state_q == ST_STEP) && !leaf_begin_q) begin
        assert ((bit_q & (((N_LOG2 + 1)'(1) << leaf_log2_q) - (N_LOG2 + 1)'(1))) == '0);
        assert (stage_q > N_LOG_W'(leaf_log2_q));
        assert (stage_q <= leaf_top_stage);
        assert (!block_q || (stage_q == N_LOG_W'(N_LOG2)));
      end
      if ((state_q == ST_STEP) && leaf_begin_q) begin
        assert (!block_q);
      end
      for (int q = 0; q < L_MAX; q++) begin
        for (int s = 1; s < N_LOG2; s++) begin
          if (intact_q[q][s]) begin
            assert (u_llr_mem.u_ctrl.ptr_q[q][s] == owner_q[q][s]);
          end
          if (needed[s] && active_slots[q]) begin
            assert (intact_q[q][s]
                    || (write_now && (write_stage == N_LOG_W'(s)) && written[q]));
          end
        end
      end
    end
  end

  // a whole decode at eight paths
  always_comb begin
    if (rst_n) begin
      cover ((state_q == ST_COMMIT) && !any_stall && (bit_q == (N_LOG2 + 1)'(N))
             && (grown_log2 == 3'd3));
    end
  end

endmodule
