// HARQ master burst and write-response proof

module ym_harq_bursts
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 16,
  parameter bit HARQ_COMPAND = 1'b1,
  parameter bit CHECK_DONE = 1'b1,
  parameter bit COVER_PATH = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_request,
  input  logic i_other_idle,

  input  logic i_tb_harq_valid,
  input  ym_tb_ctx_t i_tb_harq,
  input  logic i_drain_blk_valid,
  input  ym_blk_t i_drain_blk,
  input  logic i_drain_word_valid,
  input  ym_word_t i_drain_word,
  input  logic i_ch_blk_ready,
  input  logic i_ch_word_ready,
  input  logic i_harq_done_ready,

  input  logic i_m_axi_harq_awready,
  input  logic i_m_axi_harq_wready,
  input  logic i_m_axi_harq_bvalid,
  input  logic [AXI_ID_W-1:0] i_m_axi_harq_bid,
  input  logic [1:0] i_m_axi_harq_bresp,
  input  logic i_m_axi_harq_arready,
  input  logic i_m_axi_harq_rvalid,
  input  logic [AXI_ID_W-1:0] i_m_axi_harq_rid,
  input  logic [AXI_DATA_W-1:0] i_m_axi_harq_rdata,
  input  logic [1:0] i_m_axi_harq_rresp,
  input  logic i_m_axi_harq_rlast
);

  localparam int unsigned MAX_OUT = 8;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned CNT_W = 5;
  localparam int unsigned SEQ_W = 2;
  // Buffer addresses are 64-byte aligned, below 32 MB, start in the lower half
  // of an 8 MB region and are either equal or in different regions
  localparam int unsigned REGION_LO = 23;
  localparam int unsigned REGION_HI = REGION_LO + 1;

  // Unit under proof and its environment
  logic init;
  logic armed;
  logic srst_clear;
  logic harq_done_valid;
  ym_tb_done_t harq_done;
  logic awvalid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic tb_take;
  logic done_take;
  logic ar_take;
  logic r_take;
  logic r_last_take;
  logic aw_take;
  logic w_last_take;
  logic b_take;

  ym_harq_formal_env #(
    .Z_MAX(Z_MAX),
    .HARQ_COMPAND(HARQ_COMPAND)
  ) u_env (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_request(i_srst_request),
    .i_other_idle(i_other_idle),
    .i_tb_harq_valid(i_tb_harq_valid),
    .i_tb_harq(i_tb_harq),
    .i_drain_blk_valid(i_drain_blk_valid),
    .i_drain_blk(i_drain_blk),
    .i_drain_word_valid(i_drain_word_valid),
    .i_drain_word(i_drain_word),
    .i_ch_blk_ready(i_ch_blk_ready),
    .i_ch_word_ready(i_ch_word_ready),
    .i_harq_done_ready(i_harq_done_ready),
    .i_m_axi_harq_awready(i_m_axi_harq_awready),
    .i_m_axi_harq_wready(i_m_axi_harq_wready),
    .i_m_axi_harq_bvalid(i_m_axi_harq_bvalid),
    .i_m_axi_harq_bid(i_m_axi_harq_bid),
    .i_m_axi_harq_bresp(i_m_axi_harq_bresp),
    .i_m_axi_harq_arready(i_m_axi_harq_arready),
    .i_m_axi_harq_rvalid(i_m_axi_harq_rvalid),
    .i_m_axi_harq_rid(i_m_axi_harq_rid),
    .i_m_axi_harq_rdata(i_m_axi_harq_rdata),
    .i_m_axi_harq_rresp(i_m_axi_harq_rresp),
    .i_m_axi_harq_rlast(i_m_axi_harq_rlast),
    .o_init(init),
    .o_armed(armed),
    .o_srst_clear(srst_clear),
    .o_harq_done_valid(harq_done_valid),
    .o_harq_done(harq_done),
    .o_awvalid(awvalid),
    .o_awaddr(awaddr),
    .o_awlen(),
    .o_arvalid(),
    .o_araddr(),
    .o_arlen(arlen),
    .o_tb_take(tb_take),
    .o_done_take(done_take),
    .o_ar_take(ar_take),
    .o_r_take(r_take),
    .o_r_last_take(r_last_take),
    .o_aw_take(aw_take),
    .o_w_last_take(w_last_take),
    .o_b_take(b_take)
  );


  // Transport-block records as the derivation gives them
  logic tb_harq_traffic;

  assign tb_harq_traffic = i_tb_harq.job.harq_en && !i_tb_harq.desc_err && !i_tb_harq.harq_acc_err;

  assume property (@(posedge i_clk) !i_tb_harq_valid || i_tb_harq.desc_err
    || (i_tb_harq.zc >= ZC_W'(2) && 32'(i_tb_harq.zc) <= Z_MAX
        && i_tb_harq.num_cb != '0 && 32'(i_tb_harq.num_cb) <= MAX_CB
        && (HARQ_COMPAND || !i_tb_harq.job.compand)));
  assume property (@(posedge i_clk) !i_tb_harq_valid || !tb_harq_traffic
    || (i_tb_harq.job.harq_addr[AXI_ADDR_W-1:REGION_HI+1] == '0
        && !i_tb_harq.job.harq_addr[REGION_LO-1] && i_tb_harq.job.harq_addr[5:0] == '0));

  // Cover runs only: a plain path with a ready memory and error-free responses
  if (COVER_PATH) begin : g_cover_path
    assume property (@(posedge i_clk) init || (i_rst_n && !i_srst_request));
    assume property (@(posedge i_clk) i_m_axi_harq_arready && i_m_axi_harq_awready
      && i_m_axi_harq_wready && i_m_axi_harq_rresp == AXI_RESP_OKAY
      && i_m_axi_harq_bresp == AXI_RESP_OKAY);
    assume property (@(posedge i_clk) !i_tb_harq_valid
      || (tb_harq_traffic && !i_tb_harq.job.compand && i_tb_harq.num_cb <= CB_IDX_W'(2)));
  end

  // Transport blocks in the unit, oldest first, until harq_done is taken
  logic [CNT_W-1:0] tb_count_r;
  logic [SEQ_W-1:0] seq_r;
  logic [SLOTS-1:0] tb_vld_r;
  logic [SLOTS-1:0][SEQ_W-1:0] tb_seq_r;
  logic [SLOTS-1:0] tb_harq_r;
  logic [SLOTS-1:0][REGION_HI:6] tb_addr_r;
  logic [SLOTS-1:0][TAG_W-1:0] tb_tag_r;
  logic [SLOTS-1:0][CNT_W-1:0] tb_wr_open_r;

  // Owner of an address: the oldest transport block with HARQ traffic in its buffer
  function automatic logic owner_hit(input logic [AXI_ADDR_W-1:0] addr, input int k);
    return tb_vld_r[k] && tb_harq_r[k] && addr[AXI_ADDR_W-1:REGION_HI+1] == '0
           && addr[REGION_HI:REGION_LO] == tb_addr_r[k][REGION_HI:REGION_LO];
  endfunction

  logic aw_owned;
  logic [SEQ_W-1:0] aw_owner;

  always_comb begin
    aw_owned = 1'b0;
    aw_owner = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (owner_hit(awaddr, k)) begin
        aw_owned = 1'b1;
        aw_owner = tb_seq_r[k];
      end
    end
  end

  // A new buffer either equals the buffer of a block in the unit or lies in another region
  logic region_ok;

  always_comb begin
    region_ok = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      if (tb_vld_r[k] && tb_harq_r[k]
          && i_tb_harq.job.harq_addr[REGION_HI:REGION_LO] == tb_addr_r[k][REGION_HI:REGION_LO]
          && i_tb_harq.job.harq_addr[REGION_HI:6] != tb_addr_r[k]) begin
        region_ok = 1'b0;
      end
    end
  end

  assume property (@(posedge i_clk) !i_tb_harq_valid || !tb_harq_traffic || region_ok);

  // Write bursts in address order, each with the sequence number of its owner
  logic [CNT_W-1:0] aw_open_r;
  logic [CNT_W-1:0] wl_open_r;
  logic [MAX_OUT-1:0][SEQ_W-1:0] aw_fifo_r;
  logic [2:0] aw_rd_r;
  logic [2:0] aw_wr_r;
  logic [SEQ_W-1:0] b_owner;

  assign b_owner = aw_fifo_r[aw_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      wl_open_r <= '0;
      aw_rd_r <= '0;
      aw_wr_r <= '0;
    end else begin
      aw_open_r <= aw_open_r + CNT_W'(aw_take) - CNT_W'(b_take);
      wl_open_r <= wl_open_r + CNT_W'(w_last_take) - CNT_W'(b_take);
      if (aw_take) aw_wr_r <= aw_wr_r + 1'b1;
      if (b_take) aw_rd_r <= aw_rd_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) aw_fifo_r[aw_wr_r] <= aw_owner;
  end

  // Memory: a response only after its address and last data beat
  assume property (@(posedge i_clk) !i_m_axi_harq_bvalid || (aw_open_r != '0 && wl_open_r != '0));

  // Read bursts in address order with their lengths
  logic [CNT_W-1:0] ar_open_r;
  logic [MAX_OUT-1:0][4:0] ar_len_r;
  logic [2:0] ar_rd_r;
  logic [2:0] ar_wr_r;
  logic [4:0] r_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_open_r <= '0;
      ar_rd_r <= '0;
      ar_wr_r <= '0;
      r_beat_r <= '0;
    end else begin
      ar_open_r <= ar_open_r + CNT_W'(ar_take) - CNT_W'(r_last_take);
      if (ar_take) ar_wr_r <= ar_wr_r + 1'b1;
      if (r_last_take) ar_rd_r <= ar_rd_r + 1'b1;
      if (r_take) r_beat_r <= i_m_axi_harq_rlast ? '0 : r_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) ar_len_r[ar_wr_r] <= 5'(arlen) + 5'd1;
  end

  // Memory: read data only for an issued read, RLAST on the burst's last beat
  logic [4:0] r_len;

  assign r_len = ar_len_r[ar_rd_r];

  assume property (@(posedge i_clk) !i_m_axi_harq_rvalid
    || (ar_open_r != '0 && i_m_axi_harq_rlast == (r_beat_r + 5'd1 == r_len)));

  // Track the transport blocks and their unanswered writes
  logic [SLOTS-1:0] tb_vld_nxt;
  logic [SLOTS-1:0][SEQ_W-1:0] tb_seq_nxt;
  logic [SLOTS-1:0] tb_harq_nxt;
  logic [SLOTS-1:0][REGION_HI:6] tb_addr_nxt;
  logic [SLOTS-1:0][TAG_W-1:0] tb_tag_nxt;
  logic [SLOTS-1:0][CNT_W-1:0] tb_wr_open_nxt;
  logic tb_pop;

  assign tb_pop = done_take && tb_count_r != '0;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      tb_vld_nxt[k] = tb_vld_r[k];
      tb_seq_nxt[k] = tb_seq_r[k];
      tb_harq_nxt[k] = tb_harq_r[k];
      tb_addr_nxt[k] = tb_addr_r[k];
      tb_tag_nxt[k] = tb_tag_r[k];
      tb_wr_open_nxt[k] = tb_wr_open_r[k]
        + CNT_W'(aw_take && aw_owned && aw_owner == tb_seq_r[k])
        - CNT_W'(b_take && b_owner == tb_seq_r[k]);
    end

    // Retire the oldest
    if (tb_pop) begin
      for (int k = 0; k < SLOTS - 1; k++) begin
        tb_vld_nxt[k] = tb_vld_nxt[k+1];
        tb_seq_nxt[k] = tb_seq_nxt[k+1];
        tb_harq_nxt[k] = tb_harq_nxt[k+1];
        tb_addr_nxt[k] = tb_addr_nxt[k+1];
        tb_tag_nxt[k] = tb_tag_nxt[k+1];
        tb_wr_open_nxt[k] = tb_wr_open_nxt[k+1];
      end
      tb_vld_nxt[SLOTS-1] = 1'b0;
      tb_wr_open_nxt[SLOTS-1] = '0;
    end

    // Append the new one behind those left
    for (int k = 0; k < SLOTS; k++) begin
      if (tb_take && CNT_W'(k) == tb_count_r - CNT_W'(tb_pop)) begin
        tb_vld_nxt[k] = 1'b1;
        tb_seq_nxt[k] = seq_r;
        tb_harq_nxt[k] = tb_harq_traffic;
        tb_addr_nxt[k] = i_tb_harq.job.harq_addr[REGION_HI:6];
        tb_tag_nxt[k] = i_tb_harq.job.tag;
        tb_wr_open_nxt[k] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_clear) begin
      tb_count_r <= '0;
      seq_r <= '0;
      for (int k = 0; k < SLOTS; k++) begin
        tb_vld_r[k] <= 1'b0;
        tb_wr_open_r[k] <= '0;
      end
    end else begin
      tb_count_r <= tb_count_r + CNT_W'(tb_take) - CNT_W'(tb_pop);
      if (tb_take) seq_r <= seq_r + 1'b1;
      for (int k = 0; k < SLOTS; k++) begin
        tb_vld_r[k] <= tb_vld_nxt[k];
        tb_wr_open_r[k] <= tb_wr_open_nxt[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      tb_seq_r[k] <= tb_seq_nxt[k];
      tb_harq_r[k] <= tb_harq_nxt[k];
      tb_addr_r[k] <= tb_addr_nxt[k];
      tb_tag_r[k] <= tb_tag_nxt[k];
    end
  end

  // Oldest transport block
  logic [SEQ_W-1:0] head_seq;
  logic [TAG_W-1:0] head_tag;
  logic [CNT_W-1:0] head_wr_open;

  assign head_seq = tb_seq_r[0];
  assign head_tag = tb_tag_r[0];
  assign head_wr_open = tb_wr_open_r[0];

  // Bursts outstanding per direction
  a_rd_bursts:
  assert property (@(posedge i_clk) !armed || ar_open_r <= CNT_W'(MAX_OUT));
  a_wr_bursts :
  assert property (@(posedge i_clk) !armed || aw_open_r <= CNT_W'(MAX_OUT));

  // Every burst lands in the buffer of a transport block still in the unit
  a_write_owned :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || !i_rst_n || !awvalid || aw_owned);

  // harq_done reports the oldest block, and only once its writes are answered
  a_tb_room :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || !tb_take || tb_count_r < CNT_W'(SLOTS));
  a_done_order :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || !harq_done_valid
    || (tb_count_r != '0 && harq_done.tag == head_tag));
  a_done_after_writes :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || !harq_done_valid
    || (head_wr_open == '0 && !(awvalid && aw_owned && aw_owner == head_seq)));

  // Invariants that make the proof inductive
  localparam logic [1:0] SRST_IDLE = 2'd0;
  localparam logic [1:0] SRST_CLEAR = 2'd3;
  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_UPD = 2'd1;
  localparam logic [1:0] KIND_FINAL = 2'd2;
  localparam logic [1:0] STEP_NONE = 2'd0;
  localparam logic [1:0] STEP_OUT = 2'd1;
  localparam logic [1:0] COMB_IDLE = 2'd0;

  // Design state by slot
  logic [1:0] slot_valid;
  logic [1:0] slot_harq;
  logic [1:0] slot_cmb_done;
  logic [1:0] slot_hdr_done;
  logic [1:0] slot_settled;
  logic [1:0][15:0] slot_pend;
  logic [1:0][3:0] slot_fin_out;
  logic [1:0][1:0] slot_upd;
  logic [1:0][5:0] slot_hdr_issued;
  logic [1:0][5:0] slot_hdr_beats;
  logic [1:0][TAG_W-1:0] slot_tag;
  logic [1:0][AXI_ADDR_W-7:0] slot_base;
  logic [1:0][AXI_ADDR_W-23:0] slot_base_inc;
  logic done_ptr;
  logic alloc_ptr;

  assign slot_valid = u_env.u_dut.valid_r;
  assign slot_harq = u_env.u_dut.harq_en_r & ~u_env.u_dut.desc_err_r;
  assign slot_cmb_done = u_env.u_dut.u_seq.cmb_done_r;
  assign slot_hdr_done = u_env.u_dut.u_hdr_rd.hdr_done_r;
  assign slot_settled = u_env.u_dut.settled_r;
  assign done_ptr = u_env.u_dut.u_commit.done_ptr_r;
  assign alloc_ptr = u_env.u_dut.alloc_ptr_r;

  for (genvar g = 0; g < 2; g++) begin : g_slot
    assign slot_pend[g] = 16'(u_env.u_dut.u_commit.pend_r[g]);
    assign slot_fin_out[g] = 4'(u_env.u_dut.u_commit.fin_out_r[g]);
    assign slot_upd[g] = u_env.u_dut.u_commit.upd_r[g];
    assign slot_hdr_issued[g] = u_env.u_dut.u_hdr_rd.hdr_issued_r[g];
    assign slot_hdr_beats[g] = u_env.u_dut.hdr_beats_r[g];
    assign slot_tag[g] = u_env.u_dut.tag_r[g];
    assign slot_base[g] = u_env.u_dut.hbase_r[g];
    assign slot_base_inc[g] = u_env.u_dut.hbase_inc_r[g];
  end

  // Region of a beat address, and whether a slot's buffer is in it
  function automatic logic region_of(input logic [AXI_ADDR_W-7:0] beat, input logic slot);
    return beat[AXI_ADDR_W-7:REGION_HI-5] == '0
           && beat[REGION_HI-6:REGION_LO-6] == slot_base[slot][REGION_HI-6:REGION_LO-6];
  endfunction

  // Entries of the response-kind FIFO, oldest first
  logic [MAX_OUT-1:0][2:0] bk_entry;
  logic [3:0] bk_count;
  logic [1:0][3:0] bk_cnt_data;
  logic [1:0][3:0] bk_cnt_fin;
  logic [1:0][3:0] bk_cnt_upd;
  logic [MAX_OUT-1:0][2:0] aw_entry;
  logic [3:0] awq_count;
  logic [1:0][3:0] awq_cnt;
  logic [2:0] rk_count;

  assign bk_count = 4'(u_env.u_dut.u_axi.u_resp_kind.count_r);
  assign awq_count = 4'(u_env.u_dut.u_wr.u_aw_fifo.count_r);

  logic bk_kind_bad;

  always_comb begin
    bk_kind_bad = 1'b0;
    for (int g = 0; g < 2; g++) begin
      bk_cnt_data[g] = '0;
      bk_cnt_fin[g] = '0;
      bk_cnt_upd[g] = '0;
      awq_cnt[g] = '0;
    end
    for (int i = 0; i < MAX_OUT; i++) begin
      bk_entry[i] = u_env.u_dut.u_axi.u_resp_kind.mem_r[3'(u_env.u_dut.u_axi.u_resp_kind.rd_ptr_r + 3'(i))];
      aw_entry[i] = {1'b0, u_env.u_dut.u_wr.u_aw_fifo.mem_r[3'(u_env.u_dut.u_wr.u_aw_fifo.rd_ptr_r + 3'(i))][0], 1'b0};
      if (4'(i) < bk_count) begin
        if (bk_entry[i][2:1] == 2'd3) bk_kind_bad = 1'b1;
        if (bk_entry[i][2:1] == KIND_DATA) bk_cnt_data[bk_entry[i][0]] += 1'b1;
        if (bk_entry[i][2:1] == KIND_FINAL) bk_cnt_fin[bk_entry[i][0]] += 1'b1;
        if (bk_entry[i][2:1] == KIND_UPD) bk_cnt_upd[bk_entry[i][0]] += 1'b1;
      end
      if (4'(i) < awq_count) awq_cnt[aw_entry[i][1]] += 1'b1;
    end
  end

  // Owners of the write bursts in the wrapper's FIFO against the slots in the response FIFO
  logic [MAX_OUT-1:0][SEQ_W-1:0] own_entry;
  logic [MAX_OUT-1:0] own_ok;
  logic [SLOTS-1:0][CNT_W-1:0] own_cnt;
  logic [SLOTS-1:0] own_cnt_ok;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) own_cnt[k] = '0;
    for (int i = 0; i < MAX_OUT; i++) begin
      own_entry[i] = aw_fifo_r[3'(aw_rd_r + 3'(i))];
      own_ok[i] = 1'b1;
      if (CNT_W'(i) < aw_open_r) begin
        own_ok[i] = own_entry[i][0] == bk_entry[i][0]
                    && ((tb_vld_r[0] && own_entry[i] == tb_seq_r[0])
                        || (tb_vld_r[1] && own_entry[i] == tb_seq_r[1]));
        for (int k = 0; k < SLOTS; k++) begin
          if (own_entry[i] == tb_seq_r[k]) own_cnt[k] += 1'b1;
        end
      end
    end
    for (int k = 0; k < SLOTS; k++) own_cnt_ok[k] = !tb_vld_r[k] || own_cnt[k] == tb_wr_open_r[k];
  end

  // Tail of the response FIFO is the burst on the AW channel
  logic [2:0] bk_tail;
  logic [2:0] rk_tail;

  assign bk_tail = bk_entry[3'(aw_open_r)];
  logic [1:0] rk_head;
  assign rk_head = u_env.u_dut.u_axi.u_read_kind.mem_r[u_env.u_dut.u_axi.u_read_kind.rd_ptr_r];
  assign rk_tail = u_env.u_dut.u_axi.u_read_kind.mem_r[3'(u_env.u_dut.u_axi.u_read_kind.rd_ptr_r + 3'(ar_open_r))];

  // Soft reset
  a_srst_state:
  assert property (@(posedge i_clk) !armed
    || (u_env.u_srst.quiesce_r == (2'(u_env.u_srst.state_r) != SRST_IDLE)
        && u_env.u_srst.clear_r == (2'(u_env.u_srst.state_r) == SRST_CLEAR)));
  a_srst_idle :
  assert property (@(posedge i_clk) !armed || 2'(u_env.u_srst.state_r) != SRST_CLEAR
    || (u_env.u_dut.u_axi.rd_out_r == '0 && u_env.u_dut.u_axi.wr_out_r == '0 && wl_open_r == '0));

  // Burst counts
  a_rd_count :
  assert property (@(posedge i_clk) !armed
    || (32'(u_env.u_dut.u_axi.rd_out_r) == 32'(ar_open_r) + 32'(u_env.u_dut.u_axi.ar_valid_r)
        && u_env.u_dut.u_axi.rd_out_r <= 4'(MAX_OUT) && 4'(u_env.u_dut.u_axi.u_read_kind.count_r) == u_env.u_dut.u_axi.rd_out_r
        && u_env.u_dut.u_axi.u_read_kind.wr_ptr_r == 3'(u_env.u_dut.u_axi.u_read_kind.rd_ptr_r + 3'(u_env.u_dut.u_axi.rd_out_r))
        && ar_wr_r == 3'(ar_rd_r + 3'(ar_open_r)) && (ar_open_r != '0 || r_beat_r == '0)));
  a_wr_count :
  assert property (@(posedge i_clk) !armed
    || (32'(u_env.u_dut.u_axi.wr_out_r) == 32'(aw_open_r) + 32'(u_env.u_dut.u_axi.aw_valid_r)
        && u_env.u_dut.u_axi.wr_out_r <= 4'(MAX_OUT) && bk_count == u_env.u_dut.u_axi.wr_out_r
        && u_env.u_dut.u_axi.u_resp_kind.wr_ptr_r == 3'(u_env.u_dut.u_axi.u_resp_kind.rd_ptr_r + 3'(bk_count))
        && aw_wr_r == 3'(aw_rd_r + 3'(aw_open_r))));
  a_awq_ptr :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed
    || (awq_count <= 4'd8
        && u_env.u_dut.u_wr.u_aw_fifo.wr_ptr_r == 3'(u_env.u_dut.u_wr.u_aw_fifo.rd_ptr_r + 3'(awq_count))));

  // Write data still to come for granted bursts
  logic [4:0] wq_count;
  logic [4:0] wq_data_cnt;
  logic [2:0] out_count;
  logic [2:0] out_last_cnt;

  assign wq_count = 5'(u_env.u_dut.u_wr.u_wq_fifo.count_r);
  assign out_count = 3'(u_env.u_dut.u_wr.u_out_fifo.count_r);

  always_comb begin
    wq_data_cnt = '0;
    out_last_cnt = '0;
    for (int i = 0; i < 16; i++) begin
      logic [14:0] entry;
      entry = u_env.u_dut.u_wr.u_wq_fifo.mem_r[4'(u_env.u_dut.u_wr.u_wq_fifo.rd_ptr_r+4'(i))];
      if (5'(i) < wq_count && !entry[13]) wq_data_cnt += 1'b1;
    end
    for (int i = 0; i < 4; i++) begin
      logic [AXI_DATA_W:0] beat;
      beat = u_env.u_dut.u_wr.u_out_fifo.mem_r[2'(u_env.u_dut.u_wr.u_out_fifo.rd_ptr_r+2'(i))];
      if (3'(i) < out_count && beat[AXI_DATA_W]) out_last_cnt += 1'b1;
    end
  end

  a_w_pending :
  assert property (@(posedge i_clk) !armed
    || (32'(u_env.u_dut.u_axi.wr_out_r) == 32'(wl_open_r) + 32'(wq_data_cnt) + 32'(out_last_cnt)
                               + 32'(u_env.u_dut.u_wr.rd_inflight_r && u_env.u_dut.u_wr.rd_last_r)
        && wq_count <= 5'd16 && 32'(out_count) + 32'(u_env.u_dut.u_wr.rd_inflight_r) <= 4
        && u_env.u_dut.u_wr.u_wq_fifo.wr_ptr_r == 4'(u_env.u_dut.u_wr.u_wq_fifo.rd_ptr_r + 4'(wq_count))
        && u_env.u_dut.u_wr.u_out_fifo.wr_ptr_r == 2'(u_env.u_dut.u_wr.u_out_fifo.rd_ptr_r + 2'(out_count))));

  // Transport blocks against slots
  a_slot_count :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed
    || (tb_count_r == CNT_W'(slot_valid[0]) + CNT_W'(slot_valid[1])
        && alloc_ptr == seq_r[0]
        && (tb_count_r == '0 || (tb_vld_r[0] && tb_seq_r[0][0] == done_ptr && slot_valid[done_ptr]))
        && (tb_count_r != CNT_W'(1) || (!tb_vld_r[1] && seq_r == tb_seq_r[0] + 1'b1))
        && (tb_count_r != CNT_W'(2) || (tb_vld_r[1] && seq_r == tb_seq_r[1] + 1'b1
                                         && tb_seq_r[1] == tb_seq_r[0] + 1'b1))
        && (tb_count_r != '0 || (!tb_vld_r[0] && !tb_vld_r[1] && done_ptr == alloc_ptr))));

  logic [SLOTS-1:0] entry_ok;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      logic sl;
      sl = tb_seq_r[k][0];
      entry_ok[k] = !tb_vld_r[k]
        || (slot_tag[sl] == tb_tag_r[k] && slot_harq[sl] == tb_harq_r[k]
            && (!tb_harq_r[k]
                || (slot_base[sl][AXI_ADDR_W-7:REGION_HI-5] == '0
                    && slot_base[sl][REGION_HI-6:0] == tb_addr_r[k]
                    && !slot_base[sl][16]
                    && (!slot_settled[sl]
                        || slot_base_inc[sl] == slot_base[sl][AXI_ADDR_W-7:16] + 1'b1))));
    end
  end

  a_entries :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || (&entry_ok && &own_ok && &own_cnt_ok
    && (tb_vld_r != 2'b11 || tb_harq_r != 2'b11 || tb_addr_r[0] == tb_addr_r[1]
        || tb_addr_r[0][REGION_HI:REGION_LO] != tb_addr_r[1][REGION_HI:REGION_LO])));
  a_settled :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed
    || ((slot_settled & ~slot_valid) == '0
        && (slot_hdr_done & ~slot_settled) == '0
        && (!u_env.u_dut.u_hdr_rd.hdr_req_r || slot_settled[u_env.u_dut.u_hdr_rd.hdr_slot_r])));

  // Per-slot write bookkeeping matches the bursts in flight
  logic [1:0] slot_book_ok;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      slot_book_ok[g] = slot_pend[g] == 16'(awq_cnt[g]) + 16'(bk_cnt_data[g])
                        && slot_fin_out[g] == bk_cnt_fin[g]
                        && bk_cnt_upd[g] == 4'(slot_upd[g] == STEP_OUT)
                        && (slot_valid[g] || (slot_pend[g] == '0 && slot_fin_out[g] == '0
                                              && slot_upd[g] == STEP_NONE))
                        && ((slot_valid[g] && slot_harq[g])
                            || (slot_pend[g] == '0 && slot_fin_out[g] == '0
                                && slot_upd[g] == STEP_NONE))
                        && (slot_upd[g] == STEP_NONE || slot_hdr_done[g]);
    end
  end

  a_slot_book :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || (&slot_book_ok && !bk_kind_bad));

  // Addresses on the way to the AR and AW channels
  a_aw_region :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || !u_env.u_dut.u_axi.aw_valid_r
    || (slot_valid[bk_tail[0]] && slot_harq[bk_tail[0]] && region_of(
      u_env.u_dut.u_axi.aw_beat_r, bk_tail[0]
  )));
  a_hw_region :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || !u_env.u_dut.u_commit.hw_req_r
    || (slot_valid[u_env.u_dut.u_commit.hw_slot_r] && slot_harq[u_env.u_dut.u_commit.hw_slot_r]
        && slot_hdr_done[u_env.u_dut.u_commit.hw_slot_r]
        && region_of(
      u_env.u_dut.u_commit.hw_beat_r, u_env.u_dut.u_commit.hw_slot_r
  )));
  a_hr_region :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || !u_env.u_dut.u_hdr_rd.hdr_req_r
    || (slot_valid[u_env.u_dut.u_hdr_rd.hdr_slot_r] && slot_harq[u_env.u_dut.u_hdr_rd.hdr_slot_r]
        && region_of(
      u_env.u_dut.u_hdr_rd.hdr_rd_beat_r, u_env.u_dut.u_hdr_rd.hdr_slot_r
  )));

  // Busy rule: the younger of two blocks on one buffer has not started
  logic [1:0][3:0] rk_cnt;
  logic young;
  logic [MAX_OUT-1:0] rk_ok;
  logic shared;

  always_comb begin
    rk_cnt[0] = '0;
    rk_cnt[1] = '0;
    for (int i = 0; i < MAX_OUT; i++) begin
      logic [1:0] entry;
      entry = u_env.u_dut.u_axi.u_read_kind.mem_r[3'(u_env.u_dut.u_axi.u_read_kind.rd_ptr_r + 3'(i))];
      rk_ok[i] = 1'b1;
      if (4'(i) < 4'(u_env.u_dut.u_axi.rd_out_r)) begin
        if (entry[1]) rk_cnt[entry[0]] += 1'b1;
        rk_ok[i] = !entry[1]
                   || (slot_valid[entry[0]] && slot_harq[entry[0]] && slot_settled[entry[0]]
                       && !slot_hdr_done[entry[0]] && entry[0] == u_env.u_dut.u_hdr_rd.hdr_ptr_r);
      end
    end
  end

  a_rk_entries :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || &rk_ok);

  assign young = !done_ptr;
  assign shared = tb_count_r == CNT_W'(2) && tb_harq_r == 2'b11 && tb_addr_r[0] == tb_addr_r[1];

  a_busy:
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || !shared
    || (!slot_hdr_done[young] && slot_hdr_issued[young] == '0 && rk_cnt[young] == '0
        && !(u_env.u_dut.u_hdr_rd.hdr_req_r && u_env.u_dut.u_hdr_rd.hdr_slot_r == young)));

  // Nothing of a slot moves before its header read is done
  logic [1:0] slot_quiet_ok;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      slot_quiet_ok[g] = slot_hdr_done[g]
        || (slot_upd[g] == STEP_NONE && slot_pend[g] == '0 && slot_fin_out[g] == '0
            && u_env.u_dut.u_commit.fin_issued_r[g] == '0 && !slot_cmb_done[g]
            && !(u_env.u_dut.u_commit.hw_req_r && u_env.u_dut.u_commit.hw_slot_r == 1'(g)));
    end
  end

  a_slot_quiet :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || &slot_quiet_ok);

  // Write pipeline from the combine to the write buffer, oldest item first
  localparam int unsigned ITEMS = 4;
  logic [ITEMS-1:0] item_vld;
  logic [ITEMS-1:0] item_slot;
  logic [ITEMS-1:0] item_marker;
  logic comb_busy;
  logic comb_slot;
  logic [ITEMS-1:0] item_ok;

  assign item_vld = {u_env.u_dut.u_comb.u_wr_skid.skid_valid_r, u_env.u_dut.u_comb.u_wr_skid.out_valid_r,
                     u_env.u_dut.u_pack.flush_r, u_env.u_dut.u_pack.out_valid_r};
  assign item_slot = {u_env.u_dut.u_comb.u_wr_skid.skid_data_r[1], u_env.u_dut.u_comb.u_wr_skid.out_data_r[1],
                      u_env.u_dut.u_pack.flush_slot_r, u_env.u_dut.u_pack.out_slot_r};
  assign item_marker = {u_env.u_dut.u_comb.u_wr_skid.skid_data_r[0], u_env.u_dut.u_comb.u_wr_skid.out_data_r[0],
                        1'b0, u_env.u_dut.u_pack.out_marker_r};
  assign comb_busy = u_env.u_dut.u_seq.cmb_busy_r;
  assign comb_slot = u_env.u_dut.u_seq.cmb_ptr_r;

  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      item_ok[i] = !item_vld[i]
        || (slot_valid[item_slot[i]] && slot_harq[item_slot[i]] && slot_hdr_done[item_slot[i]]
            && !slot_cmb_done[item_slot[i]]
            && (u_env.u_dut.u_seq.cmb_passed_r[item_slot[i]] || (comb_busy && comb_slot == item_slot[i]))
            && (!item_marker[i] || u_env.u_dut.u_seq.cmb_passed_r[item_slot[i]]));
      // A marker has nothing of its slot behind it
      if (item_vld[i] && item_marker[i]) begin
        if (comb_busy && comb_slot == item_slot[i]) item_ok[i] = 1'b0;
        for (int j = i + 1; j < ITEMS; j++) begin
          if (item_vld[j] && item_slot[j] == item_slot[i]) item_ok[i] = 1'b0;
        end
      end
    end
  end

  a_items :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || &item_ok);
  a_comb :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed
    || ((2'(u_env.u_dut.u_comb.state_r) != COMB_IDLE) == comb_busy
        && (!comb_busy
            || (u_env.u_dut.u_comb.slot_r == comb_slot && slot_valid[comb_slot]
                && slot_hdr_done[comb_slot] && !slot_cmb_done[comb_slot]
                && !u_env.u_dut.desc_err_r[comb_slot]
                && u_env.u_dut.u_comb.harq_en_r == u_env.u_dut.harq_en_r[comb_slot]
                && (2'(u_env.u_dut.u_comb.state_r) != 2'd3 || u_env.u_dut.u_comb.harq_en_r)))));

  // Stage pointers follow the oldest slot and the stages it has passed
  logic [1:0] cmb_passed;

  assign cmb_passed = u_env.u_dut.u_seq.cmb_passed_r;

  a_stages :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed
    || (u_env.u_dut.u_seq.cmb_ptr_r == (done_ptr ^ cmb_passed[0] ^ cmb_passed[1])
        && u_env.u_dut.u_hdr_rd.hdr_ptr_r == (done_ptr ^ slot_hdr_done[0] ^ slot_hdr_done[1])
        && (cmb_passed & ~slot_valid) == '0
        && (slot_cmb_done & ~cmb_passed) == '0
        && (cmb_passed & ~slot_hdr_done) == '0
        && (!cmb_passed[!done_ptr] || cmb_passed[done_ptr])
        && (!slot_hdr_done[!done_ptr] || slot_hdr_done[done_ptr])
        && (!comb_busy || !cmb_passed[comb_slot])));

  // Header beats issued, received and still to come
  logic [1:0][8:0] hdr_out;
  logic [1:0] hdr_ok;
  logic [MAX_OUT-1:0] ar_len_ok;

  always_comb begin
    hdr_out[0] = '0;
    hdr_out[1] = '0;
    for (int i = 0; i < MAX_OUT; i++) begin
      logic [1:0] entry;
      logic [4:0] len;
      entry = u_env.u_dut.u_axi.u_read_kind.mem_r[3'(u_env.u_dut.u_axi.u_read_kind.rd_ptr_r + 3'(i))];
      len = ar_len_r[3'(ar_rd_r + 3'(i))];
      ar_len_ok[i] = CNT_W'(i) >= ar_open_r || !entry[1]
                     || (len != '0 && len <= 5'd16 && (i != 0 || r_beat_r < len));
      if (CNT_W'(i) < ar_open_r && entry[1]) hdr_out[entry[0]] += 9'(len);
    end
    if (ar_open_r != '0 && rk_head[1]) hdr_out[rk_head[0]] -= 9'(r_beat_r);
    if (u_env.u_dut.u_axi.ar_valid_r && rk_tail[1]) hdr_out[rk_tail[0]] += 9'(u_env.u_dut.u_axi.ar_len_r);
    for (int g = 0; g < 2; g++) begin
      logic [5:0] beats;
      logic [5:0] issued;
      logic [5:0] rcv;
      beats = u_env.u_dut.hdr_beats_r[g];
      issued = u_env.u_dut.u_hdr_rd.hdr_issued_r[g];
      rcv = u_env.u_dut.u_hdr_rd.hdr_rcv_r[g];
      hdr_ok[g] = (slot_valid[g] && slot_harq[g])
        ? (beats >= 6'd2 && beats <= 6'd40 && rcv <= issued && issued <= beats
           && 9'(issued - rcv) == hdr_out[g]
           && (!slot_hdr_done[g] || (rcv == beats && issued == beats))
           && (slot_hdr_done[g] || rcv != beats))
        : (issued == '0 && rcv == '0 && hdr_out[g] == '0);
    end
  end

  a_headers :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || &hdr_ok && &ar_len_ok
    && (!u_env.u_dut.u_hdr_rd.hdr_req_r
        || (u_env.u_dut.u_hdr_rd.hdr_slot_r == u_env.u_dut.u_hdr_rd.hdr_ptr_r && !slot_hdr_done[u_env.u_dut.u_hdr_rd.hdr_slot_r]
            && u_env.u_dut.u_hdr_rd.hdr_rd_len_r != '0 && u_env.u_dut.u_hdr_rd.hdr_rd_len_r <= 5'd16
            && 7'(slot_hdr_issued[u_env.u_dut.u_hdr_rd.hdr_slot_r]) + 7'(u_env.u_dut.u_hdr_rd.hdr_rd_len_r)
               <= 7'(slot_hdr_beats[u_env.u_dut.u_hdr_rd.hdr_slot_r])))
    && (!u_env.u_dut.u_axi.ar_valid_r || !rk_tail[1]
        || (u_env.u_dut.u_axi.ar_len_r != '0 && u_env.u_dut.u_axi.ar_len_r <= 5'd16)));

  // Header writes: UPDATING once the header is read, then maps and VALID once the data is answered
  localparam logic [1:0] STEP_OK = 2'd2;
  localparam logic [1:0] STEP_ERR = 2'd3;
  logic [1:0][5:0] slot_fin_issued;
  logic [1:0][5:0] slot_map_beats;
  logic [1:0][1:0] slot_commit;
  logic [1:0] fin_ok;
  logic wb_ready;

  for (genvar g = 0; g < 2; g++) begin : g_fin
    assign slot_fin_issued[g] = u_env.u_dut.u_commit.fin_issued_r[g];
    assign slot_map_beats[g] = u_env.u_dut.map_beats_r[g];
    assign slot_commit[g] = u_env.u_dut.u_commit.commit_r[g];
  end

  assign wb_ready = slot_valid[done_ptr] && slot_harq[done_ptr] && slot_upd[done_ptr] == STEP_OK
                    && slot_cmb_done[done_ptr] && slot_pend[done_ptr] == '0
                    && !u_env.u_dut.u_commit.wr_err_r[done_ptr];

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      fin_ok[g] = slot_fin_issued[g] <= slot_map_beats[g]
        && (!(slot_valid[g] && slot_harq[g])
            || (slot_map_beats[g] != '0 && slot_map_beats[g] <= 6'd38))
        && ((slot_fin_issued[g] == '0 && slot_commit[g] == STEP_NONE && slot_fin_out[g] == '0)
            || (1'(g) == done_ptr && wb_ready))
        && (slot_commit[g] == STEP_NONE
            || (slot_fin_issued[g] == slot_map_beats[g]
                && (slot_commit[g] == STEP_ERR) == u_env.u_dut.u_commit.fin_err_r[g]
                && slot_fin_out[g] == 4'(slot_commit[g] == STEP_OUT)));
    end
  end

  a_hdr_writes :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed
    || (&fin_ok
        && !(u_env.u_dut.u_commit.hw_map_r && u_env.u_dut.u_commit.hw_commit_r)
        && (!u_env.u_dut.u_commit.hw_req_r || !(u_env.u_dut.u_commit.hw_map_r || u_env.u_dut.u_commit.hw_commit_r)
            || (u_env.u_dut.u_commit.hw_slot_r == done_ptr && !u_env.u_dut.u_commit.done_valid_r && wb_ready))
        && (!u_env.u_dut.u_commit.hw_req_r || !u_env.u_dut.u_commit.hw_map_r
            || (u_env.u_dut.u_commit.hw_len_r != '0
                && 7'(slot_fin_issued[done_ptr]) + 7'(u_env.u_dut.u_commit.hw_len_r)
                   <= 7'(slot_map_beats[done_ptr])))
        && (!u_env.u_dut.u_commit.hw_req_r || !u_env.u_dut.u_commit.hw_commit_r
            || (slot_fin_issued[done_ptr] == slot_map_beats[done_ptr] && slot_fin_out[done_ptr] == '0
                && !u_env.u_dut.u_commit.fin_err_r[done_ptr] && slot_commit[done_ptr] == STEP_NONE
                && u_env.u_dut.u_commit.hw_len_r == 5'd1))
        && (!u_env.u_dut.u_commit.hw_req_r || u_env.u_dut.u_commit.hw_map_r || u_env.u_dut.u_commit.hw_commit_r
            || (slot_upd[u_env.u_dut.u_commit.hw_slot_r] == STEP_NONE && u_env.u_dut.u_commit.hw_len_r == 5'd1))
        && (!u_env.u_dut.u_commit.done_valid_r || !slot_harq[done_ptr] || slot_upd[done_ptr] != STEP_OK
            || u_env.u_dut.u_commit.wr_err_r[done_ptr]
            || (slot_fin_issued[done_ptr] == slot_map_beats[done_ptr] && slot_fin_out[done_ptr] == '0
                && (u_env.u_dut.u_commit.fin_err_r[done_ptr] || slot_commit[done_ptr] == STEP_OK)))));

  // The outcome register
  a_done_reg :
  assert property (@(posedge i_clk) !CHECK_DONE || !armed || !u_env.u_dut.u_commit.done_valid_r
    || (slot_valid[done_ptr] && u_env.u_dut.u_commit.done_r.tag == slot_tag[done_ptr]
        && slot_cmb_done[done_ptr]
        && (!slot_harq[done_ptr]
            || (slot_pend[done_ptr] == '0 && slot_fin_out[done_ptr] == '0
                && slot_upd[done_ptr] != STEP_OUT && slot_upd[done_ptr] != STEP_NONE))));

  // Eight bursts outstanding in each direction are reachable
  c_rd_full :
  cover property (@(posedge i_clk) armed && i_rst_n && ar_open_r == CNT_W'(MAX_OUT));
  c_wr_full :
  cover property (@(posedge i_clk) armed && i_rst_n && aw_open_r == CNT_W'(MAX_OUT));

endmodule
