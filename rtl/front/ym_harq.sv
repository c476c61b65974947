// HARQ read-combine-write

module ym_harq
  import ym_pkg::*;
  import ym_harq_pkg::*;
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

  // Partition count given back
  output logic o_part_release,
  output logic [HARQ_CELL_W-1:0] o_part_release_cell,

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

  localparam int unsigned MAP_RAM_DEPTH = 128;
  localparam int unsigned MAP_AW = $clog2(MAP_RAM_DEPTH);
  localparam int unsigned HDR_BEATS = HARQ_HDR_BYTES / AXI_STRB_W;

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
  logic [HARQ_CELL_W-1:0] cell_r [2];
  logic [BADDR_W-17:0] hbase_inc_r [2];
  logic [1:0] settled_r;
  logic [WSEL_W:0] col_words_r [2];
  logic [2:0] col_beats_r [2];
  logic [8:0] blk_beats_r [2];
  logic [5:0] hdr_beats_r [2];
  logic [5:0] map_beats_r [2];
  logic alloc_ptr_r;

  // Stage state of each slot
  logic [1:0] hdr_done;
  logic [1:0] hdr_err;
  logic [1:0] flush;
  logic [1:0] rd_passed;
  logic [1:0] rd_err;
  logic [1:0] cmb_passed;
  logic [1:0] cmb_written;
  logic [1:0] upd [2];
  logic [1:0] slot_free;
  logic hdr_ptr;
  logic rd_ptr;
  logic cmb_ptr;
  logic done_ptr;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      alloc_ptr_r <= 1'b0;
      valid_r <= '0;
    end else begin
      if (tb_take) alloc_ptr_r <= !alloc_ptr_r;
      for (int s = 0; s < 2; s++) begin
        if (slot_free[s]) valid_r[s] <= 1'b0;
        if (tb_take && (alloc_ptr_r == 1'(s))) valid_r[s] <= 1'b1;
      end
    end
  end

  // Job fields of a new slot
  always_ff @(posedge i_clk) begin
    if (tb_take) begin
      desc_err_r[alloc_ptr_r] <= i_tb_harq.desc_err || i_tb_harq.harq_acc_err;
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
      cell_r[alloc_ptr_r] <= i_tb_harq.job.harq_cell;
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

  // Header beat 0 of each slot from the job's own fields
  logic [AXI_DATA_W-1:0] hdr_beat0[2];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      hdr_beat0[s] = '0;
      hdr_beat0[s][7:0] = {3'b000, compand_r[s], bg2_r[s], ndi_r[s], 2'b00};
      hdr_beat0[s][15:8] = 8'(num_cb_r[s]);
      hdr_beat0[s][31:16] = 16'(zc_r[s]);
      hdr_beat0[s][55:32] = tbs_r[s];
    end
  end

  // Address channels and response routing
  logic hr_req;
  logic hr_slot;
  logic [BADDR_W-1:0] hr_beat;
  logic [4:0] hr_len;
  logic hr_grant;
  logic ar_data_req;
  logic [15:0] ar_data_off;
  logic [4:0] ar_data_len;
  logic ar_data_grant;
  logic hw_req;
  logic hw_slot;
  logic hw_map;
  logic hw_commit;
  logic [5:0] hw_first;
  logic [BADDR_W-1:0] hw_beat;
  logic [4:0] hw_len;
  logic hw_grant;
  logic awd_req;
  logic [15:0] awd_off;
  logic [4:0] awd_len;
  logic awd_slot;
  logic aw_data_grant;
  logic aw_drop;
  logic awd_take;
  logic wq_push;
  logic wq_header;
  logic wq_drop;
  logic wq_slot;
  logic [4:0] wq_len;
  logic wq_ready;
  logic r_take;
  logic rk_header;
  logic rk_slot;
  logic b_take;
  logic [1:0] bk_kind;
  logic bk_slot;
  logic b_err;

  ym_harq_axi u_axi (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_srst_quiesce(i_srst_quiesce),
    .o_axi_idle(o_axi_idle),
    .i_hr_req(hr_req),
    .i_hr_slot(hr_slot),
    .i_hr_beat(hr_beat),
    .i_hr_len(hr_len),
    .o_hr_grant(hr_grant),
    .i_rd_req(ar_data_req),
    .i_rd_slot(rd_ptr),
    .i_rd_off(ar_data_off),
    .i_rd_len(ar_data_len),
    .o_rd_grant(ar_data_grant),
    .i_hw_req(hw_req),
    .i_hw_slot(hw_slot),
    .i_hw_map(hw_map),
    .i_hw_commit(hw_commit),
    .i_hw_beat(hw_beat),
    .i_hw_len(hw_len),
    .o_hw_grant(hw_grant),
    .i_wd_req(awd_req),
    .i_wd_slot(awd_slot),
    .i_wd_off(awd_off),
    .i_wd_len(awd_len),
    .i_upd(upd),
    .o_wd_grant(aw_data_grant),
    .o_wd_drop(aw_drop),
    .i_base(hbase_r),
    .i_base_inc(hbase_inc_r),
    .o_wq_push(wq_push),
    .o_wq_header(wq_header),
    .o_wq_drop(wq_drop),
    .o_wq_slot(wq_slot),
    .o_wq_len(wq_len),
    .i_wq_ready(wq_ready),
    .o_r_take(r_take),
    .o_r_header(rk_header),
    .o_r_slot(rk_slot),
    .o_b_take(b_take),
    .o_b_kind(bk_kind),
    .o_b_slot(bk_slot),
    .o_b_err(b_err),
    .o_m_axi_harq_awvalid(o_m_axi_harq_awvalid),
    .i_m_axi_harq_awready(i_m_axi_harq_awready),
    .o_m_axi_harq_awid(o_m_axi_harq_awid),
    .o_m_axi_harq_awaddr(o_m_axi_harq_awaddr),
    .o_m_axi_harq_awlen(o_m_axi_harq_awlen),
    .o_m_axi_harq_awsize(o_m_axi_harq_awsize),
    .o_m_axi_harq_awburst(o_m_axi_harq_awburst),
    .o_m_axi_harq_awcache(o_m_axi_harq_awcache),
    .o_m_axi_harq_awprot(o_m_axi_harq_awprot),
    .i_m_axi_harq_bvalid(i_m_axi_harq_bvalid),
    .o_m_axi_harq_bready(o_m_axi_harq_bready),
    .i_m_axi_harq_bresp(i_m_axi_harq_bresp),
    .o_m_axi_harq_arvalid(o_m_axi_harq_arvalid),
    .i_m_axi_harq_arready(i_m_axi_harq_arready),
    .o_m_axi_harq_arid(o_m_axi_harq_arid),
    .o_m_axi_harq_araddr(o_m_axi_harq_araddr),
    .o_m_axi_harq_arlen(o_m_axi_harq_arlen),
    .o_m_axi_harq_arsize(o_m_axi_harq_arsize),
    .o_m_axi_harq_arburst(o_m_axi_harq_arburst),
    .o_m_axi_harq_arcache(o_m_axi_harq_arcache),
    .o_m_axi_harq_arprot(o_m_axi_harq_arprot),
    .i_m_axi_harq_rvalid(i_m_axi_harq_rvalid),
    .o_m_axi_harq_rready(o_m_axi_harq_rready),
    .i_m_axi_harq_rlast(i_m_axi_harq_rlast)
  );

  assign awd_take = aw_data_grant || aw_drop;

  // Header read and flush decision
  logic sm_we;
  logic [MAP_AW-1:0] sm_waddr;
  logic [4*CB_COLS-1:0] sm_wdata;

  ym_harq_hdr_rd #(
    .MAP_RAM_DEPTH(MAP_RAM_DEPTH)
  ) u_hdr_rd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(valid_r),
    .i_settled(settled_r),
    .i_release(slot_free),
    .i_done_ptr(done_ptr),
    .i_harq_en(harq_en_r),
    .i_desc_err(desc_err_r),
    .i_flush_req(flush_req_r),
    .i_ndi(ndi_r),
    .i_bg2(bg2_r),
    .i_compand(compand_r),
    .i_num_cb(num_cb_r),
    .i_zc(zc_r),
    .i_tbs(tbs_r),
    .i_base(hbase_r),
    .i_base_inc(hbase_inc_r),
    .i_hdr_beats(hdr_beats_r),
    .o_req(hr_req),
    .o_slot(hr_slot),
    .o_beat(hr_beat),
    .o_len(hr_len),
    .i_grant(hr_grant),
    .i_r_valid(r_take && rk_header),
    .i_r_slot(rk_slot),
    .i_r_data(i_m_axi_harq_rdata),
    .i_r_resp(i_m_axi_harq_rresp),
    .o_ptr(hdr_ptr),
    .o_done(hdr_done),
    .o_err(hdr_err),
    .o_flush(flush),
    .o_map_we(sm_we),
    .o_map_waddr(sm_waddr),
    .o_map_wdata(sm_wdata)
  );

  // Read and combine sequencing
  logic rd_start;
  logic rd_done;
  logic rd_r_err;
  logic cmb_start;
  logic cmb_done;
  logic tb_end;
  logic tb_end_slot;

  ym_harq_seq u_seq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(valid_r),
    .i_release(slot_free),
    .i_harq_en(harq_en_r),
    .i_desc_err(desc_err_r),
    .i_hdr_done(hdr_done),
    .o_rd_start(rd_start),
    .o_rd_slot(rd_ptr),
    .i_rd_done(rd_done),
    .i_rd_err(rd_r_err),
    .i_rd_err_slot(rk_slot),
    .o_cmb_start(cmb_start),
    .o_cmb_slot(cmb_ptr),
    .i_cmb_done(cmb_done),
    .i_tb_end(tb_end),
    .i_tb_end_slot(tb_end_slot),
    .o_rd_passed(rd_passed),
    .o_cmb_passed(cmb_passed),
    .o_cmb_written(cmb_written),
    .o_rd_err(rd_err)
  );

  // Read engine for stored columns
  logic sm_re;
  logic [MAP_AW-1:0] sm_raddr;
  logic [4*CB_COLS-1:0] sm_rdata;
  logic map_valid;
  logic map_ready;
  logic [CB_COLS-1:0] map;
  logic st_valid;
  logic st_ready;
  logic [AXI_DATA_W-1:0] st_beat;

  ym_harq_rd #(
    .RDB_DEPTH(128),
    .REC_DEPTH(16),
    .MAP_RAM_DEPTH(MAP_RAM_DEPTH)
  ) u_rd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_start(rd_start),
    .i_slot(rd_ptr),
    .i_flush(flush[rd_ptr]),
    .i_bg2(bg2_r[rd_ptr]),
    .i_base_lo(hbase_r[rd_ptr][3:0]),
    .i_first_off(16'(HDR_BEATS)),
    .i_num_cb(num_cb_r[rd_ptr]),
    .i_col_beats(col_beats_r[rd_ptr]),
    .i_blk_beats(blk_beats_r[rd_ptr]),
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

  ym_harq_comb #(
    .MAP_RAM_DEPTH(MAP_RAM_DEPTH)
  ) u_comb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_start(cmb_start),
    .i_slot(cmb_ptr),
    .i_harq_en(harq_en_r[cmb_ptr]),
    .i_compand(compand_r[cmb_ptr]),
    .i_bg2(bg2_r[cmb_ptr]),
    .i_num_cb(num_cb_r[cmb_ptr]),
    .i_col_words(col_words_r[cmb_ptr]),
    .i_col_beats(col_beats_r[cmb_ptr]),
    .i_blk_beats(blk_beats_r[cmb_ptr]),
    .i_base_lo(hbase_r[cmb_ptr][3:0]),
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
  logic nm_re;
  logic [MAP_AW-1:0] nm_raddr;
  logic [4*CB_COLS-1:0] nm_rdata;
  logic w_last;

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
    .i_wq_final(hw_commit),
    .i_wq_slot(wq_slot),
    .i_wq_first(hw_first),
    .i_wq_len(wq_len),
    .o_wq_ready(wq_ready),
    .i_hdr_beat0(hdr_beat0),
    .o_nm_re(nm_re),
    .o_nm_raddr(nm_raddr),
    .i_nm_rdata(nm_rdata),
    .o_w_valid(o_m_axi_harq_wvalid),
    .i_w_ready(i_m_axi_harq_wready),
    .o_w_data(o_m_axi_harq_wdata),
    .o_w_last(w_last)
  );

  // Qualify the last flag, which travels with data registers that have no reset
  assign o_m_axi_harq_wlast = o_m_axi_harq_wvalid && w_last;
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

  // Header writes and transport-block outcome
  ym_harq_commit u_commit (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(valid_r),
    .i_alloc(tb_take),
    .i_alloc_slot(alloc_ptr_r),
    .i_harq_en(harq_en_r),
    .i_desc_err(desc_err_r),
    .i_tag(tag_r),
    .i_base(hbase_r),
    .i_base_inc(hbase_inc_r),
    .i_map_beats(map_beats_r),
    .i_hdr_done(hdr_done),
    .i_hdr_err(hdr_err),
    .i_rd_passed(rd_passed),
    .i_rd_err(rd_err),
    .i_cmb_passed(cmb_passed),
    .i_cmb_written(cmb_written),
    .i_burst_closed(burst_closed),
    .i_burst_slot(burst_slot),
    .o_hw_req(hw_req),
    .o_hw_slot(hw_slot),
    .o_hw_map(hw_map),
    .o_hw_commit(hw_commit),
    .o_hw_first(hw_first),
    .o_hw_beat(hw_beat),
    .o_hw_len(hw_len),
    .o_upd(upd),
    .i_aw_hdr_grant(hw_grant),
    .i_aw_data_grant(aw_data_grant),
    .i_aw_drop(aw_drop),
    .i_awd_slot(awd_slot),
    .i_b_take(b_take),
    .i_b_kind(bk_kind),
    .i_b_slot(bk_slot),
    .i_b_err(b_err),
    .o_done_valid(o_harq_done_valid),
    .i_done_ready(i_harq_done_ready),
    .o_done(o_harq_done),
    .o_done_ptr(done_ptr),
    .o_release(slot_free)
  );

  // Give the cell's count back the cycle after a slot with HARQ traffic is released
  logic part_release_r;
  logic [HARQ_CELL_W-1:0] part_release_cell_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      part_release_r <= 1'b0;
    end else begin
      part_release_r <= |(slot_free & harq_en_r & ~desc_err_r);
    end
  end

  always_ff @(posedge i_clk) begin
    part_release_cell_r <= cell_r[done_ptr];
  end

  assign o_part_release = part_release_r;
  assign o_part_release_cell = part_release_cell_r;

