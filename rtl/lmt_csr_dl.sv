// Downlink control and status registers, job queue and result queue
//
// The AXI4-Lite port takes one write and one read at a time; the write address
// and data are held until both have arrived and the write acts in the cycle the
// second one is accepted. The job queue keeps two searches in registers, the
// head at entry 0, because the blind-search controller reads all 64 candidates
// of the head at once. Result records are eight words in a two-port RAM, written
// one word a cycle and counted only when the last word is in.
module lmt_csr_dl
  import lmt_pkg::*;
  import lmt_dl_pkg::*;
#(
  parameter bit IHP_MACRO = 1'b0,
  parameter int CORES = 2
) (
  input logic clk,
  input logic rst_n,

  // AXI4-Lite subordinate
  input logic [11:0] s_axil_awaddr,
  input logic [2:0] s_axil_awprot,
  input logic s_axil_awvalid,
  output logic s_axil_awready,
  input logic [31:0] s_axil_wdata,
  input logic [3:0] s_axil_wstrb,
  input logic s_axil_wvalid,
  output logic s_axil_wready,
  output logic [1:0] s_axil_bresp,
  output logic s_axil_bvalid,
  input logic s_axil_bready,
  input logic [11:0] s_axil_araddr,
  input logic [2:0] s_axil_arprot,
  input logic s_axil_arvalid,
  output logic s_axil_arready,
  output logic [31:0] s_axil_rdata,
  output logic [1:0] s_axil_rresp,
  output logic s_axil_rvalid,
  input logic s_axil_rready,

  output logic irq,

  // job queue, entry 0 is the oldest search
  output logic [JOBQ_DEPTH-1:0] csr_fe_jobq_valid,
  output lmt_search_t [JOBQ_DEPTH-1:0] csr_fe_jobq_search,
  output lmt_cand_t [CAND_MAX-1:0] csr_ctrl_head_cand,
  output logic csr_fe_jobq_push,
  output logic csr_fe_jobq_pop,
  output logic [TIMEOUT_W-1:0] csr_ing_pkt_timeout,

  // stream events
  input logic ing_csr_orphan,
  input logic ing_csr_overflow,
  input logic ing_csr_missing,
  input logic ing_csr_pkt_active,

  // records into the result queue
  input logic ctrl_csr_rec_valid,
  output logic csr_ctrl_rec_ready,
  input lmt_record_t ctrl_csr_rec,

  // every decoder core idle
  input logic core_csr_idle
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [31:0] ID_VALUE = 32'h4C4D_5444;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;
  localparam int CAPS_CORES_LSB = 9;
  localparam int CAPS_FLIPS_LSB = 12;
  localparam logic [31:0] CAPS_VALUE = 32'h0000_0089 | (32'(CORES) << CAPS_CORES_LSB) |
      (32'(FLIPS_MAX) << CAPS_FLIPS_LSB);
  localparam logic [TIMEOUT_W-1:0] PKT_TIMEOUT_RESET = 16'h00FF;

  localparam int ERR_BITS = 5;
  localparam int ERR_SUBMIT_FULL = 0;
  localparam int ERR_UNMAPPED = 1;
  localparam int ERR_ORPHAN = 2;
  localparam int ERR_OVERFLOW = 3;
  localparam int ERR_MISSING = 4;

  localparam int IRQ_BITS = 3;
  localparam int IRQ_HIT = 0;
  localparam int IRQ_SUMMARY = 1;
  localparam int IRQ_ERROR = 2;

  localparam int DROP_W = 16;
  localparam int RESQ_PTR_W = $clog2(RESQ_DEPTH);

  // word offsets (byte offset / 4)
  typedef enum logic [9:0] {
    REG_ID          = 10'h000,
    REG_VERSION     = 10'h001,
    REG_CAPS        = 10'h002,
    REG_STATUS      = 10'h003,
    REG_ERR         = 10'h004,
    REG_IRQ_STATUS  = 10'h005,
    REG_IRQ_ENABLE  = 10'h006,
    REG_CFG         = 10'h007,
    REG_PKT_TIMEOUT = 10'h008,
    REG_DROP_COUNT  = 10'h009,
    REG_RES_POP     = 10'h018,
    REG_SD_ID       = 10'h020,
    REG_SD_CODE     = 10'h021,
    REG_SD_SUBMIT   = 10'h022
  } lmt_reg_e;

  localparam logic [9:0] REG_RES_WORD_BASE = 10'h010;
  localparam logic [9:0] REG_SD_CAND_BASE = 10'h040;

  // register file
  logic active_q;
  logic [ERR_BITS-1:0] err_q;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [LIST_LOG_W-1:0] cfg_list_log2_q;
  logic cfg_early_stop_q;
  logic [FLIPS_W-1:0] cfg_flips_q;
  logic [PM_W-1:0] cfg_pm_gap_min_q;
  logic [TIMEOUT_W-1:0] pkt_timeout_q;
  logic [DROP_W-1:0] drop_count_q;
  logic [TAG_W-1:0] sd_tag_q;
  logic [RNTI_W-1:0] sd_rnti_q;
  logic [K_W-1:0] sd_k_q;
  logic [CRC_LEN_W-1:0] sd_crc_len_q;
  logic [COUNT_W-1:0] sd_count_q;
  lmt_cand_t [CAND_MAX-1:0] sd_cand_q;

  // job queue
  logic [JOBQ_CNT_W-1:0] jobq_count_q;
  lmt_search_t [JOBQ_DEPTH-1:0] jobq_search_q;
  lmt_cand_t [JOBQ_DEPTH-1:0][CAND_MAX-1:0] jobq_cand_q;

  // result queue
  logic [RESQ_CNT_W-1:0] resq_count_q;
  logic [RESQ_PTR_W-1:0] resq_wr_ptr_q;
  logic [RESQ_PTR_W-1:0] resq_rd_ptr_q;
  logic [REC_WORD_W-1:0] resq_word_q;
  logic [31:0] resq_rd_data;
  logic [31:0] unused_resq_rd_a_data;

  // AXI write channel
  logic aw_held_q;
  logic [11:0] aw_addr_q;
  logic w_held_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic aw_fire;
  logic w_fire;
  logic wr_do;
  logic [9:0] wr_word;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic [31:0] wr_mask;
  logic wr_mapped;
  logic wr_any_strb;
  logic [CAND_W-1:0] wr_cand;

  // AXI read channel
  logic r_valid_q;
  logic [1:0] r_resp_q;
  logic [31:0] r_data_q;
  logic r_res_sel_q;
  logic ar_fire;
  logic [9:0] rd_word;
  logic rd_mapped;
  logic [31:0] rd_value;
  logic rd_res_word;

  // events
  logic submit;
  logic submit_ok;
  logic submit_full;
  logic res_pop;
  logic rec_write;
  logic rec_fire;
  logic rec_is_summary;
  logic [ERR_BITS-1:0] err_set;
  logic [ERR_BITS-1:0] err_clr;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clr;

  // register map
  function automatic logic reg_mapped(input logic [9:0] word);
    logic mapped;
    mapped = (word <= REG_DROP_COUNT);
    mapped |= (word >= REG_RES_WORD_BASE) && (word <= REG_RES_POP);
    mapped |= (word >= REG_SD_ID) && (word <= REG_SD_SUBMIT);
    mapped |= (word >= REG_SD_CAND_BASE) && (word < REG_SD_CAND_BASE + 10'(CAND_MAX));
    return mapped;
  endfunction

  // byte-strobed update of a field that sits at bit lsb
  function automatic logic [31:0] merge_at(input logic [31:0] field, input int lsb,
                                           input logic [31:0] data, input logic [31:0] mask);
    return (((field << lsb) & ~mask) | (data & mask)) >> lsb;
  endfunction

  // leave reset one cycle after the synchronized reset so no ready is seen in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // write address and data in either order
  assign s_axil_awready = active_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready = active_q && !w_held_q && !b_valid_q;
  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign wr_do = (aw_held_q || aw_fire) && (w_held_q || w_fire);
  assign wr_word = aw_held_q ? aw_addr_q[11:2] : s_axil_awaddr[11:2];
  assign wr_data = w_held_q ? w_data_q : s_axil_wdata;
  assign wr_strb = w_held_q ? w_strb_q : s_axil_wstrb;
  assign wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign wr_mapped = reg_mapped(wr_word);
  assign wr_any_strb = |wr_strb;
  assign wr_cand = wr_word[CAND_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (wr_do) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= (!wr_mapped || submit_full) ? RESP_SLVERR : RESP_OKAY;
      end else begin
        if (aw_fire) begin
          aw_held_q <= 1'b1;
        end
        if (w_fire) begin
          w_held_q <= 1'b1;
        end
        if (s_axil_bvalid && s_axil_bready) begin
          b_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;

  // commands
  assign submit = wr_do && (wr_word == REG_SD_SUBMIT) && wr_any_strb;
  assign submit_full = submit && (jobq_count_q == JOBQ_CNT_W'(JOBQ_DEPTH));
  assign submit_ok = submit && !submit_full;
  assign res_pop = wr_do && (wr_word == REG_RES_POP) && wr_any_strb && (resq_count_q != '0);

  // read/write registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
      cfg_list_log2_q <= '0;
      cfg_early_stop_q <= 1'b0;
      cfg_flips_q <= '0;
      cfg_pm_gap_min_q <= '0;
      pkt_timeout_q <= PKT_TIMEOUT_RESET;
      sd_tag_q <= '0;
      sd_rnti_q <= '0;
      sd_k_q <= '0;
      sd_crc_len_q <= '0;
      sd_count_q <= '0;
      sd_cand_q <= '0;
    end else if (wr_do) begin
      case (wr_word)
        REG_IRQ_ENABLE: begin
          irq_enable_q <= IRQ_BITS'(merge_at(32'(irq_enable_q), 0, wr_data, wr_mask));
        end
        REG_CFG: begin
          cfg_list_log2_q  <= LIST_LOG_W'(merge_at(32'(cfg_list_log2_q), 0, wr_data, wr_mask));
          cfg_early_stop_q <= 1'(merge_at(32'(cfg_early_stop_q), 4, wr_data, wr_mask));
          cfg_flips_q      <= FLIPS_W'(merge_at(32'(cfg_flips_q), 8, wr_data, wr_mask));
          cfg_pm_gap_min_q <= PM_W'(merge_at(32'(cfg_pm_gap_min_q), 16, wr_data, wr_mask));
        end
        REG_PKT_TIMEOUT: begin
          pkt_timeout_q <= TIMEOUT_W'(merge_at(32'(pkt_timeout_q), 0, wr_data, wr_mask));
        end
        REG_SD_ID: begin
          sd_tag_q  <= TAG_W'(merge_at(32'(sd_tag_q), 0, wr_data, wr_mask));
          sd_rnti_q <= RNTI_W'(merge_at(32'(sd_rnti_q), 16, wr_data, wr_mask));
        end
        REG_SD_CODE: begin
          sd_k_q <= K_W'(merge_at(32'(sd_k_q), 0, wr_data, wr_mask));
          sd_crc_len_q <= CRC_LEN_W'(merge_at(32'(sd_crc_len_q), 16, wr_data, wr_mask));
          sd_count_q <= COUNT_W'(merge_at(32'(sd_count_q), 24, wr_data, wr_mask));
        end
        default: begin
          if (wr_word >= REG_SD_CAND_BASE && wr_word < REG_SD_CAND_BASE + 10'(CAND_MAX)) begin
            sd_cand_q[wr_cand].e <= E_W'(merge_at(32'(sd_cand_q[wr_cand].e), 0, wr_data, wr_mask));
            sd_cand_q[wr_cand].offset <= BUF_ADDR_W'(merge_at(
                32'(sd_cand_q[wr_cand].offset), 16, wr_data, wr_mask
            ));
          end
        end
      endcase
    end
  end

  // sticky errors and interrupts
  assign err_set[ERR_SUBMIT_FULL] = submit_full;
  assign err_set[ERR_UNMAPPED] = (wr_do && !wr_mapped) || (ar_fire && !rd_mapped);
  assign err_set[ERR_ORPHAN] = ing_csr_orphan;
  assign err_set[ERR_OVERFLOW] = ing_csr_overflow;
  assign err_set[ERR_MISSING] = ing_csr_missing;
  assign err_clr = (wr_do && wr_word == REG_ERR) ? ERR_BITS'(wr_data & wr_mask) : '0;

  assign rec_is_summary = ctrl_csr_rec[0][REC_SUMMARY_BIT];
  assign irq_set[IRQ_HIT] = rec_fire && !rec_is_summary;
  assign irq_set[IRQ_SUMMARY] = rec_fire && rec_is_summary;
  assign irq_set[IRQ_ERROR] = |(err_set & ~err_q);
  assign irq_clr = (wr_do && wr_word == REG_IRQ_STATUS) ? IRQ_BITS'(wr_data & wr_mask) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
      irq_status_q <= '0;
      drop_count_q <= '0;
    end else begin
      err_q <= (err_q & ~err_clr) | err_set;
      irq_status_q <= (irq_status_q & ~irq_clr) | irq_set;
      if (ing_csr_orphan && drop_count_q != '1) begin
        drop_count_q <= drop_count_q + 1'b1;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // job queue
  assign csr_fe_jobq_push = submit_ok;
  assign csr_fe_jobq_pop = rec_fire && rec_is_summary;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobq_count_q <= '0;
    end else if (csr_fe_jobq_push != csr_fe_jobq_pop) begin
      jobq_count_q <= csr_fe_jobq_push ? jobq_count_q + 1'b1 : jobq_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    lmt_search_t staged;
    logic [JOBQ_CNT_W-1:0] slot;
    staged.tag = sd_tag_q;
    staged.rnti = sd_rnti_q;
    staged.k = sd_k_q;
    staged.crc_len = sd_crc_len_q;
    staged.count = sd_count_q;
    staged.list_log2 = cfg_list_log2_q;
    staged.early_stop = cfg_early_stop_q;
    staged.pm_gap_min = cfg_pm_gap_min_q;
    staged.flips = cfg_flips_q;
    slot = jobq_count_q - JOBQ_CNT_W'(csr_fe_jobq_pop);

    if (csr_fe_jobq_push && slot == '0) begin
      jobq_search_q[0] <= staged;
      jobq_cand_q[0]   <= sd_cand_q;
    end else if (csr_fe_jobq_pop) begin
      jobq_search_q[0] <= jobq_search_q[1];
      jobq_cand_q[0]   <= jobq_cand_q[1];
    end
    if (csr_fe_jobq_push && slot == JOBQ_CNT_W'(1)) begin
      jobq_search_q[1] <= staged;
      jobq_cand_q[1]   <= sd_cand_q;
    end
  end

  for (genvar entry = 0; entry < JOBQ_DEPTH; entry++) begin : g_jobq_valid
    assign csr_fe_jobq_valid[entry] = (jobq_count_q > JOBQ_CNT_W'(entry));
  end
  assign csr_fe_jobq_search = jobq_search_q;
  assign csr_ctrl_head_cand = jobq_cand_q[0];
  assign csr_ing_pkt_timeout = pkt_timeout_q;

  // result queue, one word a cycle into the tail slot
  assign rec_write = ctrl_csr_rec_valid && (resq_count_q != RESQ_CNT_W'(RESQ_DEPTH));
  assign rec_fire = rec_write && (resq_word_q == REC_WORD_W'(REC_WORDS - 1));
  assign csr_ctrl_rec_ready = rec_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resq_count_q  <= '0;
      resq_wr_ptr_q <= '0;
      resq_rd_ptr_q <= '0;
      resq_word_q   <= '0;
    end else begin
      if (rec_write) begin
        resq_word_q <= resq_word_q + 1'b1;
      end
      if (rec_fire) begin
        resq_wr_ptr_q <= resq_wr_ptr_q + 1'b1;
      end
      if (res_pop) begin
        resq_rd_ptr_q <= resq_rd_ptr_q + 1'b1;
      end
      if (rec_fire != res_pop) begin
        resq_count_q <= rec_fire ? resq_count_q + 1'b1 : resq_count_q - 1'b1;
      end
    end
  end

  lmt_ram_2p #(
    .DEPTH(RESQ_DEPTH * REC_WORDS),
    .WIDTH(32),
    .IHP_MACRO(IHP_MACRO),
    .MACRO_ALWAYS(1'b1)
  ) u_resq_ram (
    .clk(clk),
    .wr_en(rec_write),
    .wr_addr({resq_wr_ptr_q, resq_word_q}),
    .wr_data(ctrl_csr_rec[resq_word_q]),
    .rd_en(ar_fire && rd_res_word),
    .rd_addr({resq_rd_ptr_q, rd_word[REC_WORD_W-1:0]}),
    .rd_data(resq_rd_data),
    .rd_a_en(1'b0),
    .rd_a_addr('0),
    .rd_a_data(unused_resq_rd_a_data)
  );

  // read channel
  assign s_axil_arready = active_q && !r_valid_q;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign rd_word = s_axil_araddr[11:2];
  assign rd_mapped = reg_mapped(rd_word);
  assign rd_res_word = (rd_word >= REG_RES_WORD_BASE) && (rd_word < REG_RES_POP) &&
      (resq_count_q != '0);

  always_comb begin
    lmt_cand_t cand;
    cand = sd_cand_q[rd_word[CAND_W-1:0]];
    rd_value = '0;
    case (rd_word)
      REG_ID: rd_value = ID_VALUE;
      REG_VERSION: rd_value = VERSION_VALUE;
      REG_CAPS: rd_value = CAPS_VALUE;
      REG_STATUS: begin
        rd_value[JOBQ_CNT_W-1:0] = jobq_count_q;
        rd_value[2] = (jobq_count_q != '0) || (resq_word_q != '0) || !core_csr_idle;
        rd_value[8+:RESQ_CNT_W] = resq_count_q;
        rd_value[16] = ing_csr_pkt_active;
      end
      REG_ERR: rd_value[ERR_BITS-1:0] = err_q;
      REG_IRQ_STATUS: rd_value[IRQ_BITS-1:0] = irq_status_q;
      REG_IRQ_ENABLE: rd_value[IRQ_BITS-1:0] = irq_enable_q;
      REG_CFG: begin
        rd_value = {
          6'b0, cfg_pm_gap_min_q, 4'b0, cfg_flips_q, 3'b0, cfg_early_stop_q, 2'b0, cfg_list_log2_q
        };
      end
      REG_PKT_TIMEOUT: rd_value[TIMEOUT_W-1:0] = pkt_timeout_q;
      REG_DROP_COUNT: rd_value[DROP_W-1:0] = drop_count_q;
      REG_SD_ID: rd_value = {sd_rnti_q, 8'b0, sd_tag_q};
      REG_SD_CODE: rd_value = {1'b0, sd_count_q, 3'b0, sd_crc_len_q, 6'b0, sd_k_q};
      default: begin
        if (rd_word >= REG_SD_CAND_BASE && rd_word < REG_SD_CAND_BASE + 10'(CAND_MAX)) begin
          rd_value = {3'b0, cand.offset, 2'b0, cand.e};
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_resp_q <= RESP_OKAY;
      r_res_sel_q <= 1'b0;
    end else if (ar_fire) begin
      r_valid_q <= 1'b1;
      r_resp_q <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
      r_res_sel_q <= rd_res_word;
    end else if (s_axil_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      r_data_q <= rd_value;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rresp  = r_resp_q;
  assign s_axil_rdata  = r_res_sel_q ? resq_rd_data : r_data_q;

  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot, aw_addr_q[1:0], s_axil_awaddr[1:0],
                         s_axil_araddr[1:0]};

endmodule
