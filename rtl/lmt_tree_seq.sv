// Tree sequencer
//
// The builder turns a job's frozen map into its leaf schedule while the
// previous job decodes, into one of two schedule halves. At run time we stream
// the schedule into a short prefetch queue and expand every leaf into the G
// step above it and the F steps down to it, derived from the leaf's first bit
// and size alone. A step issues one block a cycle (s0: RAM read, s1: PE and
// write), and a block is stalled only for a macro conflict with the write of
// the block ahead or when the PM unit holds. A job with retries left keeps its
// halves after the last leaf until the CRC unit's verdict, and a failed attempt
// restarts the same job from its first leaf.
module lmt_tree_seq
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit IHP_MACRO = 1'b0,
  parameter bit SPECIAL_LEAVES = 1'b1,
  localparam int CHUNK_W = POS_W - 4,
  localparam int FRZ_WORDS = N_MAX / 64
) (
  input logic clk,
  input logic rst_n,

  // prepared code from code construction
  input logic ctor_seq_prep_valid,
  output logic seq_ctor_prep_ready,
  input lmt_prep_t ctor_seq_prep,

  // frozen map
  output logic seq_ctor_frz_rd_en,
  output logic seq_ctor_frz_half,
  output logic [N_LOG_W-1:0] seq_ctor_frz_addr,
  input logic [63:0] ctor_seq_frz_data,
  input logic [1:0][FRZ_WORDS-1:0] ctor_seq_frz_full,

  // channel LLRs ready, channel half release
  input logic rr_seq_prep_valid,
  output logic seq_rr_prep_ready,
  input lmt_prep_t rr_seq_prep,
  output logic seq_rr_ch_release,
  output logic seq_rr_ch_release_half,

  // message half state
  input logic [1:0] psum_seq_msg_free,

  // list state and flow control from the PM unit
  input logic pm_seq_hold,
  input logic pm_seq_dec_idle,
  input logic [L_MAX-1:0] pm_seq_pos_valid,
  input logic [L_MAX-1:0][SLOT_W-1:0] pm_seq_pos_slot,
  input logic [LIST_LOG_W-1:0] pm_seq_path_log2,

  // CRC unit
  output logic seq_crc_start,
  output lmt_prep_t seq_crc_prep,
  output logic seq_crc_end,
  output logic [CYC_W-1:0] seq_crc_cycles,
  input logic crc_seq_abort,
  input logic crc_seq_verdict,
  input logic crc_seq_retry,

  // job start and abort to the datapath
  output logic seq_dp_start,
  output lmt_prep_t seq_dp_prep,
  output logic [FLIPS_W-1:0] seq_dp_attempt,
  output logic seq_dp_abort,

  // step issue
  output logic seq_dp_step_valid_s0,
  output logic [N_LOG_W-1:0] seq_dp_step_stage_s0,
  output logic [PE_GROUPS-1:0] seq_dp_grp_valid_s0,
  output logic [PE_GROUPS-1:0][SLOT_W-1:0] seq_dp_grp_slot_s0,
  output logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s0,

  // step execute
  output logic seq_dp_step_valid_s1,
  output logic seq_dp_step_g_s1,
  output logic seq_dp_step_pass_s1,
  output logic [N_LOG_W-1:0] seq_dp_step_stage_s1,
  output logic seq_dp_step_last_s1,
  output logic seq_dp_step_leaf_s1,
  output lmt_leaf_t seq_dp_leaf_s1,
  output logic [PE_GROUPS-1:0] seq_dp_grp_valid_s1,
  output logic [PE_GROUPS-1:0][SLOT_W-1:0] seq_dp_grp_slot_s1,
  output logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s1
);

  localparam int N_MAX_LOG = $clog2(N_MAX);
  localparam int LEAF_W = $bits(lmt_leaf_t);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int RAM_STAGE_MIN = 5;
  localparam int BLOCK_W = CHUNK_W;

  typedef enum logic [2:0] {
    RUN_IDLE    = 3'd0,
    RUN_STEP    = 3'd1,
    RUN_DRAIN   = 3'd2,
    RUN_END     = 3'd3,
    RUN_VERDICT = 3'd4,
    RUN_RETRY   = 3'd5
  } run_state_e;

  // schedule builder
  logic build_half_q;
  logic [1:0] sched_valid_q;
  logic [1:0][CNT_W-1:0] sched_count_q;
  logic sched_release;
  logic run_half_q;
  logic build_busy;
  logic build_accept;
  logic build_write;
  logic build_abort;
  lmt_leaf_t build_leaf;

  assign seq_ctor_prep_ready = !build_busy && !build_write && !sched_valid_q[build_half_q];
  assign build_accept = ctor_seq_prep_valid && seq_ctor_prep_ready;

  // a job cut off by early termination stops the build of its own schedule
  assign build_abort = sched_release && build_busy && (build_half_q == run_half_q);

  lmt_sched_build #(
    .N_MAX(N_MAX),
    .SPECIAL_LEAVES(SPECIAL_LEAVES)
  ) u_build (
    .clk(clk),
    .rst_n(rst_n),
    .seq_build_start(build_accept),
    .seq_build_abort(build_abort),
    .seq_build_n_log2(ctor_seq_prep.code.n_log2),
    .seq_build_half(ctor_seq_prep.tbl_half),
    .ctor_build_frz_full(ctor_seq_frz_full[ctor_seq_prep.tbl_half]),
    .build_seq_busy(build_busy),
    .build_ctor_frz_rd_en(seq_ctor_frz_rd_en),
    .build_ctor_frz_half(seq_ctor_frz_half),
    .build_ctor_frz_addr(seq_ctor_frz_addr),
    .ctor_build_frz_data(ctor_seq_frz_data),
    .build_seq_leaf_valid(build_write),
    .build_seq_leaf(build_leaf)
  );

  // A half is claimed when its build starts, so a job can start on a
  // schedule that is still being written. Entries below the count are final.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_half_q  <= 1'b0;
      sched_valid_q <= '0;
      sched_count_q <= '0;
    end else begin
      if (build_accept) begin
        sched_valid_q[build_half_q] <= 1'b1;
        sched_count_q[build_half_q] <= '0;
      end
      if (build_write) begin
        sched_count_q[build_half_q] <= sched_count_q[build_half_q] + 1'b1;
      end
      if ((build_write && build_leaf.last) || build_abort) begin
        build_half_q <= !build_half_q;
      end
      if (sched_release) begin
        sched_valid_q[run_half_q] <= 1'b0;
      end
    end
  end

  // The job's prep comes from its schedule token, which carries the CRC
  // start value; rate recovery may have taken its copy before the build.
  lmt_prep_t [1:0] sched_prep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_prep_q <= '0;
    end else if (build_accept) begin
      sched_prep_q[build_half_q] <= ctor_seq_prep;
    end
  end

  // schedule storage, written by the builder and read by the walker
  logic sched_rd_en;
  logic [CNT_W-1:0] sched_rd_index_q;
  lmt_leaf_t sched_rd_leaf;
  lmt_leaf_t unused_sched_rd_a_leaf;

  lmt_ram_2p #(
    .DEPTH(2 * N_MAX),
    .WIDTH(LEAF_W),
    .IHP_MACRO(IHP_MACRO)
  ) u_sched (
    .clk(clk),
    .wr_en(build_write),
    .wr_addr({build_half_q, sched_count_q[build_half_q][N_MAX_LOG-1:0]}),
    .wr_data(build_leaf),
    .rd_en(sched_rd_en),
    .rd_addr({run_half_q, sched_rd_index_q[N_MAX_LOG-1:0]}),
    .rd_data(sched_rd_leaf),
    .rd_a_en(1'b0),
    .rd_a_addr('0),
    .rd_a_data(unused_sched_rd_a_leaf)
  );

  // job start and end

  run_state_e run_state_q;
  lmt_prep_t job_prep_q;
  logic msg_half_q;
  logic start_q;
  logic ch_held_q;
  logic ch_release_q;
  logic job_start;
  logic gen_done_q;
  logic last_leaf_s1;
  logic [CYC_W-1:0] cycles_q;
  logic counting_q;
  logic issue;
  logic [FLIPS_W-1:0] attempt_q;
  logic job_retries;
  logic verdict_wait;
  logic job_done;
  logic root_read_done;

  assign job_start = (run_state_q == RUN_IDLE) && sched_valid_q[run_half_q] && rr_seq_prep_valid
                     && psum_seq_msg_free[msg_half_q];
  assign seq_rr_prep_ready = job_start;
  assign seq_dp_abort = crc_seq_abort && ((run_state_q == RUN_STEP) || (run_state_q == RUN_DRAIN));

  // A job without retries ends at RUN_END as it always has. One with retries
  // keeps its halves until a verdict that asks for no retry.
  assign job_retries = (job_prep_q.job.flips != '0);
  assign verdict_wait = job_retries && ((run_state_q == RUN_END) || (run_state_q == RUN_VERDICT));
  assign job_done = ((run_state_q == RUN_END) && !job_retries)
                    || (verdict_wait && crc_seq_verdict && !crc_seq_retry);
  assign sched_release = job_done;

  assign seq_dp_start = start_q;
  assign seq_dp_prep = job_prep_q;
  assign seq_dp_attempt = attempt_q;
  assign seq_crc_start = start_q;
  assign seq_crc_prep = job_prep_q;
  assign seq_crc_end = (run_state_q == RUN_END);
  assign seq_crc_cycles = cycles_q;
  assign seq_rr_ch_release = ch_release_q;
  assign seq_rr_ch_release_half = job_prep_q.ch_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_state_q <= RUN_IDLE;
      job_prep_q <= '0;
      msg_half_q <= 1'b0;
      run_half_q <= 1'b0;
      start_q <= 1'b0;
      attempt_q <= '0;
    end else begin
      start_q <= job_start || (run_state_q == RUN_RETRY);
      if (job_done) begin
        msg_half_q <= !msg_half_q;
        run_half_q <= !run_half_q;
      end
      case (run_state_q)
        RUN_IDLE: begin
          if (job_start) begin
            job_prep_q <= sched_prep_q[run_half_q];
            job_prep_q.ch_half <= rr_seq_prep.ch_half;
            job_prep_q.msg_half <= msg_half_q;
            attempt_q <= '0;
            run_state_q <= RUN_STEP;
          end
        end
        RUN_STEP: begin
          if (seq_dp_abort || last_leaf_s1) begin
            run_state_q <= RUN_DRAIN;
          end
        end
        RUN_DRAIN: begin
          if (pm_seq_dec_idle) begin
            run_state_q <= RUN_END;
          end
        end
        RUN_END, RUN_VERDICT: begin
          if (!job_retries || (crc_seq_verdict && !crc_seq_retry)) begin
            run_state_q <= RUN_IDLE;
          end else if (crc_seq_verdict) begin
            run_state_q <= RUN_RETRY;
          end else begin
            run_state_q <= RUN_VERDICT;
          end
        end
        // the same job again, on the halves it holds
        RUN_RETRY: begin
          attempt_q   <= attempt_q + 1'b1;
          run_state_q <= RUN_STEP;
        end
        default: begin
          run_state_q <= RUN_IDLE;
        end
      endcase
    end
  end

  // Decode cycles from the first step to the end of the last leaf, which
  // includes its fork steps in the PM unit. A retry adds its own decode
  // cycles to the job's count, from its first step on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q   <= '0;
      counting_q <= 1'b0;
    end else begin
      if (start_q) begin
        if (attempt_q == '0) begin
          cycles_q <= '0;
        end
        counting_q <= 1'b0;
      end else if ((run_state_q == RUN_STEP) || (run_state_q == RUN_DRAIN)) begin
        if (issue) begin
          counting_q <= 1'b1;
        end
        if ((counting_q || issue) && (cycles_q != '1)) begin
          cycles_q <= cycles_q + 1'b1;
        end
      end
    end
  end

  // Channel half, released after the last read of the root. A job with
  // retries reads it again, so it holds the half until its verdict.
  assign root_read_done = seq_dp_step_valid_s1 && seq_dp_step_g_s1 && seq_dp_step_last_s1
                          && (seq_dp_step_stage_s1 == job_prep_q.code.n_log2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_held_q <= 1'b0;
      ch_release_q <= 1'b0;
    end else begin
      ch_release_q <= 1'b0;
      if (start_q) begin
        ch_held_q <= 1'b1;
      end else if (ch_held_q) begin
        if ((root_read_done && !job_retries) || job_done) begin
          ch_held_q <= 1'b0;
          ch_release_q <= 1'b1;
        end
      end
    end
  end

  // leaf prefetch queue

  lmt_leaf_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_PTR_W-1:0] queue_wr_q;
  logic [QUEUE_PTR_W-1:0] queue_rd_q;
  logic [QUEUE_CNT_W-1:0] queue_count_q;
  logic sched_rd_pending_q;
  logic queue_pop;
  lmt_leaf_t queue_head;

  assign queue_head = queue_q[queue_rd_q];
  assign sched_rd_en = (run_state_q == RUN_STEP) && !start_q
                       && (sched_rd_index_q < sched_count_q[run_half_q])
                       && ((queue_count_q + QUEUE_CNT_W'(sched_rd_pending_q)) < QUEUE_CNT_W'(QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_count_q <= '0;
      sched_rd_pending_q <= 1'b0;
      sched_rd_index_q <= '0;
    end else begin
      sched_rd_pending_q <= sched_rd_en;
      if (start_q) begin
        queue_wr_q <= '0;
        queue_rd_q <= '0;
        queue_count_q <= '0;
        sched_rd_index_q <= '0;
      end else begin
        if (sched_rd_en) begin
          sched_rd_index_q <= sched_rd_index_q + 1'b1;
        end
        if (sched_rd_pending_q) begin
          queue_wr_q <= queue_wr_q + 1'b1;
        end
        if (queue_pop) begin
          queue_rd_q <= queue_rd_q + 1'b1;
        end
        if (sched_rd_pending_q != queue_pop) begin
          queue_count_q <= sched_rd_pending_q ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_rd_pending_q) begin
      queue_q[queue_wr_q] <= sched_rd_leaf;
    end
  end

  // step generator

  logic cur_valid_q;
  logic cur_first_q;
  lmt_leaf_t cur_leaf_q;
  logic cur_g_q;
  logic [N_LOG_W-1:0] cur_stage_q;
  logic [BLOCK_W-1:0] cur_block_q;

  logic [N_LOG_W-1:0] group_log2;
  logic [N_LOG_W-1:0] block_log2;
  logic [N_LOG_W-1:0] chunk_log2;
  logic last_block;
  logic leaf_step;
  logic ram_conflict;
  logic load_leaf;
  logic [N_LOG_W-1:0] head_stage;
  logic [N_LOG_W-1:0] wr_stage_s1;

  assign group_log2 = N_LOG_W'(3) - N_LOG_W'(pm_seq_path_log2);
  assign chunk_log2 = (cur_stage_q > N_LOG_W'(4)) ? cur_stage_q - N_LOG_W'(4) : '0;
  assign block_log2 = (chunk_log2 > group_log2) ? chunk_log2 - group_log2 : '0;
  assign last_block = (cur_block_q == BLOCK_W'((1 << block_log2) - 1));
  assign leaf_step = (cur_stage_q == N_LOG_W'(cur_leaf_q.size_log2) + N_LOG_W'(1));

  // A block that reads a RAM stage of the parity the block ahead writes waits
  // one cycle. This covers the macro port and the read-after-write of the stage.
  // Leaf steps write nothing, so they never make a block wait.
  assign wr_stage_s1 = seq_dp_step_stage_s1 - N_LOG_W'(1);
  assign ram_conflict = seq_dp_step_valid_s1 && !seq_dp_step_leaf_s1
                        && (wr_stage_s1 >= N_LOG_W'(RAM_STAGE_MIN))
                        && (cur_stage_q >= N_LOG_W'(RAM_STAGE_MIN))
                        && (cur_stage_q != job_prep_q.code.n_log2)
                        && (wr_stage_s1[0] == cur_stage_q[0]);

  assign issue = cur_valid_q && (run_state_q == RUN_STEP) && !pm_seq_hold && !ram_conflict
                 && !crc_seq_abort;

  // First step of the leaf at the queue head. A leaf that is the whole code
  // (N = 32 at rates near 1) gets a single leaf step one stage above the root,
  // which reads the channel LLRs.
  always_comb begin
    head_stage = job_prep_q.code.n_log2;
    if (N_LOG_W'(queue_head.size_log2) == job_prep_q.code.n_log2) begin
      head_stage = job_prep_q.code.n_log2 + N_LOG_W'(1);
    end else if (!cur_first_q) begin
      head_stage = N_LOG_W'(1);
      for (int b = POS_W - 1; b >= 0; b--) begin
        if (queue_head.first_bit[b]) begin
          head_stage = N_LOG_W'(b + 1);
        end
      end
    end
  end

  assign load_leaf = (run_state_q == RUN_STEP) && !gen_done_q && (queue_count_q != '0)
                     && (!cur_valid_q || (issue && last_block && leaf_step && !cur_leaf_q.last));
  assign queue_pop = load_leaf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_first_q <= 1'b0;
      cur_leaf_q <= '0;
      cur_g_q <= 1'b0;
      cur_stage_q <= '0;
      cur_block_q <= '0;
      gen_done_q <= 1'b0;
    end else if (start_q) begin
      cur_valid_q <= 1'b0;
      cur_first_q <= 1'b1;
      gen_done_q  <= 1'b0;
    end else if (run_state_q != RUN_STEP) begin
      cur_valid_q <= 1'b0;
    end else begin
      if (issue) begin
        if (!last_block) begin
          cur_block_q <= cur_block_q + 1'b1;
        end else if (!leaf_step) begin
          cur_g_q <= 1'b0;
          cur_stage_q <= cur_stage_q - 1'b1;
          cur_block_q <= '0;
        end else begin
          cur_valid_q <= 1'b0;
          if (cur_leaf_q.last) begin
            gen_done_q <= 1'b1;
          end
        end
      end
      if (load_leaf) begin
        cur_valid_q <= 1'b1;
        cur_first_q <= 1'b0;
        cur_leaf_q <= queue_head;
        cur_g_q <= !cur_first_q;
        cur_stage_q <= head_stage;
        cur_block_q <= '0;
      end
    end
  end

  // group assignment: list position g >> group_log2 owns group g
  always_comb begin
    seq_dp_step_valid_s0 = issue;
    seq_dp_step_stage_s0 = cur_stage_q;
    for (int g = 0; g < PE_GROUPS; g++) begin
      seq_dp_grp_slot_s0[g] = pm_seq_pos_slot[g>>group_log2];
      seq_dp_grp_chunk_s0[g] = (cur_block_q << group_log2) | BLOCK_W'(g & ((1 << group_log2) - 1));
      seq_dp_grp_valid_s0[g] = issue && pm_seq_pos_valid[g>>group_log2]
                               && (int'(seq_dp_grp_chunk_s0[g]) < (1 << chunk_log2));
    end
  end

  // issue to execute

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_dp_step_valid_s1 <= 1'b0;
      seq_dp_step_g_s1 <= 1'b0;
      seq_dp_step_pass_s1 <= 1'b0;
      seq_dp_step_stage_s1 <= '0;
      seq_dp_step_last_s1 <= 1'b0;
      seq_dp_step_leaf_s1 <= 1'b0;
      seq_dp_leaf_s1 <= '0;
      seq_dp_grp_valid_s1 <= '0;
      seq_dp_grp_slot_s1 <= '0;
      seq_dp_grp_chunk_s1 <= '0;
    end else begin
      seq_dp_step_valid_s1 <= issue;
      seq_dp_grp_valid_s1  <= seq_dp_grp_valid_s0;
      if (issue) begin
        seq_dp_step_g_s1 <= cur_g_q;
        seq_dp_step_pass_s1 <= (cur_stage_q > job_prep_q.code.n_log2);
        seq_dp_step_stage_s1 <= cur_stage_q;
        seq_dp_step_last_s1 <= last_block;
        seq_dp_step_leaf_s1 <= leaf_step;
        seq_dp_leaf_s1 <= cur_leaf_q;
        seq_dp_grp_slot_s1 <= seq_dp_grp_slot_s0;
        seq_dp_grp_chunk_s1 <= seq_dp_grp_chunk_s0;
      end
    end
  end

  assign last_leaf_s1 = seq_dp_step_valid_s1 && seq_dp_step_leaf_s1 && seq_dp_step_last_s1
                        && seq_dp_leaf_s1.last;

  // Schedule waits: cycles in which a job has its channel LLRs but its
  // schedule half is not claimed yet, or the walker has run out of leaves
  // that the builder has written.
  logic sched_wait;
  logic [31:0] sched_wait_cycles_q;

  assign sched_wait = ((run_state_q == RUN_IDLE) && !sched_valid_q[run_half_q] && rr_seq_prep_valid
                       && psum_seq_msg_free[msg_half_q])
                      || ((run_state_q == RUN_STEP) && !start_q && !gen_done_q && !cur_valid_q
                          && (queue_count_q == '0) && !sched_rd_pending_q
                          && (sched_rd_index_q >= sched_count_q[run_half_q]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_wait_cycles_q <= '0;
    end else if (sched_wait && (sched_wait_cycles_q != '1)) begin
      sched_wait_cycles_q <= sched_wait_cycles_q + 1'b1;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{ctor_seq_prep, rr_seq_prep};

endmodule