`ifndef SYNTHESIS
  a_zc_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tb_take && !i_tb_harq.desc_err |-> 32'(i_tb_harq.zc) <= Z_MAX);

  // A slot is allocated clean, and every stage has passed a slot before it is reported
  a_alloc_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    tb_take && !clr |-> !hdr_done[alloc_ptr_r] && !rd_passed[alloc_ptr_r]
                        && !cmb_passed[alloc_ptr_r] && !cmb_written[alloc_ptr_r]);
  a_stages_behind_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    valid_r[done_ptr] && !clr |-> ((hdr_ptr == done_ptr) || hdr_done[done_ptr])
                                  && ((rd_ptr == done_ptr) || rd_passed[done_ptr])
                                  && ((cmb_ptr == done_ptr) || cmb_passed[done_ptr]));

  // Footprint of a slot's buffer in beats, from its descriptor fields
  function automatic longint footprint(input logic s);
    longint cols;
    longint beats;
    cols = bg2_r[s] ? longint'(BG2_COLS) - 2 : longint'(BG1_COLS) - 2;
    beats = compand_r[s] ? (5 * longint'(zc_r[s]) + 511) / 512 : (longint'(zc_r[s]) + 63) / 64;
    return longint'(HDR_BEATS) + longint'(num_cb_r[s]) * cols * beats;
  endfunction

  function automatic bit in_footprint(input logic s, input logic [AXI_ADDR_W-1:0] addr,
                                      input logic [AXI_LEN_W-1:0] len);
    longint first;
    longint base;
    first = longint'(addr >> 6);
    base = longint'(hbase_r[s]);
    return valid_r[s] && harq_en_r[s] && !desc_err_r[s] && (first >= base)
           && (first + longint'(len) + 1 <= base + footprint(
        s
    ));
  endfunction

  // Slot of the burst on each address channel, and bursts of each slot not yet answered
  logic sva_ar_slot_r;
  logic sva_aw_slot_r;
  int unsigned sva_rd_out_r[2];
  int unsigned sva_wr_out_r[2];
  always_ff @(posedge i_clk) begin
    if (hr_grant) sva_ar_slot_r <= hr_slot;
    else if (ar_data_grant) sva_ar_slot_r <= rd_ptr;
    if (hw_grant) sva_aw_slot_r <= hw_slot;
    else if (aw_data_grant) sva_aw_slot_r <= awd_slot;
    for (int s = 0; s < 2; s++) begin
      if (!i_rst_n || clr) begin
        sva_rd_out_r[s] <= 0;
        sva_wr_out_r[s] <= 0;
      end else begin
        sva_rd_out_r[s] <= sva_rd_out_r[s]
                           + 32'((hr_grant && (hr_slot == 1'(s))) || (ar_data_grant && (rd_ptr == 1'(s))))
                           - 32'(r_take && i_m_axi_harq_rlast && (rk_slot == 1'(s)));
        sva_wr_out_r[s] <= sva_wr_out_r[s]
                           + 32'((hw_grant && (hw_slot == 1'(s))) || (aw_data_grant && (awd_slot == 1'(s))))
                           - 32'(b_take && (bk_slot == 1'(s)));
      end
    end
  end

  // Every HARQ burst lies inside the buffer of its own transport block
  a_ar_footprint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_m_axi_harq_arvalid && !clr |-> in_footprint(
      sva_ar_slot_r, o_m_axi_harq_araddr, o_m_axi_harq_arlen
  ));
  a_aw_footprint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_m_axi_harq_awvalid && !clr |-> in_footprint(
      sva_aw_slot_r, o_m_axi_harq_awaddr, o_m_axi_harq_awlen
  ));

  // Outcome and release only with nothing of the slot left on either channel
  a_done_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_harq_done_valid && !clr
      |-> hdr_done[done_ptr] && rd_passed[done_ptr] && (sva_rd_out_r[done_ptr] == 0)
          && (sva_wr_out_r[done_ptr] == 0));
  a_release_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) !clr |=> o_part_release == $past(
      |(slot_free & harq_en_r & ~desc_err_r)
  ));

  // Write data follow the write addresses, beat for beat
  int unsigned w_expect_q [$];
  int unsigned w_beats;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      w_expect_q.delete();
      w_beats <= 0;
    end else begin
      if (wq_push && !wq_drop) w_expect_q.push_back(32'(wq_len));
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
