// Check-node unit with compressed message stores

module ym_cnu
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned NUM_SLOTS = 3,
  parameter int unsigned SIGN_DEPTH = 274,
  parameter bit DUAL_ISSUE = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Block parameters
  input  ym_cb_ctx_t i_blk_ctx [2],
  input  logic i_blk_start,
  input  logic i_blk_start_tag,

  // Issue stage
  input  logic i_rd_fire,
  input  logic i_rd_first,
  input  logic i_rd_last,
  input  logic i_rd_ext,
  input  logic [ROW_W-1:0] i_rd_row,
  input  logic [SLOT_W-1:0] i_rd_pos,
  input  logic [$clog2(SIGN_DEPTH)-1:0] i_rd_sign_addr,
  input  logic i_rd_tag,
  input  logic [$clog2(NUM_SLOTS)-1:0] i_rd_slot,

  // Rotated read data, three cycles after issue
  input  logic [Z_MAX*APP_W-1:0] i_rd_data,

  // Second issue slot
  input  logic i_rd2_fire,
  input  logic i_rd2_first,
  input  logic i_rd2_last,
  input  logic i_rd2_ext,
  input  logic [ROW_W-1:0] i_rd2_row,
  input  logic [SLOT_W-1:0] i_rd2_pos,
  input  logic [$clog2(SIGN_DEPTH)-1:0] i_rd2_sign_addr,
  input  logic [$clog2(NUM_SLOTS)-1:0] i_rd2_slot,
  input  logic [Z_MAX*APP_W-1:0] i_rd2_data,

  // Write lanes, rotated APP data one cycle after the lane fields
  input  logic [1:0] i_ln_valid,
  input  logic [1:0] i_ln_first,
  input  logic [1:0] i_ln_last,
  input  logic [SLOT_W-1:0] i_ln_pos [2],
  input  logic [$clog2(NUM_SLOTS)-1:0] i_ln_slot [2],
  input  logic [Z_MAX*APP_W-1:0] i_ln_data [2],

  // Write lanes, two cycles later
  output logic [1:0] o_ln_valid,
  output logic [Z_MAX*APP_W-1:0] o_ln_app [2],
  output logic [Z_MAX-1:0] o_ln_hd [2],
  output logic [1:0] o_ln_change,
  output logic [1:0] o_ln_parity_fail,

  // Extension c2v of the soft-output drain, in the row frame two cycles after the read
  input  logic i_drain_re,
  input  logic [ROW_W-1:0] i_drain_row,
  input  logic i_drain_tag,
  input  logic [SLOT_W-1:0] i_drain_pos,
  output logic [Z_MAX*APP_W-1:0] o_drain_c2v
);

  localparam int unsigned SLOT_AW = $clog2(NUM_SLOTS);
  localparam int unsigned SIGN_AW = $clog2(SIGN_DEPTH);
  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned MAG_STORE_W = $clog2(C2V_MAX + 1);
  localparam int unsigned REC_W = 2 * MAG_STORE_W + SLOT_W;
  // A stored lane also keeps the sign of the extension column's c2v
  localparam int unsigned STORE_W = REC_W + 1;
  localparam int unsigned NUM_ISSUE = DUAL_ISSUE ? 2 : 1;
  localparam int unsigned ISSUE_W = (NUM_ISSUE > 1) ? $clog2(NUM_ISSUE) : 1;
  localparam int unsigned HOLD_AW = $clog2(MAX_DEG);

  typedef struct packed {
    logic [MAG_STORE_W-1:0] min1;
    logic [MAG_STORE_W-1:0] min2;
    logic [SLOT_W-1:0] idx;
  } rec_t;

  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [SLOT_W-1:0] idx;
    logic sign;
  } acc_t;

  logic rst;

  assign rst = !i_rst_n || i_srst_clear;

  // Lane arithmetic
  function automatic logic signed [APP_W-1:0] sat_add(input logic signed [APP_W:0] a,
                                                      input logic signed [APP_W:0] b);
    logic signed [APP_W+1:0] sum;
    sum = (APP_W + 2)'(a) + (APP_W + 2)'(b);
    if (sum > (APP_W + 2)'(LLR_MAX)) return APP_W'(LLR_MAX);
    if (sum < -(APP_W + 2)'(LLR_MAX)) return APP_W'(-LLR_MAX);
    return sum[APP_W-1:0];
  endfunction

  function automatic logic signed [APP_W:0] c2v_value(input rec_t rec, input logic sign,
                                                      input logic [SLOT_W-1:0] pos);
    logic [MAG_STORE_W-1:0] mag;
    mag = (rec.idx == pos) ? rec.min2 : rec.min1;
    // Negate only a nonzero magnitude, because a row's first pass reads signs that the sign
    // store has never written
    return (sign && (mag != '0)) ? -(APP_W + 1)'(mag) : (APP_W + 1)'(mag);
  endfunction

  function automatic logic [MAG_STORE_W-1:0] scale(input logic [MAG_W-1:0] mag, input logic offset_ms,
                                                   input logic [3:0] beta);
    logic [MAG_W+1:0] value;
    if (offset_ms) begin
      value = (mag > MAG_W'(beta)) ? (MAG_W + 2)'(mag - MAG_W'(beta)) : '0;
    end else begin
      value = ((MAG_W + 2)'(mag) + ((MAG_W + 2)'(mag) << 1)) >> 2;
    end
    return (value > (MAG_W + 2)'(C2V_MAX)) ? MAG_STORE_W'(C2V_MAX) : value[MAG_STORE_W-1:0];
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [APP_W-1:0] value);
    return value[APP_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // Lane masks per block
  logic [Z_MAX-1:0] zc_mask[2];

  for (genvar t = 0; t < 2; t++) begin : g_mask
    for (genvar l = 0; l < int'(Z_MAX); l++) begin : g_lane
      assign zc_mask[t][l] = (ZC_W'(l) < i_blk_ctx[t].zc);
    end
  end

  // Issue slots
  logic rd_fire [NUM_ISSUE];
  logic rd_first [NUM_ISSUE];
  logic rd_last [NUM_ISSUE];
  logic rd_ext [NUM_ISSUE];
  logic [ROW_W-1:0] rd_row [NUM_ISSUE];
  logic [SLOT_W-1:0] rd_pos [NUM_ISSUE];
  logic [SIGN_AW-1:0] rd_sign_addr [NUM_ISSUE];
  logic [SLOT_AW-1:0] rd_slot [NUM_ISSUE];
  logic [Z_MAX*APP_W-1:0] rd_data [NUM_ISSUE];

  assign rd_fire[0] = i_rd_fire;
  assign rd_first[0] = i_rd_first;
  assign rd_last[0] = i_rd_last;
  assign rd_ext[0] = i_rd_ext;
  assign rd_row[0] = i_rd_row;
  assign rd_pos[0] = i_rd_pos;
  assign rd_sign_addr[0] = i_rd_sign_addr;
  assign rd_slot[0] = i_rd_slot;
  assign rd_data[0] = i_rd_data;

  if (DUAL_ISSUE) begin : g_dual_in
    assign rd_fire[NUM_ISSUE-1] = i_rd2_fire;
    assign rd_first[NUM_ISSUE-1] = i_rd2_first;
    assign rd_last[NUM_ISSUE-1] = i_rd2_last;
    assign rd_ext[NUM_ISSUE-1] = i_rd2_ext;
    assign rd_row[NUM_ISSUE-1] = i_rd2_row;
    assign rd_pos[NUM_ISSUE-1] = i_rd2_pos;
    assign rd_sign_addr[NUM_ISSUE-1] = i_rd2_sign_addr;
    assign rd_slot[NUM_ISSUE-1] = i_rd2_slot;
    assign rd_data[NUM_ISSUE-1] = i_rd2_data;
  end else begin : g_single_in
    /* verilator lint_off UNUSEDSIGNAL */  // The second issue slot is not built in a single-issue build
    logic unused_second;
    assign unused_second = ^{i_rd2_fire, i_rd2_first, i_rd2_last, i_rd2_ext, i_rd2_row, i_rd2_pos,
                             i_rd2_sign_addr, i_rd2_slot, i_rd2_data};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Record store and validity
  logic [MAX_ROWS-1:0] rec_valid_r;
  logic [MAX_ROWS-1:0] rec_tag_r;
  logic rec_we;
  logic [ROW_W-1:0] rec_waddr;
  logic [Z_MAX*STORE_W-1:0] rec_wdata;
  logic [Z_MAX*STORE_W-1:0] rec_rdata;
  logic rec_re;
  logic [ROW_W-1:0] rec_raddr;
  logic rec_tag;
  logic rec_read_r;
  logic [ROW_W-1:0] rec_raddr_r;
  logic [2:1] rec_ok_r;
  rec_t rec_old [Z_MAX];

  // The layers of a pair start in different cycles, so one record read port serves both slots
  always_comb begin
    rec_re = 1'b0;
    rec_raddr = rd_row[0];
    rec_tag = i_rd_tag;
    for (int s = 0; s < int'(NUM_ISSUE); s++) begin
      if (rd_fire[s] && rd_first[s]) begin
        rec_re = 1'b1;
        rec_raddr = rd_row[s];
      end
    end
    if (i_drain_re) begin
      rec_re = 1'b1;
      rec_raddr = i_drain_row;
      rec_tag = i_drain_tag;
    end
  end

  // Read the record one cycle after the first issue, so that it arrives just as the
  // layer's first circulant needs it and the previous layer's record can stay in place
  always_ff @(posedge i_clk) begin
    if (rst) begin
      rec_read_r <= 1'b0;
    end else begin
      rec_read_r <= rec_re;
    end
    rec_raddr_r <= rec_raddr;
    rec_ok_r[1] <= (rec_raddr < ROW_W'(MAX_ROWS)) ? rec_valid_r[rec_raddr] && (rec_tag_r[rec_raddr] == rec_tag) : 1'b0;
    rec_ok_r[2] <= rec_ok_r[1];
  end

  // Keep the RAM ports idle during reset, because their enables come from registers that
  // hold power-up values until the first reset edge
  ym_ram_1r1w #(
    .WIDTH(Z_MAX * STORE_W),
    .DEPTH(MAX_ROWS)
  ) u_rec_store (
    .i_clk(i_clk),
    .i_we(rec_we && !rst),
    .i_waddr(rec_waddr),
    .i_wdata(rec_wdata),
    .i_re(rec_read_r && !rst),
    .i_raddr(rec_raddr_r),
    .o_rdata(rec_rdata)
  );

  // A row without a record of this block starts from zero
  always_comb begin
    for (int l = 0; l < int'(Z_MAX); l++) rec_old[l] = rec_ok_r[2] ? rec_t'(rec_rdata[l*STORE_W+:REC_W]) : '0;
  end

  // Rebuild the extension c2v for the drain. A row that never ran in the block reads as zero.
  always_comb begin
    for (int l = 0; l < int'(Z_MAX); l++) begin
      o_drain_c2v[l*APP_W+:APP_W] = APP_W'(c2v_value(rec_old[l], rec_rdata[l*STORE_W+REC_W], i_drain_pos));
    end
  end

  // Sign stores, one bank per write lane and issue slot. A row issues from the same slot in
  // every iteration of a block, so its signs are read back from the bank of that slot.
  logic [MAX_ROWS-1:0] sign_bank_r;
  logic [1:0] sign_we_r;
  logic [SIGN_AW-1:0] sign_waddr_r [2];
  logic [Z_MAX-1:0] sign_wdata_r [2];
  logic [Z_MAX-1:0] sign_rdata [2][NUM_ISSUE];
  logic [ROW_W-1:0] sign_wrow_r [2];
  logic [ISSUE_W-1:0] sign_wissue_r [2];

  for (genvar b = 0; b < 2; b++) begin : g_sign
    for (genvar s = 0; s < int'(NUM_ISSUE); s++) begin : g_issue
      ym_cnu_sign_ram #(
        .WIDTH(Z_MAX),
        .DEPTH(SIGN_DEPTH)
      ) u_sign_store (
        .i_clk(i_clk),
        .i_we(sign_we_r[b] && ((NUM_ISSUE == 1) || (sign_wissue_r[b] == ISSUE_W'(s))) && !rst),
        .i_waddr(sign_waddr_r[b]),
        .i_wdata(sign_wdata_r[b]),
        .i_re(rd_fire[s] && !rd_ext[s] && !rst),
        .i_raddr(rd_sign_addr[s]),
        .o_rdata(sign_rdata[b][s])
      );
    end
  end

  // Read pipeline control
  logic [3:0] rd_valid_r [NUM_ISSUE];
  logic [3:0] rd_first_r [NUM_ISSUE];
  logic [3:0] rd_last_r [NUM_ISSUE];
  logic [2:0] rd_ext_r [NUM_ISSUE];
  logic [SLOT_W-1:0] rd_pos_r [NUM_ISSUE][4];
  logic [SLOT_AW-1:0] rd_slot_r [NUM_ISSUE][4];
  logic [3:0] rd_tag_r [NUM_ISSUE];
  logic rd_bank_r [NUM_ISSUE];
  logic [SIGN_AW-1:0] rd_sign_addr_r [NUM_ISSUE];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < int'(NUM_ISSUE); s++) begin
      if (rst) begin
        rd_valid_r[s] <= '0;
      end else begin
        rd_valid_r[s] <= {rd_valid_r[s][2:0], rd_fire[s]};
      end
      rd_first_r[s] <= {rd_first_r[s][2:0], rd_first[s]};
      rd_last_r[s] <= {rd_last_r[s][2:0], rd_last[s]};
      rd_ext_r[s] <= {rd_ext_r[s][1:0], rd_ext[s]};
      rd_tag_r[s] <= {rd_tag_r[s][2:0], i_rd_tag};
      rd_pos_r[s][0] <= rd_pos[s];
      rd_slot_r[s][0] <= rd_slot[s];
      for (int i = 1; i < 4; i++) begin
        rd_pos_r[s][i] <= rd_pos_r[s][i-1];
        rd_slot_r[s][i] <= rd_slot_r[s][i-1];
      end
      rd_bank_r[s] <= (rd_row[s] < ROW_W'(MAX_ROWS)) ? sign_bank_r[rd_row[s]] : 1'b0;
      rd_sign_addr_r[s] <= rd_sign_addr[s];
    end
  end

  // Layer slots
  rec_t slot_old_r [NUM_SLOTS][Z_MAX];
  rec_t slot_new_r [NUM_SLOTS][Z_MAX];
  logic [Z_MAX-1:0] slot_sprod_r [NUM_SLOTS];
  logic [Z_MAX*CH_W-1:0] slot_ext_r [NUM_SLOTS];
  logic [SLOT_W-1:0] slot_ext_pos_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] slot_has_ext_r;
  logic [Z_MAX-1:0] slot_ext_hd_r [NUM_SLOTS];
  logic [SIGN_AW-1:0] slot_sign_base_r [NUM_SLOTS];
  logic [ROW_W-1:0] slot_row_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] slot_tag_r;
  logic [ISSUE_W-1:0] slot_issue_r [NUM_SLOTS];

  logic signed [APP_W-1:0] rd_v2c [NUM_ISSUE][Z_MAX];
  logic [Z_MAX-1:0] rd_sign [NUM_ISSUE];

  for (genvar s = 0; s < int'(NUM_ISSUE); s++) begin : g_rd_sign
    assign rd_sign[s] = rd_bank_r[s] ? sign_rdata[1][s] : sign_rdata[0][s];
  end

  // Keep the layer's fields, old record and extension column in its slot
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < int'(NUM_ISSUE); s++) begin
      // Form the sign base one cycle after issue, because the issue address already drives
      // the address pins of every sign RAM
      if (rd_valid_r[s][0] && rd_first_r[s][0]) begin
        slot_sign_base_r[rd_slot_r[s][0]] <= rd_sign_addr_r[s] - SIGN_AW'(rd_pos_r[s][0]);
      end
      if (rd_fire[s] && rd_first[s]) begin
        slot_row_r[rd_slot[s]] <= rd_row[s];
        slot_tag_r[rd_slot[s]] <= i_rd_tag;
        slot_issue_r[rd_slot[s]] <= ISSUE_W'(s);
        slot_has_ext_r[rd_slot[s]] <= 1'b0;
      end
      if (rd_fire[s] && rd_ext[s]) begin
        slot_has_ext_r[rd_slot[s]] <= 1'b1;
        slot_ext_pos_r[rd_slot[s]] <= rd_pos[s];
      end
      // Write the lane-wide slot arrays at constant slot indexes, because a write of each
      // lane at a run-time slot index is built as one write port per lane
      for (int t = 0; t < int'(NUM_SLOTS); t++) begin
        if (rd_valid_r[s][1] && rd_first_r[s][1] && (rd_slot_r[s][1] == SLOT_AW'(t))) begin
          slot_old_r[t] <= rec_old;
        end
      end
      for (int t = 0; t < int'(NUM_SLOTS); t++) begin
        if (rd_valid_r[s][2] && rd_ext_r[s][2] && (rd_slot_r[s][2] == SLOT_AW'(t))) begin
          for (int l = 0; l < int'(Z_MAX); l++) begin
            slot_ext_r[t][l*CH_W+:CH_W] <= rd_v2c[s][l][CH_W-1:0];
          end
        end
      end
    end
  end

  // Old signs of the layers in flight, one bank per layer slot. The layers of a pair sit in
  // different slots, and a layer is written back by one lane, so every bank sees at most one
  // write from the issue slots and one read from the write lanes in a cycle.
  logic [NUM_ISSUE-1:0] hold_write;
  logic [NUM_SLOTS-1:0] hold_we;
  logic [HOLD_AW-1:0] hold_waddr [NUM_SLOTS];
  logic [Z_MAX-1:0] hold_wdata [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] hold_re;
  logic [HOLD_AW-1:0] hold_raddr [NUM_SLOTS];
  logic [Z_MAX-1:0] hold_rdata [NUM_SLOTS];

  for (genvar s = 0; s < int'(NUM_ISSUE); s++) begin : g_hold_write
    assign hold_write[s] = rd_valid_r[s][0] && !rd_ext_r[s][0];
  end

  // Route each issue slot and write lane to the bank of its layer slot
  always_comb begin
    for (int t = 0; t < int'(NUM_SLOTS); t++) begin
      hold_we[t] = 1'b0;
      hold_waddr[t] = HOLD_AW'(rd_pos_r[0][0]);
      hold_wdata[t] = rd_sign[0];
      for (int s = 0; s < int'(NUM_ISSUE); s++) begin
        if (hold_write[s] && (rd_slot_r[s][0] == SLOT_AW'(t))) begin
          hold_we[t] = 1'b1;
          hold_waddr[t] = HOLD_AW'(rd_pos_r[s][0]);
          hold_wdata[t] = rd_sign[s];
        end
      end
      hold_re[t] = 1'b0;
      hold_raddr[t] = '0;
      for (int n = 0; n < 2; n++) begin
        if (i_ln_valid[n] && (i_ln_slot[n] == SLOT_AW'(t))) begin
          hold_re[t] = 1'b1;
          hold_raddr[t] = (32'(i_ln_pos[n]) < MAX_DEG) ? HOLD_AW'(i_ln_pos[n]) : '0;
        end
      end
    end
  end

  for (genvar t = 0; t < int'(NUM_SLOTS); t++) begin : g_hold
    ym_ram_1r1w #(
      .WIDTH(Z_MAX),
      .DEPTH(MAX_DEG)
    ) u_hold_sign (
      .i_clk(i_clk),
      .i_we(hold_we[t] && !rst),
      .i_waddr(hold_waddr[t]),
      .i_wdata(hold_wdata[t]),
      .i_re(hold_re[t] && !rst),
      .i_raddr(hold_raddr[t]),
      .o_rdata(hold_rdata[t])
    );
  end

  // Accumulate min1, min2, index and sign product
  acc_t acc_r[NUM_ISSUE][Z_MAX];

  for (genvar s = 0; s < int'(NUM_ISSUE); s++) begin : g_read
    // Take the old record at the layer's first circulant and carry the old signs ahead of
    // the data, so that the v2c stage sees them straight from registers
    rec_t rd_old_r [Z_MAX];
    logic [Z_MAX-1:0] rd_sign_r [1:2];

    always_ff @(posedge i_clk) begin
      rd_sign_r[1] <= rd_sign[s];
      rd_sign_r[2] <= rd_sign_r[1];
      if (rd_valid_r[s][1] && rd_first_r[s][1]) rd_old_r <= rec_old;
    end

    // Form v2c three cycles after issue
    logic [Z_MAX*APP_W-1:0] v2c_r;

    always_comb begin
      for (int l = 0; l < int'(Z_MAX); l++) begin
        logic signed [APP_W-1:0] value;
        value = rd_data[s][l*APP_W+:APP_W];
        if (rd_ext_r[s][2]) begin
          rd_v2c[s][l] = value;
        end else begin
          rd_v2c[s][l] =
              sat_add((APP_W + 1)'(value), -c2v_value(rd_old_r[l], rd_sign_r[2][l], rd_pos_r[s][2]));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int l = 0; l < int'(Z_MAX); l++) v2c_r[l*APP_W+:APP_W] <= rd_v2c[s][l];
    end

    always_ff @(posedge i_clk) begin
      if (rd_valid_r[s][3]) begin
        for (int l = 0; l < int'(Z_MAX); l++) begin
          logic signed [APP_W-1:0] value;
          logic [MAG_W-1:0] mag;
          value = v2c_r[l*APP_W+:APP_W];
          mag = magnitude(value);
          if (rd_first_r[s][3]) begin
            acc_r[s][l].min1 <= mag;
            acc_r[s][l].min2 <= {MAG_W{1'b1}};
            acc_r[s][l].idx <= rd_pos_r[s][3];
            acc_r[s][l].sign <= value[APP_W-1];
          end else begin
            if (mag < acc_r[s][l].min1) begin
              acc_r[s][l].min1 <= mag;
              acc_r[s][l].min2 <= acc_r[s][l].min1;
              acc_r[s][l].idx <= rd_pos_r[s][3];
            end else if (mag < acc_r[s][l].min2) begin
              acc_r[s][l].min2 <= mag;
            end
            acc_r[s][l].sign <= acc_r[s][l].sign ^ value[APP_W-1];
          end
        end
      end
    end
  end

  // Close the layer: scale, store the record and keep it in the slot
  logic fin_valid_r;
  logic [SLOT_AW-1:0] fin_slot_r;
  logic fin_tag_r;
  logic [ISSUE_W-1:0] fin_issue_r;
  logic ext_valid_r;
  logic [SLOT_AW-1:0] ext_slot_r;
  rec_t fin_rec [Z_MAX];
  acc_t fin_acc [Z_MAX];

  // The layers of a pair end in different cycles, so one closing stage serves both slots
  always_ff @(posedge i_clk) begin
    logic fin_any;
    fin_any = 1'b0;
    for (int s = 0; s < int'(NUM_ISSUE); s++) begin
      if (rd_valid_r[s][3] && rd_last_r[s][3]) begin
        fin_any = 1'b1;
        fin_slot_r <= rd_slot_r[s][3];
        fin_tag_r <= rd_tag_r[s][3];
        fin_issue_r <= ISSUE_W'(s);
      end
    end
    if (rst) begin
      fin_valid_r <= 1'b0;
      ext_valid_r <= 1'b0;
    end else begin
      fin_valid_r <= fin_any;
      ext_valid_r <= fin_valid_r;
    end
    ext_slot_r <= fin_slot_r;
  end

  always_comb begin
    for (int l = 0; l < int'(Z_MAX); l++) begin
      fin_acc[l] = acc_r[0][l];
      if ((NUM_ISSUE > 1) && (fin_issue_r != '0)) fin_acc[l] = acc_r[NUM_ISSUE-1][l];
      fin_rec[l].min1 = scale(fin_acc[l].min1, i_blk_ctx[fin_tag_r].offset_ms,
                              i_blk_ctx[fin_tag_r].ms_offset);
      fin_rec[l].min2 = scale(fin_acc[l].min2, i_blk_ctx[fin_tag_r].offset_ms,
                              i_blk_ctx[fin_tag_r].ms_offset);
      fin_rec[l].idx = fin_acc[l].idx;
    end
  end

  assign rec_we = fin_valid_r;
  assign rec_waddr = (32'(fin_slot_r) < NUM_SLOTS) ? slot_row_r[fin_slot_r] : '0;

  // Store the sign of the extension c2v beside the record, the sign product against the
  // extension column's channel value. Core rows store a sign that is never read.
  always_comb begin
    for (int l = 0; l < int'(Z_MAX); l++) begin
      rec_wdata[l*STORE_W+:STORE_W] = {
        fin_acc[l].sign ^ ((32'(fin_slot_r) < NUM_SLOTS) ? slot_ext_r[fin_slot_r][l*CH_W+CH_W-1] : 1'b0),
        fin_rec[l]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < int'(NUM_SLOTS); t++) begin
      if (fin_valid_r && (fin_slot_r == SLOT_AW'(t))) begin
        for (int l = 0; l < int'(Z_MAX); l++) begin
          slot_new_r[t][l] <= fin_rec[l];
          slot_sprod_r[t][l] <= fin_acc[l].sign;
        end
      end
    end
  end

  // Record validity per row and block
  always_ff @(posedge i_clk) begin
    if (rst) begin
      rec_valid_r <= '0;
      rec_tag_r <= '0;
    end else begin
      // Drop only the records of the tag being reused, because the block that ends under the
      // other tag still reads its own for the layers it has yet to issue
      if (i_blk_start) rec_valid_r <= rec_valid_r & (i_blk_start_tag ? ~rec_tag_r : rec_tag_r);
      if (fin_valid_r) begin
        rec_valid_r[rec_waddr] <= 1'b1;
        rec_tag_r[rec_waddr] <= fin_tag_r;
      end
    end
  end

  // Hard decision of the extension column, one cycle after the record
  always_ff @(posedge i_clk) begin
    logic [Z_MAX-1:0] ext_hd;
    if (ext_valid_r) begin
      for (int l = 0; l < int'(Z_MAX); l++) begin
        logic signed [CH_W-1:0] ch;
        logic signed [APP_W:0] c2v;
        logic signed [APP_W+1:0] sum;
        ch = (32'(ext_slot_r) < NUM_SLOTS) ? slot_ext_r[ext_slot_r][l*CH_W+:CH_W] : '0;
        c2v = (32'(ext_slot_r) < NUM_SLOTS) ? c2v_value(slot_new_r[ext_slot_r][l], slot_sprod_r[ext_slot_r][l] ^ ch[CH_W-1],
                        slot_ext_pos_r[ext_slot_r]) : '0;
        sum = (APP_W + 2)'(ch) + (APP_W + 2)'(c2v);
        ext_hd[l] = (32'(ext_slot_r) < NUM_SLOTS) ? slot_has_ext_r[ext_slot_r] && sum[APP_W+1] : 1'b0;
      end
      slot_ext_hd_r[ext_slot_r] <= ext_hd;
    end
  end

  // Write lanes: recompute v2c, then the new APP value
  for (genvar n = 0; n < 2; n++) begin : g_lane
    logic ln3_valid_r;
    logic ln3_first_r;
    logic ln3_last_r;
    logic [SLOT_W-1:0] ln3_pos_r;
    logic [SLOT_AW-1:0] ln3_slot_r;
    rec_t ln3_old [Z_MAX];
    logic [Z_MAX-1:0] ln3_sign;
    logic ln4_valid_r;
    logic ln4_first_r;
    logic ln4_last_r;
    logic [SLOT_W-1:0] ln4_pos_r;
    logic [SLOT_AW-1:0] ln4_slot_r;
    logic [Z_MAX*APP_W-1:0] ln4_v2c_r;
    logic [Z_MAX-1:0] ln4_old_hd_r;
    logic [Z_MAX-1:0] parity_r;
    logic [Z_MAX-1:0] new_sign;
    logic [Z_MAX-1:0] new_hd;
    logic [Z_MAX-1:0] parity_nxt;
    logic [Z_MAX*APP_W-1:0] new_app;
    logic [Z_MAX-1:0] mask;
    logic [Z_MAX-1:0] change_lanes_r;
    logic [Z_MAX-1:0] parity_lanes_r;

    // Read the old signs of the column while its data is in the shift network
    always_ff @(posedge i_clk) begin
      if (rst) begin
        ln3_valid_r <= 1'b0;
      end else begin
        ln3_valid_r <= i_ln_valid[n];
      end
      ln3_first_r <= i_ln_first[n];
      ln3_last_r <= i_ln_last[n];
      ln3_pos_r <= i_ln_pos[n];
      ln3_slot_r <= i_ln_slot[n];
    end

    // Select the old record and the sign bank of the layer's slot
    assign ln3_sign = (32'(ln3_slot_r) < NUM_SLOTS) ? hold_rdata[ln3_slot_r] : '0;

    always_comb begin
      for (int l = 0; l < int'(Z_MAX); l++)
      ln3_old[l] = (32'(ln3_slot_r) < NUM_SLOTS) ? slot_old_r[ln3_slot_r][l] : '0;
    end

    always_ff @(posedge i_clk) begin
      if (rst) begin
        ln4_valid_r <= 1'b0;
      end else begin
        ln4_valid_r <= ln3_valid_r;
      end
      ln4_first_r <= ln3_first_r;
      ln4_last_r <= ln3_last_r;
      ln4_pos_r <= ln3_pos_r;
      ln4_slot_r <= ln3_slot_r;
      for (int l = 0; l < int'(Z_MAX); l++) begin
        logic signed [APP_W-1:0] value;
        value = i_ln_data[n][l*APP_W+:APP_W];
        ln4_old_hd_r[l] <= value[APP_W-1];
        ln4_v2c_r[l*APP_W+:APP_W] <= sat_add((APP_W + 1)'(value),
            -c2v_value(ln3_old[l], ln3_sign[l], ln3_pos_r));
      end
    end

    assign mask = (32'(ln4_slot_r) < NUM_SLOTS) ? zc_mask[slot_tag_r[ln4_slot_r]] : '0;

    always_comb begin
      for (int l = 0; l < int'(Z_MAX); l++) begin
        logic signed [APP_W-1:0] v2c;
        logic signed [APP_W-1:0] value;
        v2c = ln4_v2c_r[l*APP_W+:APP_W];
        new_sign[l] = ((32'(ln4_slot_r) < NUM_SLOTS) ? slot_sprod_r[ln4_slot_r][l] : 1'b0) ^ v2c[APP_W-1];
        value = sat_add((APP_W + 1)'(v2c),
                        (32'(ln4_slot_r) < NUM_SLOTS) ? c2v_value(slot_new_r[ln4_slot_r][l], new_sign[l], ln4_pos_r) : '0);
        new_app[l*APP_W+:APP_W] = value;
        new_hd[l] = value[APP_W-1] && mask[l];
      end
      parity_nxt = (ln4_first_r ? '0 : parity_r) ^ new_hd;
    end

    always_ff @(posedge i_clk) begin
      if (rst) begin
        o_ln_valid[n] <= 1'b0;
        sign_we_r[n] <= 1'b0;
      end else begin
        o_ln_valid[n] <= ln4_valid_r;
        sign_we_r[n] <= ln4_valid_r;
      end
      if (ln4_valid_r) parity_r <= parity_nxt;
      o_ln_app[n] <= new_app;
      o_ln_hd[n] <= new_hd;
      change_lanes_r <= (new_hd ^ ln4_old_hd_r) & mask;
      parity_lanes_r <= ln4_last_r ? ((parity_nxt ^ ((32'(ln4_slot_r) < NUM_SLOTS) ? slot_ext_hd_r[ln4_slot_r] : '0)) & mask) : '0;
      sign_waddr_r[n] <= ((32'(ln4_slot_r) < NUM_SLOTS) ? slot_sign_base_r[ln4_slot_r] : '0) + SIGN_AW'(ln4_pos_r);
      sign_wdata_r[n] <= new_sign;
      sign_wrow_r[n] <= (32'(ln4_slot_r) < NUM_SLOTS) ? slot_row_r[ln4_slot_r] : '0;
      sign_wissue_r[n] <= (32'(ln4_slot_r) < NUM_SLOTS) ? slot_issue_r[ln4_slot_r] : '0;
    end

    // Reduce over the lanes after the register, off the adder path
    assign o_ln_change[n] = |change_lanes_r;
    assign o_ln_parity_fail[n] = |parity_lanes_r;
  end

  // Remember which bank holds each row's signs
  always_ff @(posedge i_clk) begin
    if (rst) begin
      sign_bank_r <= '0;
    end else begin
      for (int n = 0; n < 2; n++) begin
        if (sign_we_r[n]) sign_bank_r[sign_wrow_r[n]] <= 1'(n);
      end
    end
  end

`ifndef SYNTHESIS
  // Both lanes never write signs of one row in the same cycle
  a_sign_rows :
  assert property (@(posedge i_clk) disable iff (rst)
    sign_we_r[0] && sign_we_r[1] |-> (sign_wrow_r[0] != sign_wrow_r[1]));
  // The layers of a pair never start or end in the same cycle
  if (DUAL_ISSUE) begin : g_dual_checks
    a_first_apart :
    assert property (@(posedge i_clk) disable iff (rst)
      !(rd_fire[0] && rd_first[0] && rd_fire[1] && rd_first[1]));
    a_fin_apart :
    assert property (@(posedge i_clk) disable iff (rst)
      !(rd_valid_r[0][3] && rd_last_r[0][3] && rd_valid_r[1][3] && rd_last_r[1][3]));
    a_ext_apart :
    assert property (@(posedge i_clk) disable iff (rst)
      !(rd_valid_r[0][2] && rd_ext_r[0][2] && rd_valid_r[1][2] && rd_ext_r[1][2]));
  end

  // Slot and row indexes stay inside their tables
  for (genvar s = 0; s < int'(NUM_ISSUE); s++) begin : g_index_checks
    a_rd_index_range :
    assert property (@(posedge i_clk) disable iff (rst)
      rd_fire[s] |-> (32'(rd_slot[s]) < NUM_SLOTS) && (rd_row[s] < ROW_W'(MAX_ROWS)));
  end
  for (genvar n = 0; n < 2; n++) begin : g_lane_checks
    a_ln_slot_range :
    assert property (@(posedge i_clk) disable iff (rst) i_ln_valid[n] |-> (32'(i_ln_slot[n]) < NUM_SLOTS));
  end
  // Every bank of the old signs sees at most one write and one read in a cycle
  if (DUAL_ISSUE) begin : g_hold_write_check
    a_hold_write_apart :
    assert property (@(posedge i_clk) disable iff (rst)
      hold_write[0] && hold_write[NUM_ISSUE-1] |-> (rd_slot_r[0][0] != rd_slot_r[NUM_ISSUE-1][0]));
  end
  a_hold_read_apart :
  assert property (@(posedge i_clk) disable iff (rst)
    i_ln_valid[0] && i_ln_valid[1] |-> (i_ln_slot[0] != i_ln_slot[1]));
  a_fin_slot_range :
  assert property (@(posedge i_clk) disable iff (rst) fin_valid_r |-> (32'(fin_slot_r) < NUM_SLOTS));
  a_ext_slot_range :
  assert property (@(posedge i_clk) disable iff (rst) ext_valid_r |-> (32'(ext_slot_r) < NUM_SLOTS));
  // The drain reads records only while no layer starts
  a_drain_alone :
  assert property (@(posedge i_clk) disable iff (rst)
    i_drain_re |-> !(rd_fire[0] && rd_first[0]) && !(rd_fire[NUM_ISSUE-1] && rd_first[NUM_ISSUE-1]) && !rec_we);
`endif


endmodule
