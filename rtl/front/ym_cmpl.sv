// Completion assembly and write

module ym_cmpl
  import ym_pkg::*;
#(
  parameter int unsigned TB_DEPTH = 8,
  parameter int unsigned MAX_WRITES = 4,
  localparam int unsigned TB_CNT_W = $clog2(TB_DEPTH + 1)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,

  input  logic i_info_valid,
  output logic o_info_ready,
  input  logic [TAG_W-1:0] i_info_tag,
  input  logic [63:0] i_info_cookie,
  input  logic [CB_IDX_W-1:0] i_info_num_cb,
  input  logic i_info_desc_err,
  input  logic i_info_harq_acc_err,
  input  logic i_info_soft,

  input  logic i_ing_done_valid,
  output logic o_ing_done_ready,
  input  ym_tb_done_t i_ing_done,
  input  logic i_harq_done_valid,
  output logic o_harq_done_ready,
  input  ym_tb_done_t i_harq_done,
  input  logic i_out_done_valid,
  output logic o_out_done_ready,
  input  ym_tb_done_t i_out_done,
  input  logic i_soft_done_valid,
  output logic o_soft_done_ready,
  input  ym_tb_done_t i_soft_done,
  input  logic i_cb_status_valid,
  output logic o_cb_status_ready,
  input  ym_cb_status_t i_cb_status,

  input  logic [AXI_ADDR_W-1:0] i_cmpl_base,
  input  logic [16:0] i_cmpl_size,
  input  logic [15:0] i_cmpl_cons,
  output logic [15:0] o_cmpl_prod,

  output logic o_cmpl_awvalid,
  input  logic i_cmpl_awready,
  output logic [AXI_ADDR_W-1:0] o_cmpl_awaddr,
  output logic [AXI_LEN_W-1:0] o_cmpl_awlen,
  output logic o_cmpl_wvalid,
  input  logic i_cmpl_wready,
  output logic [AXI_DATA_W-1:0] o_cmpl_wdata,
  output logic [AXI_STRB_W-1:0] o_cmpl_wstrb,
  output logic o_cmpl_wlast,
  input  logic i_cmpl_bvalid,
  output logic o_cmpl_bready,
  input  logic [1:0] i_cmpl_bresp,

  output logic o_done_event,
  output logic o_write_err_event,
  output logic o_desc_err_event,
  output logic o_len_err_event,
  output logic o_harq_err_event,
  output logic o_out_err_event,
  output logic o_harq_acc_err_event,
  output logic o_deadline_event,
  output logic o_budget_stop_event,
  output logic o_idle,
  output logic [TB_CNT_W-1:0] o_tb_count
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned STATUS_WORDS = 4;
  localparam int unsigned RAM_DEPTH = SLOTS * STATUS_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned W_DEPTH = CMPL_BEATS;
  localparam int unsigned W_CNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned HEADER_W = 8 * (CMPL_END_TIME_BYTE + TIME_W / 8);
  localparam int unsigned STOP_BIT = 8 * (CMPL_STOP_BYTE - (CMPL_BEATS - 1) * AXI_STRB_W);
  localparam int unsigned FLAG_W = 6;
  localparam int unsigned DONE_W = $bits(ym_tb_done_t);
  localparam int unsigned WRITE_CNT_W = $clog2(MAX_WRITES + 1);

  typedef struct packed {
    logic not_run;
    logic harq_acc_err;
    logic soft_en;
    logic [TAG_W-1:0] tag;
    logic [63:0] cookie;
    logic [CB_IDX_W-1:0] num_cb;
    logic desc_err;
  } info_t;

  typedef enum logic [1:0] {
    BEAT_ZERO,
    BEAT_HEADER,
    BEAT_STATUS
  } beat_kind_t;

  logic up_r;

  info_t info_in;
  info_t info;
  logic info_valid;
  logic info_pop;
  logic [TB_CNT_W-1:0] info_count;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the output unit's report carries a transport-block CRC verdict
  ym_tb_done_t ing_done;
  ym_tb_done_t harq_done;
  ym_tb_done_t soft_done;
  /* verilator lint_on UNUSEDSIGNAL */
  ym_tb_done_t out_done;
  logic ing_valid;
  logic harq_valid;
  logic out_valid;
  logic soft_valid;
  logic ing_fifo_ready;
  logic harq_fifo_ready;
  logic out_fifo_ready;
  logic soft_fifo_ready;

  // Status slot state
  logic wslot_r;
  logic rslot_r;
  logic [SLOTS-1:0] slot_full_r;
  logic [CB_IDX_W-1:0] wcount_r;
  logic [AXI_DATA_W-1:0] stage_r;
  logic [15:0] iter_sum_r [SLOTS];
  logic [SLOTS-1:0] all_ok_r;
  logic [CB_IDX_W-1:0] slot_count_r [SLOTS];
  logic [SLOTS-1:0] miss_r;
  logic [TIME_W-1:0] end_time_r [SLOTS];
  logic [MAX_CB-1:0] stop_r [SLOTS];
  logic [MAX_CB-1:0] stop_merged;

  logic status_take;
  logic [AXI_DATA_W-1:0] stage_merged;
  logic [7:0] status_byte;
  logic status_flush;

  // Write issue state
  logic head_ready;
  logic issue;
  logic response;
  /* verilator lint_off UNUSEDSIGNAL */
  // Ring state that the proofs and cover points probe by name
  logic [15:0] iidx_next;
  logic [WRITE_CNT_W-1:0] writes_r;
  logic awvalid_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] flags;
  logic [HEADER_W-1:0] header;

  // Beat generation state
  logic job_busy_r;
  logic [1:0] job_beat_r;
  logic [1:0] job_words_r;
  logic job_slot_r;
  logic job_uses_slot_r;
  logic [HEADER_W-1:0] job_header_r;
  logic gen_valid_r;
  beat_kind_t gen_kind_r;
  logic gen_last_r;
  logic [MAX_CB-1:0] gen_stop_r;
  logic gen_step;
  logic gen_read;
  beat_kind_t gen_kind;
  logic [AXI_DATA_W-1:0] ram_rdata;
  logic [AXI_DATA_W-1:0] gen_data;
  logic [W_CNT_W-1:0] w_fifo_count;

  logic [FLAG_W-1:0] issued_flags;
  logic [FLAG_W-1:0] posted_flags;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
    end else begin
      up_r <= 1'b1;
    end
  end

  // Queue the transport blocks in flight
  assign info_in.tag = i_info_tag;
  assign info_in.cookie = i_info_cookie;
  assign info_in.num_cb = (i_info_desc_err || i_info_harq_acc_err) ? '0 : i_info_num_cb;
  assign info_in.desc_err = i_info_desc_err;
  assign info_in.harq_acc_err = i_info_harq_acc_err;
  assign info_in.not_run = i_info_desc_err || i_info_harq_acc_err;
  assign info_in.soft_en = i_info_soft && !(i_info_desc_err || i_info_harq_acc_err);

  ym_fifo #(
    .WIDTH($bits(info_t)),
    .DEPTH(TB_DEPTH)
  ) u_info_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_info_valid),
    .o_ready(o_info_ready),
    .i_data(info_in),
    .o_valid(info_valid),
    .i_ready(info_pop),
    .o_data(info),
    .o_count(info_count)
  );

  // Queue the unit reports; each holds as many entries as blocks can be in flight
  /* verilator lint_off PINCONNECTEMPTY */
  // The occupancy of the report queues is not needed, because the info queue bounds them
  ym_fifo #(
    .WIDTH(DONE_W),
    .DEPTH(TB_DEPTH)
  ) u_ing_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_ing_done_valid && up_r),
    .o_ready(ing_fifo_ready),
    .i_data(i_ing_done),
    .o_valid(ing_valid),
    .i_ready(info_pop),
    .o_data(ing_done),
    .o_count()
  );

  ym_fifo #(
    .WIDTH(DONE_W),
    .DEPTH(TB_DEPTH)
  ) u_harq_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_harq_done_valid && up_r),
    .o_ready(harq_fifo_ready),
    .i_data(i_harq_done),
    .o_valid(harq_valid),
    .i_ready(info_pop),
    .o_data(harq_done),
    .o_count()
  );

  ym_fifo #(
    .WIDTH(DONE_W),
    .DEPTH(TB_DEPTH)
  ) u_out_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_out_done_valid && up_r),
    .o_ready(out_fifo_ready),
    .i_data(i_out_done),
    .o_valid(out_valid),
    .i_ready(info_pop),
    .o_data(out_done),
    .o_count()
  );

  // Only soft_en jobs report here, so the queue pops with such a job alone
  ym_fifo #(
    .WIDTH(DONE_W),
    .DEPTH(TB_DEPTH)
  ) u_soft_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_soft_done_valid && up_r),
    .o_ready(soft_fifo_ready),
    .i_data(i_soft_done),
    .o_valid(soft_valid),
    .i_ready(info_pop && info.soft_en),
    .o_data(soft_done),
    .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_ing_done_ready = up_r && !i_srst_clear && ing_fifo_ready;
  assign o_harq_done_ready = up_r && !i_srst_clear && harq_fifo_ready;
  assign o_out_done_ready = up_r && !i_srst_clear && out_fifo_ready;
  assign o_soft_done_ready = up_r && !i_srst_clear && soft_fifo_ready;

  // Collect block status bytes into 64-byte words of the current slot
  assign o_cb_status_ready = up_r && !i_srst_clear && !slot_full_r[wslot_r];
  assign status_take = i_cb_status_valid && o_cb_status_ready;
  assign status_byte = {i_cb_status.crc_ok, i_cb_status.iters};
  assign status_flush = (i_cb_status.cb_idx[5:0] == 6'd63) || i_cb_status.cb_last;

  always_comb begin
    stage_merged = stage_r;
    stage_merged[8*i_cb_status.cb_idx[5:0]+:8] = status_byte;
  end

  // Start the budget-stop bits afresh at the first block of a transport block
  always_comb begin
    stop_merged = (wcount_r == '0) ? '0 : stop_r[wslot_r];
    if (32'(i_cb_status.cb_idx) < MAX_CB) stop_merged[i_cb_status.cb_idx] = i_cb_status.budget_stop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      wslot_r <= 1'b0;
      wcount_r <= '0;
      stage_r <= '0;
      all_ok_r <= '0;
      miss_r <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        iter_sum_r[s] <= '0;
        slot_count_r[s] <= '0;
        end_time_r[s] <= '0;
        stop_r[s] <= '0;
      end
    end else if (status_take) begin
      stage_r <= status_flush ? '0 : stage_merged;
      slot_count_r[wslot_r] <= wcount_r + 1'b1;
      stop_r[wslot_r] <= stop_merged;
      if (wcount_r == '0) begin
        iter_sum_r[wslot_r] <= 16'(i_cb_status.iters);
        all_ok_r[wslot_r] <= i_cb_status.crc_ok;
        miss_r[wslot_r] <= i_cb_status.late;
      end else begin
        iter_sum_r[wslot_r] <= iter_sum_r[wslot_r] + 16'(i_cb_status.iters);
        all_ok_r[wslot_r] <= all_ok_r[wslot_r] && i_cb_status.crc_ok;
        miss_r[wslot_r] <= miss_r[wslot_r] || i_cb_status.late;
      end
      if (i_cb_status.cb_last) begin
        end_time_r[wslot_r] <= i_cb_status.end_time;
        wcount_r <= '0;
        wslot_r <= !wslot_r;
      end else begin
        wcount_r <= wcount_r + 1'b1;
      end
    end
  end

  ym_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(RAM_DEPTH)
  ) u_status_ram (
    .i_clk(i_clk),
    .i_we(status_take && status_flush),
    .i_waddr({wslot_r, i_cb_status.cb_idx[7:6]}),
    .i_wdata(stage_merged),
    .i_re(gen_read),
    .i_raddr(RAM_ADDR_W'({job_slot_r, job_beat_r - 2'd1})),
    .o_rdata(ram_rdata)
  );

  // Decide whether the head transport block can be written
  assign head_ready = info_valid && ing_valid && harq_valid && out_valid
                   && (!info.soft_en || soft_valid) && (info.not_run || slot_full_r[rslot_r]);
  assign info_pop = issue;

  // Form the first beat of the entry
  always_comb begin
    flags = '0;
    flags[CST_DESC_ERR] = info.desc_err;
    if (!info.not_run) begin
      flags[CST_LEN_ERR] = ing_done.err;
      flags[CST_HARQ_ERR] = harq_done.err;
      flags[CST_OUT_ERR] = out_done.err;
      flags[CST_TB_CRC_OK] = out_done.tb_crc_ok;
      flags[CST_ALL_CB_OK] = all_ok_r[rslot_r];
      flags[CST_DEADLINE_MISS] = miss_r[rslot_r];
      flags[CST_SOFT_ERR] = info.soft_en && soft_done.err;
    end
    header = '0;
    header[15:0] = info.tag;
    header[23:16] = flags;
    header[31:24] = info.num_cb;
    header[47:32] = info.not_run ? 16'd0 : iter_sum_r[rslot_r];
    header[8*CMPL_HARQ_ACC_BYTE] = info.harq_acc_err;
    header[127:64] = info.cookie;
    header[8*CMPL_END_TIME_BYTE+:TIME_W] = info.not_run ? '0 : end_time_r[rslot_r];
  end

  // Step to the next status slot at each entry that uses one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      rslot_r <= 1'b0;
    end else if (issue && !info.not_run) begin
      rslot_r <= !rslot_r;
    end
  end

  // Hold the error flags of each issued entry until CMPL_PROD passes it. A soft write error
  // counts with the output write errors, once per entry.
  assign issued_flags = {
    info.harq_acc_err,
    !info.not_run && miss_r[rslot_r],
    info.desc_err,
    !info.not_run && ing_done.err,
    !info.not_run && harq_done.err,
    !info.not_run && (out_done.err || (info.soft_en && soft_done.err))
  };

  // Walk the four beats of the entry, reading status words one cycle ahead
  assign gen_step = job_busy_r && (32'(w_fifo_count) + 32'(gen_valid_r) < W_DEPTH);

  always_comb begin
    if (job_beat_r == 2'd0) gen_kind = BEAT_HEADER;
    else if (job_beat_r <= job_words_r) gen_kind = BEAT_STATUS;
    else gen_kind = BEAT_ZERO;
  end

  assign gen_read = gen_step && (gen_kind == BEAT_STATUS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      job_busy_r <= 1'b0;
      job_beat_r <= '0;
      gen_valid_r <= 1'b0;
      slot_full_r <= '0;
    end else begin
      gen_valid_r <= gen_step;

      if (issue) begin
        job_busy_r <= 1'b1;
        job_beat_r <= '0;
      end else if (gen_step) begin
        job_beat_r <= job_beat_r + 1'b1;
        if (job_beat_r == 2'(CMPL_BEATS - 1)) job_busy_r <= 1'b0;
      end

      // Mark a slot full at its last status and free it after its last read
      for (int s = 0; s < SLOTS; s++) begin
        if (status_take && i_cb_status.cb_last && wslot_r == 1'(s)) begin
          slot_full_r[s] <= 1'b1;
        end else if (gen_step && job_beat_r == 2'(CMPL_BEATS - 1) && job_uses_slot_r
                     && job_slot_r == 1'(s)) begin
          slot_full_r[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      job_header_r <= header;
      job_slot_r <= rslot_r;
      job_uses_slot_r <= !info.not_run;
      job_words_r <= info.not_run ? 2'd0 : 2'((9'(info.num_cb) + 9'd63) >> 6);
    end
    if (gen_step) begin
      gen_kind_r <= gen_kind;
      gen_last_r <= (job_beat_r == 2'(CMPL_BEATS - 1));
      gen_stop_r <= (job_beat_r == 2'(CMPL_BEATS - 1) && job_uses_slot_r) ? stop_r[job_slot_r] : '0;
    end
  end

  // Merge the budget-stop bits into the last beat
  always_comb begin
    case (gen_kind_r)
      BEAT_HEADER: gen_data = AXI_DATA_W'(job_header_r);
      BEAT_STATUS: gen_data = ram_rdata;
      default: gen_data = '0;
    endcase
    gen_data[STOP_BIT+:MAX_CB] = gen_data[STOP_BIT+:MAX_CB] | gen_stop_r;
  end

  // Write the entry into the ring
  ym_ring_wr #(
    .ENTRY_BYTES(CMPL_BYTES),
    .MAX_WRITES(MAX_WRITES),
    .FLAG_W(FLAG_W),
    .CLEAR_ADDR(1'b1)
  ) u_ring_wr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(i_srst_quiesce),
    .i_srst_clear(i_srst_clear),
    .i_base(i_cmpl_base),
    .i_size(i_cmpl_size),
    .i_cons(i_cmpl_cons),
    .o_prod(o_cmpl_prod),
    .i_entry_valid(head_ready),
    .i_fill_busy(job_busy_r || gen_valid_r),
    .o_issue(issue),
    .i_flags(issued_flags),
    .o_next_index(iidx_next),
    .o_writes(writes_r),
    .i_beat_valid(gen_valid_r),
    .i_beat_data(gen_data),
    .i_beat_last(gen_last_r),
    .o_beat_count(w_fifo_count),
    .o_awvalid(o_cmpl_awvalid),
    .i_awready(i_cmpl_awready),
    .o_awaddr(o_cmpl_awaddr),
    .o_awlen(o_cmpl_awlen),
    .o_wvalid(o_cmpl_wvalid),
    .i_wready(i_cmpl_wready),
    .o_wdata(o_cmpl_wdata),
    .o_wstrb(o_cmpl_wstrb),
    .o_wlast(o_cmpl_wlast),
    .i_bvalid(i_cmpl_bvalid),
    .o_bready(o_cmpl_bready),
    .i_bresp(i_cmpl_bresp),
    .o_done(response),
    .o_write_err(o_write_err_event),
    .o_flags(posted_flags),
    .o_idle(o_idle)
  );

  assign awvalid_r = o_cmpl_awvalid;

  // Report events in the cycle CMPL_PROD advances
  assign o_done_event = response;
  assign o_desc_err_event = response && posted_flags[3];
  assign o_len_err_event = response && posted_flags[2];
  assign o_harq_err_event = response && posted_flags[1];
  assign o_out_err_event = response && posted_flags[0];
  assign o_deadline_event = response && posted_flags[4];
  assign o_harq_acc_err_event = response && posted_flags[5];
  assign o_budget_stop_event = status_take && i_cb_status.budget_stop;
  assign o_tb_count = info_count;

`ifndef SYNTHESIS
  a_reports_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ing_done_valid |-> ing_fifo_ready) and (i_harq_done_valid |-> harq_fifo_ready)
      and (i_out_done_valid |-> out_fifo_ready) and (i_soft_done_valid |-> soft_fifo_ready));
  a_tags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> ing_done.tag == info.tag && harq_done.tag == info.tag && out_done.tag == info.tag
      && (!info.soft_en || soft_done.tag == info.tag));
  a_all_beats_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmpl_awvalid |-> !job_busy_r && !gen_valid_r);
  a_status_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_take |-> i_cb_status.cb_idx == wcount_r && 32'(i_cb_status.cb_idx) < MAX_CB);
  a_status_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !info.not_run |-> slot_count_r[rslot_r] == info.num_cb);
  a_one_error_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_info_valid |-> !(i_info_desc_err && i_info_harq_acc_err));
`endif

endmodule
