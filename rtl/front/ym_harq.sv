// HARQ read-combine-write

module ym_harq
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter bit HARQ_COMPAND = 1'b1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,
  output logic o_axi_idle,

  // Transport blocks in descriptor order
  input  logic i_tb_harq_valid,
  output logic o_tb_harq_ready,
  /* verilator lint_off UNUSEDSIGNAL */ // only the HARQ fields of the record are used
  input  ym_tb_ctx_t i_tb_harq,
  /* verilator lint_on UNUSEDSIGNAL */

  // Drain of the soft buffer
  input  logic i_drain_blk_valid,
  output logic o_drain_blk_ready,
  input  ym_blk_t i_drain_blk,
  input  logic i_drain_word_valid,
  output logic o_drain_word_ready,
  input  ym_word_t i_drain_word,

  // Combined blocks toward the channel buffer
  output logic o_ch_blk_valid,
  input  logic i_ch_blk_ready,
  output ym_blk_t o_ch_blk,
  output logic o_ch_word_valid,
  input  logic i_ch_word_ready,
  output ym_word_t o_ch_word,

  // Transport-block outcome
  output logic o_harq_done_valid,
  input  logic i_harq_done_ready,
  output ym_tb_done_t o_harq_done,

  // HARQ master
  output logic o_m_axi_harq_awvalid,
  input  logic i_m_axi_harq_awready,
  output logic [AXI_ID_W-1:0] o_m_axi_harq_awid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_harq_awaddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_harq_awlen,
  output logic [2:0] o_m_axi_harq_awsize,
  output logic [1:0] o_m_axi_harq_awburst,
  output logic [3:0] o_m_axi_harq_awcache,
  output logic [2:0] o_m_axi_harq_awprot,
  output logic o_m_axi_harq_wvalid,
  input  logic i_m_axi_harq_wready,
  output logic [AXI_DATA_W-1:0] o_m_axi_harq_wdata,
  output logic [AXI_STRB_W-1:0] o_m_axi_harq_wstrb,
  output logic o_m_axi_harq_wlast,
  input  logic i_m_axi_harq_bvalid,
  output logic o_m_axi_harq_bready,
  /* verilator lint_off UNUSEDSIGNAL */ // one ID, so responses return in order
  input  logic [AXI_ID_W-1:0] i_m_axi_harq_bid,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [1:0] i_m_axi_harq_bresp,
  output logic o_m_axi_harq_arvalid,
  input  logic i_m_axi_harq_arready,
  output logic [AXI_ID_W-1:0] o_m_axi_harq_arid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_harq_araddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_harq_arlen,
  output logic [2:0] o_m_axi_harq_arsize,
  output logic [1:0] o_m_axi_harq_arburst,
  output logic [3:0] o_m_axi_harq_arcache,
  output logic [2:0] o_m_axi_harq_arprot,
  input  logic i_m_axi_harq_rvalid,
  output logic o_m_axi_harq_rready,
  /* verilator lint_off UNUSEDSIGNAL */ // one ID, so read data return in order
  input  logic [AXI_ID_W-1:0] i_m_axi_harq_rid,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [AXI_DATA_W-1:0] i_m_axi_harq_rdata,
  input  logic [1:0] i_m_axi_harq_rresp,
  input  logic i_m_axi_harq_rlast
);

  localparam int unsigned BADDR_W = AXI_ADDR_W - 6;
  localparam int unsigned MAX_OUT = 8;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);
  localparam int unsigned MAP_RAM_DEPTH = 128;
  localparam int unsigned MAP_AW = $clog2(MAP_RAM_DEPTH);
  localparam int unsigned HDR_BEATS = HARQ_HDR_BYTES / AXI_STRB_W;
  localparam int unsigned PEND_W = 16;

  localparam logic [1:0] STEP_NONE = 2'd0;
  localparam logic [1:0] STEP_OUT = 2'd1;
  localparam logic [1:0] STEP_OK = 2'd2;
  localparam logic [1:0] STEP_ERR = 2'd3;

  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_UPD = 2'd1;
  localparam logic [1:0] KIND_FINAL = 2'd2;

  logic clr;
  assign clr = i_srst_clear;

  // Transport-block slots, used in turn
  logic [1:0] valid_r;
  logic [1:0] desc_err_r;
  logic [1:0] harq_en_r;
  logic [1:0] compand_r;
  logic [1:0] bg2_r;
  logic [1:0] ndi_r;
  logic [1:0] flush_req_r;
  logic [CB_IDX_W-1:0] num_cb_r [2];
  logic [ZC_W-1:0] zc_r [2];
  logic [TBS_W-1:0] tbs_r [2];
  logic [TAG_W-1:0] tag_r [2];
  logic [BADDR_W-1:0] hbase_r [2];
  logic [BADDR_W-17:0] hbase_inc_r [2];
  logic [1:0] settled_r;
  logic [WSEL_W:0] col_words_r [2];
  logic [2:0] col_beats_r [2];
  logic [8:0] blk_beats_r [2];
  logic [5:0] hdr_beats_r [2];
  logic [5:0] map_beats_r [2];

  // Progress of each slot
  logic [5:0] hdr_issued_r [2];
  logic [5:0] hdr_rcv_r [2];
  logic [1:0] hdr_done_r;
  logic [1:0] hdr_err_r;
  logic [1:0] flush_r;
  logic [1:0] hdr_state_r [2];
  logic [7:0] hdr_flags_r [2];
  logic [CB_IDX_W-1:0] hdr_c_r [2];
  logic [15:0] hdr_zc_r [2];
  logic [TBS_W-1:0] hdr_a_r [2];
  logic [1:0] rd_err_r;
  logic [1:0] upd_r [2];
  logic [5:0] fin_issued_r [2];
  logic [OUT_W-1:0] fin_out_r [2];
  logic [1:0] fin_err_r;
  logic [1:0] commit_r [2];
  logic [1:0] wr_err_r;
  logic [PEND_W-1:0] pend_r [2];
  logic [1:0] cmb_done_r;
  logic [1:0] rd_passed_r;
  logic [1:0] cmb_passed_r;
  logic [OUT_W-1:0] slot_wr_out_r [2];

  logic alloc_ptr_r;
  logic hdr_ptr_r;
  logic rd_ptr_r;
  logic cmb_ptr_r;
  logic done_ptr_r;
  logic rd_busy_r;
  logic cmb_busy_r;

  // Accept a transport block into the next slot
  logic tb_take;
  logic [WSEL_W:0] tb_col_words;
  logic [2:0] tb_col_beats;
  logic [6:0] tb_cols;
  logic tb_compand;

  assign o_tb_harq_ready = !valid_r[alloc_ptr_r] && i_rst_n;
  assign tb_take = i_tb_harq_valid && o_tb_harq_ready;
  assign tb_compand = HARQ_COMPAND && i_tb_harq.job.compand;
  assign tb_col_words = words_per_col(i_tb_harq.zc);
  assign tb_col_beats = tb_compand ? 3'((({3'b0, i_tb_harq.zc} << 2) + {3'b0, i_tb_harq.zc}
                                        + 12'd511) >> 9)
                                   : 3'(tb_col_words);
  assign tb_cols = i_tb_harq.job.bg2 ? 7'(BG2_COLS - 2) : 7'(BG1_COLS - 2);

  // Free slots, and the slot whose harq_done is due
  logic done_take;
  logic [1:0] slot_free;

  assign slot_free = done_take ? (2'b01 << done_ptr_r) : 2'b00;

  // Header read stage, held by the busy rule
  logic h;
  logic other;
  logic busy;
  logic hdr_skip;
  logic hdr_req_nxt;
  logic [BADDR_W-1:0] hdr_rd_beat_nxt;
  logic hdr_req_r;
  logic hdr_slot_r;
  logic [BADDR_W-1:0] hdr_rd_beat_r;
  logic [4:0] hdr_rd_len_r;
  logic ar_hdr_grant;

  assign h = hdr_ptr_r;
  assign other = !hdr_ptr_r;
  assign busy = valid_r[other] && (done_ptr_r == other) && harq_en_r[other]
                && !desc_err_r[other] && (hbase_r[other] == hbase_r[h]);
  assign hdr_skip = valid_r[h] && !hdr_done_r[h] && (desc_err_r[h] || !harq_en_r[h]);
  assign hdr_req_nxt = valid_r[h] && settled_r[h] && !hdr_done_r[h] && harq_en_r[h]
                       && !desc_err_r[h] && !busy && (hdr_issued_r[h] != hdr_beats_r[h]);
  assign hdr_rd_beat_nxt = beat_at(hbase_r[h], hbase_inc_r[h], 16'(hdr_issued_r[h]));

  // Beat address at a 16-bit offset from a buffer; the upper part comes
  // precomputed, so no wide carry chain is in the path
  function automatic logic [BADDR_W-1:0] beat_at(input logic [BADDR_W-1:0] base,
                                                 input logic [BADDR_W-17:0] base_inc,
                                                 input logic [15:0] offset);
    logic [16:0] low;
    low = {1'b0, base[15:0]} + {1'b0, offset};
    return {low[16] ? base_inc : base[BADDR_W-1:16], low[15:0]};
  endfunction

  // Split a run of beats at 16-beat address boundaries
  function automatic logic [4:0] burst_len(input logic [5:0] left, input logic [3:0] position);
    logic [4:0] to_boundary;
    to_boundary = 5'd16 - {1'b0, position};
    return (left < 6'(to_boundary)) ? 5'(left) : to_boundary;
  endfunction

  // Register the header read request; a grant drops it for one cycle so that
  // the next one sees the updated count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      hdr_req_r <= 1'b0;
    end else begin
      hdr_req_r <= hdr_req_nxt && !ar_hdr_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    hdr_slot_r <= h;
    hdr_rd_beat_r <= hdr_rd_beat_nxt;
    hdr_rd_len_r <= burst_len(hdr_beats_r[h] - hdr_issued_r[h], hdr_rd_beat_nxt[3:0]);
  end

  // AR arbitration: header reads ahead of data reads
  logic ar_valid_r;
  logic [BADDR_W-1:0] ar_beat_r;
  logic [4:0] ar_len_r;
  logic [OUT_W-1:0] rd_out_r;
  logic ar_free;
  logic ar_grant_ok;
  logic ar_data_req;
  logic [15:0] ar_data_off;
  logic [4:0] ar_data_len;
  logic ar_data_grant;
  logic rk_ready;
  logic r_take;
  logic r_last_take;

  assign ar_free = !ar_valid_r || i_m_axi_harq_arready;
  assign ar_grant_ok = ar_free && !i_srst_quiesce && (rd_out_r < OUT_W'(MAX_OUT)) && rk_ready;
  assign ar_hdr_grant = ar_grant_ok && hdr_req_r;
  assign ar_data_grant = ar_grant_ok && !hdr_req_r && ar_data_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      ar_valid_r <= 1'b0;
    end else if (ar_hdr_grant || ar_data_grant) begin
      ar_valid_r <= 1'b1;
    end else if (i_m_axi_harq_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_hdr_grant) begin
      ar_beat_r <= hdr_rd_beat_r;
      ar_len_r <= hdr_rd_len_r;
    end else if (ar_data_grant) begin
      ar_beat_r <= beat_at(hbase_r[rd_ptr_r], hbase_inc_r[rd_ptr_r], ar_data_off);
      ar_len_r <= ar_data_len;
    end
  end

  assign o_m_axi_harq_arvalid = ar_valid_r;
  assign o_m_axi_harq_arid = '0;
  assign o_m_axi_harq_araddr = {ar_beat_r, 6'b0};
  assign o_m_axi_harq_arlen = AXI_LEN_W'(ar_len_r - 1'b1);
  assign o_m_axi_harq_arsize = AXI_SIZE_64B;
  assign o_m_axi_harq_arburst = AXI_BURST_INCR;
  assign o_m_axi_harq_arcache = 4'b0011;
  assign o_m_axi_harq_arprot = '0;

  // Route read data by the order of the read addresses
  logic rk_valid;
  logic [1:0] rk_out;
  logic rk_header;
  logic rk_slot;
  logic [$clog2(MAX_OUT+1)-1:0] rk_count;
  logic ready_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_en_r <= 1'b0;
    else ready_en_r <= 1'b1;
  end

  ym_fifo #(
    .WIDTH(2),
    .DEPTH(MAX_OUT)
  ) u_read_kind (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(ar_hdr_grant || ar_data_grant),
    .o_ready(rk_ready),
    .i_data({ar_hdr_grant, ar_hdr_grant ? hdr_slot_r : rd_ptr_r}),
    .o_valid(rk_valid),
    .i_ready(r_last_take),
    .o_data(rk_out),
    .o_count(rk_count)
  );

  assign {rk_header, rk_slot} = rk_out;
  assign o_m_axi_harq_rready = ready_en_r;
  assign r_take = i_m_axi_harq_rvalid && ready_en_r;
  assign r_last_take = r_take && i_m_axi_harq_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      rd_out_r <= '0;
    end else begin
      rd_out_r <= rd_out_r + OUT_W'(ar_hdr_grant || ar_data_grant) - OUT_W'(r_last_take);
    end
  end

  // Header beats: beat 0 holds the fields, the others four stored maps each
  logic hdr_beat;
  logic hdr_beat_err;
  logic [5:0] hdr_index;
  logic hdr_last_beat;
  logic sm_we;
  logic [MAP_AW-1:0] sm_waddr;
  logic [4*CB_COLS-1:0] sm_wdata;

  assign hdr_beat = r_take && rk_header;
  assign hdr_beat_err = (i_m_axi_harq_rresp != AXI_RESP_OKAY);
  assign hdr_index = hdr_rcv_r[rk_slot];
  assign hdr_last_beat = (hdr_index == hdr_beats_r[rk_slot] - 1'b1);
  assign sm_we = hdr_beat && (hdr_index != '0);
  assign sm_waddr = MAP_AW'({rk_slot, hdr_index - 1'b1});

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      sm_wdata[j*CB_COLS+:CB_COLS] = i_m_axi_harq_rdata[j*128+:CB_COLS];
    end
  end

  // Flush unless a valid header matches the job on every stored parameter
  logic hdr_flush;
  assign hdr_flush = hdr_err_r[rk_slot] || hdr_beat_err
                     || (hdr_state_r[rk_slot] != HARQ_VALID)
                     || (hdr_flags_r[rk_slot][2] != ndi_r[rk_slot])
                     || (hdr_flags_r[rk_slot][3] != bg2_r[rk_slot])
                     || (hdr_flags_r[rk_slot][4] != compand_r[rk_slot])
                     || (hdr_flags_r[rk_slot][7:5] != 3'b000)
                     || (hdr_c_r[rk_slot] != num_cb_r[rk_slot])
                     || (hdr_zc_r[rk_slot] != 16'(zc_r[rk_slot]))
                     || (hdr_a_r[rk_slot] != tbs_r[rk_slot])
                     || flush_req_r[rk_slot];

  // Read engine for stored columns
  logic rd_start;
  logic rd_done;
  logic sm_re;
  logic [MAP_AW-1:0] sm_raddr;
  logic [4*CB_COLS-1:0] sm_rdata;
  logic map_valid;
  logic map_ready;
  logic [CB_COLS-1:0] map;
  logic rd_r_err;
  logic st_valid;
  logic st_ready;
  logic [AXI_DATA_W-1:0] st_beat;

  logic rd_eligible;
  logic rd_skip;

  assign rd_eligible = valid_r[rd_ptr_r] && hdr_done_r[rd_ptr_r] && !rd_passed_r[rd_ptr_r]
                       && !rd_busy_r;
  assign rd_start = rd_eligible && harq_en_r[rd_ptr_r] && !desc_err_r[rd_ptr_r];
  assign rd_skip = rd_eligible && !(harq_en_r[rd_ptr_r] && !desc_err_r[rd_ptr_r]);

  ym_harq_rd #(
    .RDB_DEPTH(128),
    .REC_DEPTH(16),
    .MAP_RAM_DEPTH(MAP_RAM_DEPTH)
  ) u_rd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_start(rd_start),
    .i_slot(rd_ptr_r),
    .i_flush(flush_r[rd_ptr_r]),
    .i_base_lo(hbase_r[rd_ptr_r][3:0]),
    .i_first_off(16'(HDR_BEATS)),
    .i_num_cb(num_cb_r[rd_ptr_r]),
    .i_col_beats(col_beats_r[rd_ptr_r]),
    .i_blk_beats(blk_beats_r[rd_ptr_r]),
    .o_done(rd_done),
    .o_map_re(sm_re),
    .o_map_raddr(sm_raddr),
    .i_map_rdata(sm_rdata),
    .o_map_valid(map_valid),
    .i_map_ready(map_ready),
    .o_map(map),
    .o_ar_req(ar_data_req),
    .i_ar_grant(ar_data_grant),
    .o_ar_off(ar_data_off),
    .o_ar_len(ar_data_len),
    .i_r_valid(r_take && !rk_header),
    .i_r_data(i_m_axi_harq_rdata),
    .i_r_resp(i_m_axi_harq_rresp),
    .i_r_last(i_m_axi_harq_rlast),
    .o_r_err(rd_r_err),
    .o_beat_valid(st_valid),
    .i_beat_ready(st_ready),
    .o_beat(st_beat)
  );

  // Stored maps as read, two slots of 64 RAM words
  ym_ram_1r1w #(
    .WIDTH(4 * CB_COLS),
    .DEPTH(MAP_RAM_DEPTH)
  ) u_stored_map (
    .i_clk(i_clk),
    .i_we(sm_we),
    .i_waddr(sm_waddr),
    .i_wdata(sm_wdata),
    .i_re(sm_re),
    .i_raddr(sm_raddr),
    .o_rdata(sm_rdata)
  );

  // Combine
  logic cmb_start;
  logic cmb_done;
  logic cmb_skip;
  logic wr_valid;
  logic wr_ready;
  logic [WORD_W-1:0] wr_data;
  logic [15:0] wr_blk_off;
  logic [3:0] wr_base_lo;
  logic [9:0] wr_col_off;
  logic wr_col_last;
  logic wr_run_end;
  logic wr_compand;
  logic [2:0] wr_col_beats;
  logic wr_slot;
  logic wr_marker;
  logic nm_we;
  logic [MAP_AW-1:0] nm_waddr;
  logic [4*CB_COLS-1:0] nm_wdata;

  logic cmb_eligible;

  assign cmb_eligible = valid_r[cmb_ptr_r] && hdr_done_r[cmb_ptr_r] && !cmb_passed_r[cmb_ptr_r]
                        && !cmb_busy_r;
  assign cmb_skip = cmb_eligible && desc_err_r[cmb_ptr_r];
  assign cmb_start = cmb_eligible && !desc_err_r[cmb_ptr_r];

  ym_harq_comb #(
    .MAP_RAM_DEPTH(MAP_RAM_DEPTH)
  ) u_comb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_start(cmb_start),
    .i_slot(cmb_ptr_r),
    .i_harq_en(harq_en_r[cmb_ptr_r]),
    .i_compand(compand_r[cmb_ptr_r]),
    .i_bg2(bg2_r[cmb_ptr_r]),
    .i_num_cb(num_cb_r[cmb_ptr_r]),
    .i_col_words(col_words_r[cmb_ptr_r]),
    .i_col_beats(col_beats_r[cmb_ptr_r]),
    .i_blk_beats(blk_beats_r[cmb_ptr_r]),
    .i_base_lo(hbase_r[cmb_ptr_r][3:0]),
    .i_first_off(16'(HDR_BEATS)),
    .o_done(cmb_done),
    .i_drain_blk_valid(i_drain_blk_valid),
    .o_drain_blk_ready(o_drain_blk_ready),
    .i_drain_blk(i_drain_blk),
    .i_drain_word_valid(i_drain_word_valid),
    .o_drain_word_ready(o_drain_word_ready),
    .i_drain_word(i_drain_word),
    .i_map_valid(map_valid),
    .o_map_ready(map_ready),
    .i_map(map),
    .i_beat_valid(st_valid),
    .o_beat_ready(st_ready),
    .i_beat(st_beat),
    .o_ch_blk_valid(o_ch_blk_valid),
    .i_ch_blk_ready(i_ch_blk_ready),
    .o_ch_blk(o_ch_blk),
    .o_ch_word_valid(o_ch_word_valid),
    .i_ch_word_ready(i_ch_word_ready),
    .o_ch_word(o_ch_word),
    .o_wr_valid(wr_valid),
    .i_wr_ready(wr_ready),
    .o_wr_data(wr_data),
    .o_wr_blk_off(wr_blk_off),
    .o_wr_base_lo(wr_base_lo),
    .o_wr_col_off(wr_col_off),
    .o_wr_col_last(wr_col_last),
    .o_wr_run_end(wr_run_end),
    .o_wr_compand(wr_compand),
    .o_wr_col_beats(wr_col_beats),
    .o_wr_slot(wr_slot),
    .o_wr_marker(wr_marker),
    .o_nm_we(nm_we),
    .o_nm_waddr(nm_waddr),
    .o_nm_wdata(nm_wdata)
  );

  // Pack written columns into beats
  logic pk_valid;
  logic pk_ready;
  logic [AXI_DATA_W-1:0] pk_data;
  logic [15:0] pk_beat_off;
  logic [3:0] pk_beat_lo;
  logic pk_run_end;
  logic pk_slot;
  logic pk_marker;

  ym_harq_pack u_pack (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(wr_valid),
    .o_ready(wr_ready),
    .i_data(wr_data),
    .i_blk_off(wr_blk_off),
    .i_base_lo(wr_base_lo),
    .i_col_off(wr_col_off),
    .i_col_last(wr_col_last),
    .i_run_end(wr_run_end),
    .i_compand(wr_compand),
    .i_col_beats(wr_col_beats),
    .i_slot(wr_slot),
    .i_marker(wr_marker),
    .o_valid(pk_valid),
    .i_ready(pk_ready),
    .o_data(pk_data),
    .o_beat_off(pk_beat_off),
    .o_beat_lo(pk_beat_lo),
    .o_run_end(pk_run_end),
    .o_slot(pk_slot),
    .o_marker(pk_marker)
  );

  // Write buffer and write data
  logic burst_closed;
  logic burst_slot;
  logic tb_end;
  logic tb_end_slot;
  logic awd_req;
  logic [15:0] awd_off;
  logic [4:0] awd_len;
  logic awd_slot;
  logic awd_take;
  logic wq_push;
  logic wq_header;
  logic wq_drop;
  logic wq_final;
  logic wq_slot;
  logic [5:0] wq_first;
  logic [4:0] wq_len;
  logic wq_ready;
  logic nm_re;
  logic [MAP_AW-1:0] nm_raddr;
  logic [4*CB_COLS-1:0] nm_rdata;
  logic [AXI_DATA_W-1:0] hdr_beat0 [2];

  ym_harq_wr #(
    .WB_DEPTH(64),
    .AWQ_DEPTH(8),
    .WQ_DEPTH(16),
    .MAP_RAM_DEPTH(MAP_RAM_DEPTH)
  ) u_wr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_beat_valid(pk_valid),
    .o_beat_ready(pk_ready),
    .i_beat_data(pk_data),
    .i_beat_off(pk_beat_off),
    .i_beat_lo(pk_beat_lo),
    .i_beat_run_end(pk_run_end),
    .i_beat_slot(pk_slot),
    .i_beat_marker(pk_marker),
    .o_burst_closed(burst_closed),
    .o_burst_slot(burst_slot),
    .o_tb_end(tb_end),
    .o_tb_end_slot(tb_end_slot),
    .o_aw_req(awd_req),
    .o_aw_off(awd_off),
    .o_aw_len(awd_len),
    .o_aw_slot(awd_slot),
    .i_aw_take(awd_take),
    .i_wq_push(wq_push),
    .i_wq_header(wq_header),
    .i_wq_drop(wq_drop),
    .i_wq_final(wq_final),
    .i_wq_slot(wq_slot),
    .i_wq_first(wq_first),
    .i_wq_len(wq_len),
    .o_wq_ready(wq_ready),
    .i_hdr_beat0(hdr_beat0),
    .o_nm_re(nm_re),
    .o_nm_raddr(nm_raddr),
    .i_nm_rdata(nm_rdata),
    .o_w_valid(o_m_axi_harq_wvalid),
    .i_w_ready(i_m_axi_harq_wready),
    .o_w_data(o_m_axi_harq_wdata),
    .o_w_last(o_m_axi_harq_wlast)
  );

  assign o_m_axi_harq_wstrb = '1;

  // New maps, written back with the VALID header
  ym_ram_1r1w #(
    .WIDTH(4 * CB_COLS),
    .DEPTH(MAP_RAM_DEPTH)
  ) u_new_map (
    .i_clk(i_clk),
    .i_we(nm_we),
    .i_waddr(nm_waddr),
    .i_wdata(nm_wdata),
    .i_re(nm_re),
    .i_raddr(nm_raddr),
    .o_rdata(nm_rdata)
  );

  // Header beat 0 of each slot from the job's own fields
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      hdr_beat0[s] = '0;
      hdr_beat0[s][7:0] = {3'b000, compand_r[s], bg2_r[s], ndi_r[s], 2'b00};
      hdr_beat0[s][15:8] = 8'(num_cb_r[s]);
      hdr_beat0[s][31:16] = 16'(zc_r[s]);
      hdr_beat0[s][55:32] = tbs_r[s];
    end
  end

  // Header writes: maps and VALID of the oldest slot first, then UPDATING in
  // age order. The maps go out once every data write of the slot had an OKAY
  // response, and beat 0 as VALID once every map burst had one, so a failed
  // map burst never leaves a VALID beat 0 over old maps.
  logic d;
  logic wb_ok;
  logic map_req;
  logic commit_req;
  logic upd_req_d;
  logic upd_req_o;
  logic aw_hdr_grant;
  logic hw_req_nxt;
  logic hw_slot_nxt;
  logic [5:0] hw_first_nxt;
  logic [BADDR_W-1:0] hw_beat_nxt;
  logic hw_req_r;
  logic hw_slot_r;
  logic hw_map_r;
  logic hw_commit_r;
  logic [5:0] hw_first_r;
  logic [BADDR_W-1:0] hw_beat_r;
  logic [4:0] hw_len_r;

  assign d = done_ptr_r;
  assign wb_ok = valid_r[d] && harq_en_r[d] && !desc_err_r[d] && cmb_done_r[d]
                 && (pend_r[d] == '0) && (upd_r[d] == STEP_OK) && !wr_err_r[d];
  assign map_req = wb_ok && (fin_issued_r[d] != map_beats_r[d]);
  assign commit_req = wb_ok && (fin_issued_r[d] == map_beats_r[d]) && (fin_out_r[d] == '0)
                      && !fin_err_r[d] && (commit_r[d] == STEP_NONE);
  assign upd_req_d = valid_r[d] && harq_en_r[d] && !desc_err_r[d] && hdr_done_r[d]
                     && (upd_r[d] == STEP_NONE);
  assign upd_req_o = valid_r[!d] && harq_en_r[!d] && !desc_err_r[!d] && hdr_done_r[!d]
                     && (upd_r[!d] == STEP_NONE);
  assign hw_req_nxt = map_req || commit_req || upd_req_d || upd_req_o;
  assign hw_slot_nxt = (map_req || commit_req || upd_req_d) ? d : !d;
  assign hw_first_nxt = map_req ? fin_issued_r[d] + 1'b1 : 6'd0;
  assign hw_beat_nxt = beat_at(hbase_r[hw_slot_nxt], hbase_inc_r[hw_slot_nxt], 16'(hw_first_nxt));

  // Register the header write request; a grant drops it for one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      hw_req_r <= 1'b0;
    end else begin
      hw_req_r <= hw_req_nxt && !aw_hdr_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    hw_slot_r <= hw_slot_nxt;
    hw_map_r <= map_req;
    hw_commit_r <= commit_req;
    hw_first_r <= hw_first_nxt;
    hw_beat_r <= hw_beat_nxt;
    hw_len_r <= map_req ? burst_len(map_beats_r[d] - fin_issued_r[d], hw_beat_nxt[3:0]) : 5'd1;
  end

  // AW arbitration; a burst of a slot whose UPDATING write failed is dropped
  logic aw_valid_r;
  logic [BADDR_W-1:0] aw_beat_r;
  logic [4:0] aw_len_r;
  logic [OUT_W-1:0] wr_out_r;
  logic aw_free;
  logic aw_grant_ok;
  logic aw_data_grant;
  logic aw_drop;
  logic bk_ready;

  assign aw_free = !aw_valid_r || i_m_axi_harq_awready;
  assign aw_grant_ok = aw_free && !i_srst_quiesce && (wr_out_r < OUT_W'(MAX_OUT)) && wq_ready
                       && bk_ready;
  assign aw_hdr_grant = aw_grant_ok && hw_req_r;
  assign aw_data_grant = aw_grant_ok && !hw_req_r && awd_req && (upd_r[awd_slot] == STEP_OK);
  assign aw_drop = !aw_hdr_grant && awd_req && (upd_r[awd_slot] == STEP_ERR) && wq_ready;
  assign awd_take = aw_data_grant || aw_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      aw_valid_r <= 1'b0;
    end else if (aw_hdr_grant || aw_data_grant) begin
      aw_valid_r <= 1'b1;
    end else if (i_m_axi_harq_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hdr_grant) begin
      aw_beat_r <= hw_beat_r;
      aw_len_r <= hw_len_r;
    end else if (aw_data_grant) begin
      aw_beat_r <= beat_at(hbase_r[awd_slot], hbase_inc_r[awd_slot], awd_off);
      aw_len_r <= awd_len;
    end
  end

  assign o_m_axi_harq_awvalid = aw_valid_r;
  assign o_m_axi_harq_awid = '0;
  assign o_m_axi_harq_awaddr = {aw_beat_r, 6'b0};
  assign o_m_axi_harq_awlen = AXI_LEN_W'(aw_len_r - 1'b1);
  assign o_m_axi_harq_awsize = AXI_SIZE_64B;
  assign o_m_axi_harq_awburst = AXI_BURST_INCR;
  assign o_m_axi_harq_awcache = 4'b0011;
  assign o_m_axi_harq_awprot = '0;

  assign wq_push = aw_hdr_grant || aw_data_grant || aw_drop;
  assign wq_header = aw_hdr_grant;
  assign wq_drop = aw_drop;
  assign wq_final = hw_commit_r;
  assign wq_slot = aw_hdr_grant ? hw_slot_r : awd_slot;
  assign wq_first = hw_first_r;
  assign wq_len = aw_hdr_grant ? hw_len_r : awd_len;

  // Write responses come back in address order
  logic bk_valid;
  logic [2:0] bk_out;
  logic [1:0] bk_kind;
  logic bk_slot;
  logic [$clog2(MAX_OUT+1)-1:0] bk_count;
  logic b_take;
  logic b_err;

  ym_fifo #(
    .WIDTH(3),
    .DEPTH(MAX_OUT)
  ) u_resp_kind (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(aw_hdr_grant || aw_data_grant),
    .o_ready(bk_ready),
    .i_data({aw_hdr_grant ? ((hw_map_r || hw_commit_r) ? KIND_FINAL : KIND_UPD) : KIND_DATA,
             aw_hdr_grant ? hw_slot_r : awd_slot}),
    .o_valid(bk_valid),
    .i_ready(b_take),
    .o_data(bk_out),
    .o_count(bk_count)
  );

  assign {bk_kind, bk_slot} = bk_out;
  assign o_m_axi_harq_bready = ready_en_r;
  assign b_take = i_m_axi_harq_bvalid && ready_en_r;
  assign b_err = (i_m_axi_harq_bresp != AXI_RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      wr_out_r <= '0;
    end else begin
      wr_out_r <= wr_out_r + OUT_W'(aw_hdr_grant || aw_data_grant) - OUT_W'(b_take);
    end
  end

  // Transport-block outcome, in order
  logic done_valid_r;
  ym_tb_done_t done_r;
  logic stages_passed;
  logic done_ready;
  logic done_err;

  // Report a slot only after the read and combine stages have moved past it,
  // a skipped slot included. A stage that marks a slot in the cycle the slot is
  // released would otherwise leave the mark to the next transport block.
  assign stages_passed = hdr_done_r[d] && rd_passed_r[d] && cmb_passed_r[d] && cmb_done_r[d];
  assign done_ready = valid_r[d] && !done_valid_r && stages_passed && (
      desc_err_r[d]
      || !harq_en_r[d]
      || ((pend_r[d] == '0)
          && ((upd_r[d] == STEP_ERR)
              || ((upd_r[d] == STEP_OK) && wr_err_r[d])
              || ((upd_r[d] == STEP_OK) && (fin_issued_r[d] == map_beats_r[d])
                  && (fin_out_r[d] == '0) && (fin_err_r[d] || (commit_r[d] == STEP_OK))))));
  assign done_err = harq_en_r[d] && !desc_err_r[d]
                    && (hdr_err_r[d] || rd_err_r[d] || (upd_r[d] == STEP_ERR) || wr_err_r[d]
                        || fin_err_r[d]);
  assign done_take = done_valid_r && i_harq_done_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      done_valid_r <= 1'b0;
    end else if (done_ready) begin
      done_valid_r <= 1'b1;
    end else if (i_harq_done_ready) begin
      done_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_ready) begin
      done_r.tag <= tag_r[d];
      done_r.err <= done_err;
      done_r.tb_crc_ok <= 1'b0;
    end
  end

  assign o_harq_done_valid = done_valid_r;
  assign o_harq_done = done_r;

  // Stage pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      alloc_ptr_r <= 1'b0;
      hdr_ptr_r <= 1'b0;
      rd_ptr_r <= 1'b0;
      cmb_ptr_r <= 1'b0;
      done_ptr_r <= 1'b0;
      rd_busy_r <= 1'b0;
      cmb_busy_r <= 1'b0;
    end else begin
      if (tb_take) alloc_ptr_r <= !alloc_ptr_r;
      if (hdr_skip || (hdr_beat && hdr_last_beat && (rk_slot == h))) hdr_ptr_r <= !hdr_ptr_r;
      if (rd_start) rd_busy_r <= 1'b1;
      if (rd_done) begin
        rd_busy_r <= 1'b0;
        rd_ptr_r <= !rd_ptr_r;
      end else if (rd_skip) begin
        rd_ptr_r <= !rd_ptr_r;
      end
      if (cmb_start) cmb_busy_r <= 1'b1;
      if (cmb_done) begin
        cmb_busy_r <= 1'b0;
        cmb_ptr_r <= !cmb_ptr_r;
      end else if (cmb_skip) begin
        cmb_ptr_r <= !cmb_ptr_r;
      end
      if (done_take) done_ptr_r <= !done_ptr_r;
    end
  end

  // Per-slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      valid_r <= '0;
      hdr_done_r <= '0;
      hdr_err_r <= '0;
      flush_r <= '0;
      rd_err_r <= '0;
      fin_err_r <= '0;
      wr_err_r <= '0;
      cmb_done_r <= '0;
      rd_passed_r <= '0;
      cmb_passed_r <= '0;
      for (int s = 0; s < 2; s++) begin
        hdr_issued_r[s] <= '0;
        hdr_rcv_r[s] <= '0;
        upd_r[s] <= STEP_NONE;
        commit_r[s] <= STEP_NONE;
        fin_issued_r[s] <= '0;
        fin_out_r[s] <= '0;
        pend_r[s] <= '0;
        slot_wr_out_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < 2; s++) begin
        // Release
        if (slot_free[s]) begin
          valid_r[s] <= 1'b0;
          hdr_done_r[s] <= 1'b0;
          hdr_err_r[s] <= 1'b0;
          flush_r[s] <= 1'b0;
          rd_err_r[s] <= 1'b0;
          fin_err_r[s] <= 1'b0;
          wr_err_r[s] <= 1'b0;
          cmb_done_r[s] <= 1'b0;
          rd_passed_r[s] <= 1'b0;
          cmb_passed_r[s] <= 1'b0;
          hdr_issued_r[s] <= '0;
          hdr_rcv_r[s] <= '0;
          upd_r[s] <= STEP_NONE;
          commit_r[s] <= STEP_NONE;
          fin_issued_r[s] <= '0;
        end

        // Allocate
        if (tb_take && (alloc_ptr_r == 1'(s))) valid_r[s] <= 1'b1;

        // Header read
        if (valid_r[s] && !hdr_done_r[s] && (h == 1'(s)) && hdr_skip) hdr_done_r[s] <= 1'b1;
        if (ar_hdr_grant && (hdr_slot_r == 1'(s))) begin
          hdr_issued_r[s] <= hdr_issued_r[s] + 6'(hdr_rd_len_r);
        end
        if (hdr_beat && (rk_slot == 1'(s))) begin
          hdr_rcv_r[s] <= hdr_rcv_r[s] + 1'b1;
          if (hdr_beat_err) hdr_err_r[s] <= 1'b1;
          if (hdr_last_beat) begin
            hdr_done_r[s] <= 1'b1;
            flush_r[s] <= hdr_flush;
          end
        end

        // Errors of stored-data reads
        if (rd_r_err && (rk_slot == 1'(s))) rd_err_r[s] <= 1'b1;

        // Header writes; a final response with the VALID write out is its own,
        // because that write waits for every map response
        if (aw_hdr_grant && (hw_slot_r == 1'(s))) begin
          if (hw_map_r) fin_issued_r[s] <= fin_issued_r[s] + 6'(hw_len_r);
          else if (hw_commit_r) commit_r[s] <= STEP_OUT;
          else upd_r[s] <= STEP_OUT;
        end
        if (b_take && (bk_slot == 1'(s))) begin
          if (bk_kind == KIND_UPD) upd_r[s] <= b_err ? STEP_ERR : STEP_OK;
          if (bk_kind == KIND_FINAL && b_err) fin_err_r[s] <= 1'b1;
          if (bk_kind == KIND_FINAL && (commit_r[s] == STEP_OUT)) begin
            commit_r[s] <= b_err ? STEP_ERR : STEP_OK;
          end
          if (bk_kind == KIND_DATA && b_err) wr_err_r[s] <= 1'b1;
        end
        fin_out_r[s] <= fin_out_r[s]
                        + OUT_W'(aw_hdr_grant && (hw_map_r || hw_commit_r) && (hw_slot_r == 1'(s)))
                        - OUT_W'(b_take && (bk_kind == KIND_FINAL) && (bk_slot == 1'(s)));

        // Data bursts closed and not yet answered or dropped
        pend_r[s] <= pend_r[s]
                     + PEND_W'(burst_closed && (burst_slot == 1'(s)))
                     - PEND_W'(b_take && (bk_kind == KIND_DATA) && (bk_slot == 1'(s)))
                     - PEND_W'(aw_drop && (awd_slot == 1'(s)));
        slot_wr_out_r[s] <= slot_wr_out_r[s]
                            + OUT_W'((aw_hdr_grant || aw_data_grant) && (wq_slot == 1'(s)))
                            - OUT_W'(b_take && (bk_slot == 1'(s)));

        // Stages passed
        if ((rd_done || rd_skip) && (rd_ptr_r == 1'(s))) rd_passed_r[s] <= 1'b1;
        if ((cmb_done || cmb_skip) && (cmb_ptr_r == 1'(s))) cmb_passed_r[s] <= 1'b1;

        // Combine finished, written beats included
        if (cmb_done && (cmb_ptr_r == 1'(s)) && !harq_en_r[s]) cmb_done_r[s] <= 1'b1;
        if (cmb_skip && (cmb_ptr_r == 1'(s))) cmb_done_r[s] <= 1'b1;
        if (tb_end && (tb_end_slot == 1'(s))) cmb_done_r[s] <= 1'b1;
      end
    end
  end

  // Header fields of beat 0
  always_ff @(posedge i_clk) begin
    if (hdr_beat && (hdr_index == '0)) begin
      hdr_state_r[rk_slot] <= i_m_axi_harq_rdata[1:0];
      hdr_flags_r[rk_slot] <= i_m_axi_harq_rdata[7:0];
      hdr_c_r[rk_slot] <= i_m_axi_harq_rdata[15:8];
      hdr_zc_r[rk_slot] <= i_m_axi_harq_rdata[31:16];
      hdr_a_r[rk_slot] <= i_m_axi_harq_rdata[55:32];
    end
  end

  // Job fields of a new slot
  always_ff @(posedge i_clk) begin
    if (tb_take) begin
      desc_err_r[alloc_ptr_r] <= i_tb_harq.desc_err;
      harq_en_r[alloc_ptr_r] <= i_tb_harq.job.harq_en;
      compand_r[alloc_ptr_r] <= tb_compand;
      bg2_r[alloc_ptr_r] <= i_tb_harq.job.bg2;
      ndi_r[alloc_ptr_r] <= i_tb_harq.job.ndi;
      flush_req_r[alloc_ptr_r] <= i_tb_harq.job.harq_flush;
      num_cb_r[alloc_ptr_r] <= i_tb_harq.num_cb;
      zc_r[alloc_ptr_r] <= i_tb_harq.zc;
      tbs_r[alloc_ptr_r] <= i_tb_harq.job.tbs;
      tag_r[alloc_ptr_r] <= i_tb_harq.job.tag;
      hbase_r[alloc_ptr_r] <= i_tb_harq.job.harq_addr[AXI_ADDR_W-1:6];
      col_words_r[alloc_ptr_r] <= tb_col_words;
      col_beats_r[alloc_ptr_r] <= tb_col_beats;
      blk_beats_r[alloc_ptr_r] <= 9'(tb_cols) * 9'(tb_col_beats);
      hdr_beats_r[alloc_ptr_r] <= 6'd1 + 6'((9'(i_tb_harq.num_cb) + 9'd3) >> 2);
      map_beats_r[alloc_ptr_r] <= 6'((9'(i_tb_harq.num_cb) + 9'd3) >> 2);
    end
  end

  // Upper address part plus one, ready the cycle after the slot is filled
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) hbase_inc_r[s] <= hbase_r[s][BADDR_W-1:16] + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      settled_r <= '0;
    end else begin
      settled_r <= valid_r & ~slot_free;
    end
  end

  assign o_axi_idle = (rd_out_r == '0) && (wr_out_r == '0);

`ifndef SYNTHESIS
  // Outstanding bursts per direction
  a_rd_out_max: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_out_r <= OUT_W'(MAX_OUT));
  a_wr_out_max: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_out_r <= OUT_W'(MAX_OUT));
  a_rk_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rk_count <= $bits(rk_count)'(MAX_OUT));
  a_bk_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bk_count <= $bits(bk_count)'(MAX_OUT));

  // No outcome before the transport block's write responses
  a_done_after_writes: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    done_ready && !clr |-> (slot_wr_out_r[d] == '0) && (pend_r[d] == '0));
  a_no_data_before_upd: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    aw_data_grant && !clr |-> upd_r[awd_slot] == STEP_OK);

  // Error responses seen by each slot since it was allocated
  logic [1:0] sva_data_err_r;
  logic [1:0] sva_any_err_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      sva_data_err_r <= '0;
      sva_any_err_r <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (slot_free[s]) begin
          sva_data_err_r[s] <= 1'b0;
          sva_any_err_r[s] <= 1'b0;
        end
        if (b_take && b_err && (bk_slot == 1'(s))) begin
          sva_any_err_r[s] <= 1'b1;
          if (bk_kind == KIND_DATA) sva_data_err_r[s] <= 1'b1;
        end
      end
    end
  end

  // Maps only behind OKAY data writes, VALID only behind OKAY data and map writes
  a_map_after_data: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    aw_hdr_grant && hw_map_r && !clr
      |-> cmb_done_r[hw_slot_r] && (pend_r[hw_slot_r] == '0) && !sva_data_err_r[hw_slot_r]
          && (upd_r[hw_slot_r] == STEP_OK) && (hw_first_r != '0));
  a_valid_after_ok: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    aw_hdr_grant && hw_commit_r && !clr
      |-> cmb_done_r[hw_slot_r] && (pend_r[hw_slot_r] == '0) && (slot_wr_out_r[hw_slot_r] == '0)
          && (fin_issued_r[hw_slot_r] == map_beats_r[hw_slot_r]) && !sva_any_err_r[hw_slot_r]
          && (upd_r[hw_slot_r] == STEP_OK) && (hw_first_r == '0) && (hw_len_r == 5'd1));
  a_responses_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    (r_take && !clr |-> rk_valid) and (b_take && !clr |-> bk_valid));
  a_busy_rule: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    ar_hdr_grant && !clr |-> !busy || (hdr_slot_r != h));
  a_zc_limit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tb_take && !i_tb_harq.desc_err |-> 32'(i_tb_harq.zc) <= Z_MAX);

  // A slot is released only behind every stage and allocated clean
  a_release_passed: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    done_take && !clr |-> hdr_done_r[d] && rd_passed_r[d] && cmb_passed_r[d] && cmb_done_r[d]);
  a_alloc_clean: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    tb_take && !clr |-> !hdr_done_r[alloc_ptr_r] && !rd_passed_r[alloc_ptr_r]
                        && !cmb_passed_r[alloc_ptr_r] && !cmb_done_r[alloc_ptr_r]
                        && (upd_r[alloc_ptr_r] == STEP_NONE) && (commit_r[alloc_ptr_r] == STEP_NONE)
                        && (fin_issued_r[alloc_ptr_r] == '0));
  a_stages_behind_done: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    valid_r[d] && !clr |-> ((h == d) || hdr_done_r[d]) && ((rd_ptr_r == d) || rd_passed_r[d])
                           && ((cmb_ptr_r == d) || cmb_passed_r[d]));

  // Handshake stability
  a_ar_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_m_axi_harq_arvalid && !i_m_axi_harq_arready && !clr |=>
      o_m_axi_harq_arvalid && $stable(o_m_axi_harq_araddr) && $stable(o_m_axi_harq_arlen));
  a_aw_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_m_axi_harq_awvalid && !i_m_axi_harq_awready && !clr |=>
      o_m_axi_harq_awvalid && $stable(o_m_axi_harq_awaddr) && $stable(o_m_axi_harq_awlen));
  a_done_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_harq_done_valid && !i_harq_done_ready && !clr |=> o_harq_done_valid && $stable(o_harq_done));

  // Write data follow the write addresses, beat for beat
  int unsigned w_expect_q [$];
  int unsigned w_beats;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      w_expect_q.delete();
      w_beats <= 0;
    end else begin
      if (aw_hdr_grant || aw_data_grant) w_expect_q.push_back(32'(wq_len));
      if (o_m_axi_harq_wvalid && i_m_axi_harq_wready) begin
        if (w_expect_q.size() == 0) begin
          $error("write data without a write address");
        end else if (o_m_axi_harq_wlast != (w_beats + 1 == w_expect_q[0])) begin
          $error("WLAST does not match the burst length");
        end
        if (o_m_axi_harq_wlast) begin
          void'(w_expect_q.pop_front());
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
    end
  end
`endif

endmodule
