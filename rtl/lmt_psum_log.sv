// Message halves, message row writes and the slot log
//
// Message rows and the slot log are double-buffered. A half is taken by a job
// start and given back by the result writer, and it is free again once every
// user has let go of it. A retry starts again on the half its job holds and
// rewrites it from the first leaf, without taking it a second time. A commit
// writes its leaf bits, aligned to their block, into the half being decoded,
// and a fork step also appends one slot log entry. The result writer reads an
// even and an odd entry a cycle.
module lmt_psum_log
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit IHP_MACRO = 1'b0
) (
  input logic clk,
  input logic rst_n,

  // job start
  input logic seq_dp_start,
  input lmt_prep_t seq_dp_prep,
  input logic [FLIPS_W-1:0] seq_dp_attempt,
  output logic [1:0] psum_seq_msg_free,

  // leaf commit
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork,
  input logic [POS_W-1:0] pm_dp_commit_first_bit,
  input logic [L_MAX-1:0][SLOT_W-1:0] pm_dp_commit_src_slot,
  input logic [L_MAX-1:0][LEAF_MAX-1:0] pm_dp_commit_bits,
  input logic [LEAF_MAX-1:0] pm_dp_commit_info_mask,

  // message row write
  output logic msg_wr_half,
  output logic [LEAF_MAX-1:0] msg_wr_mask,
  output logic [L_MAX-1:0][LEAF_MAX-1:0] msg_wr_bits,

  // slot log read, an even and an odd entry a read
  input logic rw_psum_log_rd_en,
  input logic rw_psum_log_half,
  input logic [CNT_W-2:0] rw_psum_log_addr,
  output lmt_slot_log_t [1:0] psum_rw_log,
  output logic [CNT_W-1:0] psum_rw_log_count,

  // message half release
  input logic rw_psum_msg_release,
  input logic rw_psum_msg_release_half
);

  localparam int LOG_W = $bits(lmt_slot_log_t);
  localparam int USERS_W = 2;
  localparam int BLOCK_LOG = $clog2(LEAF_MAX);

  logic msg_half_q;
  logic [1:0][USERS_W-1:0] users_q;
  logic [1:0][CNT_W-1:0] log_count_q;
  logic [1:0] user_add;
  logic [1:0] user_remove;

  // job state and message half users
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      user_add[h] = seq_dp_start && (seq_dp_attempt == '0) && (int'(seq_dp_prep.msg_half) == h);
      user_remove[h] = rw_psum_msg_release && (int'(rw_psum_msg_release_half) == h);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_half_q <= 1'b0;
      users_q <= '0;
      log_count_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (user_add[h] != user_remove[h]) begin
          users_q[h] <= user_add[h] ? users_q[h] + 1'b1 : users_q[h] - 1'b1;
        end
      end
      if (seq_dp_start) begin
        msg_half_q <= seq_dp_prep.msg_half;
        log_count_q[seq_dp_prep.msg_half] <= '0;
      end else if (pm_dp_commit_valid && pm_dp_commit_fork) begin
        log_count_q[msg_half_q] <= log_count_q[msg_half_q] + 1'b1;
      end
    end
  end

  assign psum_seq_msg_free[0] = (users_q[0] == '0);
  assign psum_seq_msg_free[1] = (users_q[1] == '0);

  // message row write
  // A leaf of up to 32 bits never crosses an aligned 32-bit block, so its bits
  // are shifted into block position and a lane mask selects them. Larger
  // leaves are R0 and write nothing.
  assign msg_wr_half = msg_half_q;
  assign msg_wr_mask = pm_dp_commit_info_mask << pm_dp_commit_first_bit[BLOCK_LOG-1:0];

  always_comb begin
    for (int q = 0; q < L_MAX; q++) begin
      msg_wr_bits[q] = pm_dp_commit_bits[q] << pm_dp_commit_first_bit[BLOCK_LOG-1:0];
    end
  end

  // Slot log, one macro per half so traceback and decode never share a port. A
  // word holds an even entry in its low half and the next odd entry in its high
  // half, and a write masks the other half.
  //
  // We pad a macro log to 512 pairs. At N_MAX = 512 its 256 pairs of 68 bits
  // would otherwise go into eight 64 x 64 macros (0.40 mm2 a half) rather
  // than one 512 x 64 and one 512 x 8 (0.18 mm2), which the wrapper turns
  // down as more than half empty.
  localparam int PAIR_MIN = IHP_MACRO ? 512 : 1;
  localparam int PAIR_DEPTH = (N_MAX / 2 > PAIR_MIN) ? N_MAX / 2 : PAIR_MIN;
  localparam int PAIR_AW = $clog2(PAIR_DEPTH);

  lmt_slot_log_t log_entry;
  logic [1:0][1:0][LOG_W-1:0] log_rdata;
  logic log_rd_half_q;

  always_comb begin
    log_entry.first_bit = pm_dp_commit_first_bit;
    log_entry.parent = pm_dp_commit_src_slot;
  end

  for (genvar h = 0; h < 2; h++) begin : g_log
    logic log_write;
    logic log_read;
    logic log_odd;

    assign log_write = pm_dp_commit_valid && pm_dp_commit_fork && (int'(msg_half_q) == h);
    assign log_read  = rw_psum_log_rd_en && (int'(rw_psum_log_half) == h);
    assign log_odd   = log_count_q[h][0];

    lmt_ram_1p #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH(2 * LOG_W),
      .IHP_MACRO(IHP_MACRO)
    ) u_log (
      .clk(clk),
      .req(log_write || log_read),
      .we(log_write),
      .addr(log_write ? log_count_q[h][PAIR_AW:1] : rw_psum_log_addr[PAIR_AW-1:0]),
      .wmask(log_odd ? {{LOG_W{1'b1}}, {LOG_W{1'b0}}} : {{LOG_W{1'b0}}, {LOG_W{1'b1}}}),
      .wdata({log_entry, log_entry}),
      .rdata(log_rdata[h])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_rd_half_q <= 1'b0;
    end else if (rw_psum_log_rd_en) begin
      log_rd_half_q <= rw_psum_log_half;
    end
  end

  assign psum_rw_log = log_rdata[log_rd_half_q];
  assign psum_rw_log_count = log_count_q[rw_psum_log_half];

  logic unused_inputs;
  assign unused_inputs = ^{seq_dp_prep, rw_psum_log_addr};

endmodule
