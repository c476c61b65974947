// Encoder front end unit testbench

module ym_enc_front_tb;
  import ym_pkg::*;
  import ym_unit_vec_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam bit HARQ_COMPAND = 1'b0;
  localparam int unsigned DESC_READS = 4;
  localparam int unsigned CMPL_WRITES = 4;
  localparam int unsigned EVENT_LATENCY = 4;
  localparam int unsigned HALT_LATENCY = 8;
  localparam int unsigned FIRST_ACCESS = 6;
  localparam int unsigned RESET_CYCLES = 5;
  localparam longint WATCHDOG = 3_000_000;
  localparam longint TEST_TIMEOUT = 300_000;

  // Descriptor with its expected derivation and the outcomes the testbench gives it
  class job_c;
    int index;
    int era_pos;
    logic [511:0] raw;
    bit legal;
    int c;
    int kprime;
    int zc;
    int ils;
    int ncb;
    int k0;
    int e_lo;
    int e_hi;
    int num_lo;
    bit crc24;
    bit read_err;
    bit out_err;
    bit bresp_err;
    bit rresp_err;
    bit rresp_used;
    bit completed;

    // State of the current attempt, cleared by every reset
    bit fetched;
    bit fetch_quiesce;
    bit tb_in_seen;
    bit tb_out_seen;
    int cb_seen;
    longint in_due;
    bit in_sent;
    longint in_cycle;
    longint out_due;
    bit out_sent;
    longint out_cycle;

    function logic [15:0] tag();
      return raw[15:0];
    endfunction
    function logic [63:0] cookie();
      return raw[383:320];
    endfunction
    function int block_e(int r);
      return (r < num_lo) ? e_lo : e_hi;
    endfunction
  endclass

  class test_c;
    string name;
    int desc_size;
    int cmpl_size;
    logic [63:0] desc_base;
    logic [63:0] cmpl_base;
    int enable_delay;
    int ar_pct;
    int r_lat_min;
    int r_lat_max;
    int ds_pct;
    int done_lat;
    int b_lat_min;
    int b_lat_max;
    int cons_lag_min;
    int cons_lag_max;
    int free_order;
    int reset_kind;
    int reset_at;
    job_c jobs[$];
  endclass

  typedef struct {
    job_c job;
    longint due;
  } pending_t;

  // Clock, cycle count and watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1.5 clk = !clk;

  // DUT ports
  logic enable;
  logic [AXI_ADDR_W-1:0] desc_base;
  logic [16:0] desc_size;
  logic [15:0] desc_prod;
  logic [AXI_ADDR_W-1:0] cmpl_base;
  logic [16:0] cmpl_size;
  logic [15:0] cmpl_cons;
  logic srst_request;
  logic srst_active;
  logic busy;
  logic halted;
  logic [15:0] desc_cons;
  logic [15:0] cmpl_prod;
  logic cmpl_event;
  logic cmpl_write_err;
  logic halt_event;
  logic desc_err_event;
  logic read_err_event;
  logic out_err_event;
  logic arvalid;
  logic arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic awvalid;
  logic awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic tb_in_valid;
  logic tb_in_ready;
  ym_tb_ctx_t tb_in;
  logic tb_out_valid;
  logic tb_out_ready;
  ym_tb_ctx_t tb_out;
  logic cb_valid;
  logic cb_ready;
  ym_enc_cb_t cb;
  logic in_done_valid;
  logic in_done_ready;
  ym_tb_done_t in_done;
  logic out_done_valid;
  logic out_done_ready;
  ym_tb_done_t out_done;
  logic srst_quiesce;
  logic srst_clear;
  logic axi_idle;

  ym_enc_front #(
    .Z_MAX(Z_MAX),
    .HARQ_COMPAND(HARQ_COMPAND)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_enable(enable),
    .i_desc_base(desc_base),
    .i_desc_size(desc_size),
    .i_desc_prod(desc_prod),
    .i_cmpl_base(cmpl_base),
    .i_cmpl_size(cmpl_size),
    .i_cmpl_cons(cmpl_cons),
    .i_srst_request(srst_request),
    .o_srst_active(srst_active),
    .o_busy(busy),
    .o_halted(halted),
    .o_desc_cons(desc_cons),
    .o_cmpl_prod(cmpl_prod),
    .o_cmpl_event(cmpl_event),
    .o_cmpl_write_err(cmpl_write_err),
    .o_halt_event(halt_event),
    .o_desc_err_event(desc_err_event),
    .o_read_err_event(read_err_event),
    .o_out_err_event(out_err_event),
    .o_arvalid(arvalid),
    .i_arready(arready),
    .o_araddr(araddr),
    .o_arlen(arlen),
    .i_rvalid(rvalid),
    .o_rready(rready),
    .i_rid(rid),
    .i_rdata(rdata),
    .i_rresp(rresp),
    .i_rlast(rlast),
    .o_cmpl_awvalid(awvalid),
    .i_cmpl_awready(awready),
    .o_cmpl_awaddr(awaddr),
    .o_cmpl_awlen(awlen),
    .o_cmpl_wvalid(wvalid),
    .i_cmpl_wready(wready),
    .o_cmpl_wdata(wdata),
    .o_cmpl_wstrb(wstrb),
    .o_cmpl_wlast(wlast),
    .i_cmpl_bvalid(bvalid),
    .o_cmpl_bready(bready),
    .i_cmpl_bresp(bresp),
    .o_tb_in_valid(tb_in_valid),
    .i_tb_in_ready(tb_in_ready),
    .o_tb_in(tb_in),
    .o_tb_out_valid(tb_out_valid),
    .i_tb_out_ready(tb_out_ready),
    .o_tb_out(tb_out),
    .o_cb_valid(cb_valid),
    .i_cb_ready(cb_ready),
    .o_cb(cb),
    .i_in_done_valid(in_done_valid),
    .o_in_done_ready(in_done_ready),
    .i_in_done(in_done),
    .i_out_done_valid(out_done_valid),
    .o_out_done_ready(out_done_ready),
    .i_out_done(out_done),
    .o_srst_quiesce(srst_quiesce),
    .o_srst_clear(srst_clear),
    .i_axi_idle(axi_idle)
  );

  test_c tests[$];
  test_c cur;
  bit running;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
    if (errors > 30) $fatal(1, "too many errors");
  endtask

  // Read the vector file
  task automatic load_vectors(input string path);
    int fd;
    int n;
    string kind;
    test_c t;
    fd = open_vectors(path);
    while (next_record(
        fd, kind
    )) begin
      case (kind)
        "T": begin
          t = new();
          n = $fscanf(fd, "%s %d %d %h %h %d %d %d %d %d %d %d %d %d %d %d %d %d", t.name, t.desc_size,
                      t.cmpl_size, t.desc_base, t.cmpl_base, t.enable_delay, t.ar_pct, t.r_lat_min,
                      t.r_lat_max, t.ds_pct, t.done_lat, t.b_lat_min, t.b_lat_max, t.cons_lag_min,
                      t.cons_lag_max, t.free_order, t.reset_kind, t.reset_at);
          check_fields(n, 18, "test");
        end
        "D": begin
          job_c j;
          int legal;
          int crc24;
          int flags[4];
          j = new();
          n = $fscanf(fd, "%h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", j.raw, legal, j.c, j.kprime,
                      j.zc, j.ils, j.ncb, j.k0, j.e_lo, j.e_hi, j.num_lo, crc24, flags[0], flags[1],
                      flags[2], flags[3]);
          check_fields(n, 16, "descriptor");
          j.legal = legal[0];
          j.crc24 = crc24[0];
          j.read_err = flags[0][0];
          j.out_err = flags[1][0];
          j.bresp_err = flags[2][0];
          j.rresp_err = flags[3][0];
          j.index = t.jobs.size();
          t.jobs.push_back(j);
        end
        "E": tests.push_back(t);
        default: unknown_record(kind);
      endcase
    end
    $fclose(fd);
  endtask

  // State of the current era, which every reset starts afresh
  job_c era[$];
  logic [511:0] ring_mem[int];
  int prod_total;
  int cons_total;
  int ar_total;
  int r_total;
  int r_ok;
  int in_next;
  int out_next;
  int cb_next;
  int cb_block;
  int cmpl_issue;
  int aw_total;
  int w_total;
  int b_total;
  int prod_model;
  int cons_sw;
  int era_done;
  int halt_index;
  longint halt_cycle;
  int halt_events;
  pending_t r_q[$];
  job_c w_q[$];
  pending_t b_q[$];
  pending_t ev_q[$];
  job_c in_q[$];
  job_c out_q[$];
  longint cons_due[$];
  longint first_deadline;
  longint full_deadline;

  // Testbench-side drivers
  logic ar_rand;
  logic aw_rand;
  logic in_rand;
  logic out_rand;
  logic cb_rand;
  job_c r_job;
  job_c b_job;

  assign arready = ar_rand;
  assign awready = aw_rand && !srst_quiesce;
  assign tb_in_ready = in_rand && !srst_clear;
  assign tb_out_ready = out_rand && !srst_clear;
  assign cb_ready = cb_rand && !srst_clear;

  // Reports are also offered in every soft-reset clear cycle, as a unit cleared in the same cycle may do
  logic in_valid_q;
  logic out_valid_q;
  int clear_readies;
  int clear_takes;
  int quiesce_reads;

  assign in_done_valid = in_valid_q || srst_clear;
  assign out_done_valid = out_valid_q || srst_clear;

  // Soft-reset and hard-reset tracking
  bit want_srst;
  bit want_hard;
  bit srst_phase;
  bit clear_prev;
  bit rst_prev;
  int reset_left;
  longint drain_until;
  int srst_count;
  int hard_count;
  int first_takes;
  int first_expected;
  int clears;
  int full_waits;

  // Previous-cycle copies for the hold rules
  logic arvalid_prev;
  logic arready_prev;
  logic [AXI_ADDR_W-1:0] araddr_prev;
  logic quiesce_prev;
  logic awvalid_prev;
  logic awready_prev;
  logic [AXI_ADDR_W-1:0] awaddr_prev;
  logic tb_in_hold;
  ym_tb_ctx_t tb_in_prev;
  logic tb_out_hold;
  ym_tb_ctx_t tb_out_prev;
  logic cb_hold;
  ym_enc_cb_t cb_prev;
  bit busy_need[3];

  function automatic int next_legal(int from);
    int k;
    k = from;
    while (k < era.size() && !era[k].legal) k++;
    return k;
  endfunction

  // Expected completion entry
  function automatic logic [511:0] expect_entry(job_c j);
    logic [511:0] e;
    e = '0;
    e[15:0] = j.tag();
    e[16+ECST_DESC_ERR] = !j.legal;
    e[16+ECST_READ_ERR] = j.legal && j.read_err;
    e[16+ECST_OUT_ERR] = j.legal && j.out_err;
    if (j.legal) e[47:32] = 16'(j.c);
    e[127:64] = j.cookie();
    return e;
  endfunction

  // Compare a transport-block record with the descriptor and its derivation
  task automatic check_tb(string what, ym_tb_ctx_t r, job_c j);
    string bad;
    bad = "";
    if (r.job.tag != j.raw[15:0]) bad = {bad, " tag"};
    if (r.job.bg2 != j.raw[16]) bad = {bad, " bg2"};
    if (r.job.lbrm != j.raw[23]) bad = {bad, " lbrm"};
    if (r.job.qm != j.raw[27:24]) bad = {bad, " qm"};
    if (r.job.nl != j.raw[30:28]) bad = {bad, " nl"};
    if (r.job.rv != j.raw[33:32]) bad = {bad, " rv"};
    if (r.job.tbs != j.raw[87:64]) bad = {bad, " tbs"};
    if (r.job.g != j.raw[127:96]) bad = {bad, " g"};
    if (r.job.tbs_lbrm != j.raw[159:128]) bad = {bad, " tbs_lbrm"};
    if (r.job.out_addr != j.raw[255:192]) bad = {bad, " out_addr"};
    if (r.job.harq_addr != j.raw[319:256]) bad = {bad, " tb_addr"};
    if (r.job.cookie != j.raw[383:320]) bad = {bad, " cookie"};
    if (r.desc_err) bad = {bad, " desc_err"};
    if (int'(r.num_cb) != j.c) bad = {bad, $sformatf(" C %0d/%0d", r.num_cb, j.c)};
    if (int'(r.kprime) != j.kprime) bad = {bad, $sformatf(" K' %0d/%0d", r.kprime, j.kprime)};
    if (int'(r.zc) != j.zc) bad = {bad, $sformatf(" Zc %0d/%0d", r.zc, j.zc)};
    if (int'(r.ils) != j.ils) bad = {bad, " iLS"};
    if (int'(r.ncb) != j.ncb) bad = {bad, $sformatf(" Ncb %0d/%0d", r.ncb, j.ncb)};
    if (int'(r.k0) != j.k0) bad = {bad, $sformatf(" k0 %0d/%0d", r.k0, j.k0)};
    if (int'(r.e_lo) != j.e_lo) bad = {bad, $sformatf(" e_lo %0d/%0d", r.e_lo, j.e_lo)};
    if (int'(r.e_hi) != j.e_hi) bad = {bad, $sformatf(" e_hi %0d/%0d", r.e_hi, j.e_hi)};
    if (int'(r.num_lo) != j.num_lo) bad = {bad, $sformatf(" num_lo %0d/%0d", r.num_lo, j.num_lo)};
    if (r.tb_crc24 != j.crc24) bad = {bad, " tb_crc24"};
    if (bad != "")
      fail($sformatf("%s record of entry %0d (tag %0d) wrong in:%s", what, j.index, j.tag(), bad));
  endtask

  task automatic check_cb(ym_enc_cb_t r, job_c j, int b);
    string bad;
    bad = "";
    if (r.tag != j.tag()) bad = {bad, " tag"};
    if (int'(r.cb_idx) != b) bad = {bad, $sformatf(" cb_idx %0d/%0d", r.cb_idx, b)};
    if (int'(r.num_cb) != j.c) bad = {bad, " num_cb"};
    if (r.cb_last != (b == j.c - 1)) bad = {bad, " cb_last"};
    if (r.bg2 != j.raw[16]) bad = {bad, " bg2"};
    if (int'(r.zc) != j.zc) bad = {bad, " zc"};
    if (int'(r.ils) != j.ils) bad = {bad, " ils"};
    if (int'(r.kprime) != j.kprime) bad = {bad, " kprime"};
    if (int'(r.ncb) != j.ncb) bad = {bad, " ncb"};
    if (int'(r.k0) != j.k0) bad = {bad, " k0"};
    if (int'(r.e) != j.block_e(b)) bad = {bad, $sformatf(" e %0d/%0d", r.e, j.block_e(b))};
    if (r.qm != j.raw[27:24]) bad = {bad, " qm"};
    if (r.tb_crc24 != j.crc24) bad = {bad, " tb_crc24"};
    if (bad != "")
      fail($sformatf("block record %0d of entry %0d (tag %0d) wrong in:%s", b, j.index, j.tag(), bad));
  endtask

  // Start an era with the jobs that have no completion yet
  task automatic era_restart(bit first_access);
    era.delete();
    foreach (cur.jobs[k]) begin
      job_c j;
      j = cur.jobs[k];
      if (!j.completed) begin
        j.era_pos = era.size();
        j.fetched = 1'b0;
        j.fetch_quiesce = 1'b0;
        j.tb_in_seen = 1'b0;
        j.tb_out_seen = 1'b0;
        j.cb_seen = 0;
        j.in_due = 0;
        j.in_sent = 1'b0;
        j.out_due = 0;
        j.out_sent = 1'b0;
        era.push_back(j);
      end
    end
    ring_mem.delete();
    prod_total = 0;
    cons_total = 0;
    ar_total = 0;
    r_total = 0;
    r_ok = 0;
    in_next = 0;
    out_next = 0;
    cb_next = 0;
    cb_block = 0;
    cmpl_issue = 0;
    aw_total = 0;
    w_total = 0;
    b_total = 0;
    prod_model = 0;
    cons_sw = 0;
    era_done = 0;
    halt_index = -1;
    halt_cycle = 0;
    halt_events = 0;
    r_q.delete();
    w_q.delete();
    b_q.delete();
    ev_q.delete();
    in_q.delete();
    out_q.delete();
    cons_due.delete();
    full_deadline = 0;
    first_deadline = 0;
    rvalid <= 1'b0;
    bvalid <= 1'b0;
    wready <= 1'b0;
    in_valid_q <= 1'b0;
    out_valid_q <= 1'b0;
    desc_prod <= '0;
    cmpl_cons <= '0;

    // Post the first descriptor so that the DUT sees it in the first cycle after the reset
    if (first_access && era.size() != 0) begin
      ring_mem[0] = era[0].raw;
      prod_total = 1;
      desc_prod <= 16'd1;
      first_deadline = cycle + FIRST_ACCESS;
      first_expected++;
    end
  endtask

  // Descriptor ring indices and completion producer index
  task automatic step_indices();
    logic [15:0] cons_expect;
    cons_expect = 16'((cons_total + 1) % cur.desc_size);
    if (desc_cons != 16'(cons_total % cur.desc_size)) begin
      if (desc_cons != cons_expect) begin
        fail($sformatf(
             "ENC_DESC_CONS %0d, expected %0d or %0d", desc_cons, cons_total % cur.desc_size, cons_expect));
      end else begin
        cons_total++;
        if (cons_total > r_ok) fail("ENC_DESC_CONS passed an entry whose data has not arrived");
        if (halt_index >= 0 && cons_total > halt_index)
          fail("ENC_DESC_CONS passed the entry with the read error");
      end
    end
    if (cmpl_prod != 16'(prod_model))
      fail($sformatf("ENC_CMPL_PROD %0d, expected %0d", cmpl_prod, prod_model));
  endtask

  // Descriptor read address channel
  task automatic step_ar();
    if (arvalid && !arvalid_prev && quiesce_prev) fail("descriptor read raised during the quiesce");
    if (arvalid && !arvalid_prev && halt_index >= 0 && cycle > halt_cycle + 1)
      fail("descriptor read raised after the ring halted");
    if (arvalid && !enable) fail("descriptor read while the enable is off");
    if (arvalid_prev && !arready_prev && !(arvalid && araddr == araddr_prev))
      fail("descriptor read address withdrawn or changed before it was taken");
    if (first_deadline != 0) begin
      if (arvalid) begin
        first_deadline = 0;
        first_takes++;
      end else if (cycle > first_deadline) begin
        fail("no descriptor read soon after the reset");
        first_deadline = 0;
      end
    end
    if (arvalid && arready) begin
      logic [AXI_ADDR_W-1:0] expect_addr;
      expect_addr = cur.desc_base + 64'(64 * (ar_total % cur.desc_size));
      if (arlen != 0) fail($sformatf("descriptor read of %0d beats", int'(arlen) + 1));
      if (araddr != expect_addr) fail($sformatf("descriptor read at %h, expected %h", araddr, expect_addr));
      if (ar_total >= prod_total) fail($sformatf("descriptor read of entry %0d, not yet posted", ar_total));
      if (ar_total >= era.size()) begin
        fail("descriptor read past the posted jobs");
      end else begin
        r_q.push_back('{era[ar_total], cycle + longint'($urandom_range(cur.r_lat_max, cur.r_lat_min))});
      end
      ar_total++;
      if (ar_total - r_total > DESC_READS)
        fail($sformatf("%0d descriptor reads outstanding", ar_total - r_total));
    end
    ar_rand <= chance(cur.ar_pct);
  endtask

  // Descriptor read data, from the ring memory at the time of the read
  task automatic step_r();
    if (rvalid) begin
      if (!rready) begin
        fail("descriptor read data not taken at once");
      end else begin
        r_total++;
        if (rresp != AXI_RESP_OKAY) begin
          halt_index = r_job.era_pos;
          halt_cycle = cycle;
          $display("[%0d] read error on entry %0d", cycle, halt_index);
        end else if (halt_index < 0) begin
          r_ok++;
          r_job.fetched = 1'b1;
          r_job.fetch_quiesce = srst_quiesce;
          if (srst_quiesce) quiesce_reads++;
        end
        rvalid <= 1'b0;
      end
    end
    if ((!rvalid || rready) && r_q.size() != 0 && r_q[0].due <= cycle && chance(75)) begin
      int slot;
      r_job = r_q[0].job;
      void'(r_q.pop_front());
      slot = r_job.era_pos % cur.desc_size;
      rvalid <= 1'b1;
      rid <= HOST_ID_ENC_DESC;
      rlast <= 1'b1;
      rdata <= ring_mem.exists(slot) ? ring_mem[slot] : '0;
      if (r_job.rresp_err && !r_job.rresp_used) begin
        r_job.rresp_used = 1'b1;
        rresp <= AXI_RESP_SLVERR;
      end else begin
        rresp <= AXI_RESP_OKAY;
      end
    end
  endtask

  // Records to the pipeline: legal jobs in ring order, fetched outside the quiesce
  task automatic take_record(string what, job_c j);
    if (!j.fetched) fail($sformatf("%s record of entry %0d before its descriptor arrived", what, j.index));
    if (j.fetch_quiesce) fail($sformatf("%s record of entry %0d read during the quiesce", what, j.index));
  endtask

  task automatic step_records();
    int k;
    if (tb_in_hold && !(tb_in_valid && tb_in == tb_in_prev)) fail("tb_in record changed before it was taken");
    if (tb_out_hold && !(tb_out_valid && tb_out == tb_out_prev))
      fail("tb_out record changed before it was taken");
    if (cb_hold && !(cb_valid && cb == cb_prev)) fail("block record changed before it was taken");

    if (tb_in_valid && tb_in_ready) begin
      k = next_legal(in_next);
      if (k >= era.size()) begin
        fail($sformatf("tb_in record of tag %0d without a legal job", tb_in.job.tag));
      end else begin
        take_record("tb_in", era[k]);
        check_tb("tb_in", tb_in, era[k]);
        era[k].tb_in_seen = 1'b1;
        in_q.push_back(era[k]);
        in_next = k + 1;
      end
    end
    if (tb_out_valid && tb_out_ready) begin
      k = next_legal(out_next);
      if (k >= era.size()) begin
        fail($sformatf("tb_out record of tag %0d without a legal job", tb_out.job.tag));
      end else begin
        take_record("tb_out", era[k]);
        check_tb("tb_out", tb_out, era[k]);
        era[k].tb_out_seen = 1'b1;
        out_q.push_back(era[k]);
        out_next = k + 1;
      end
    end
    if (cb_valid && cb_ready) begin
      k = next_legal(cb_next);
      if (k >= era.size()) begin
        fail($sformatf("block record of tag %0d without a legal job", cb.tag));
      end else begin
        take_record("block", era[k]);
        check_cb(cb, era[k], cb_block);
        era[k].cb_seen++;
        cb_block++;
        if (cb_block == era[k].c) begin
          cb_block = 0;
          cb_next = k + 1;
        end else begin
          cb_next = k;
        end
      end
    end
    in_rand <= chance(cur.ds_pct);
    out_rand <= chance(cur.ds_pct);
    cb_rand <= chance(cur.ds_pct);
  endtask

  // Reports of the rest of the encoder, each in order after a random delay
  task automatic step_done();
    bit offer;
    if (srst_clear) begin
      if ((in_done_valid && in_done_ready) || (out_done_valid && out_done_ready)) begin
        if (clear_takes == 0) begin
          fail($sformatf(
               "report taken in the clear cycle (payload %0d, output %0d)", in_done_ready, out_done_ready));
        end
        clear_takes++;
      end
      return;
    end
    if (in_done_valid && in_done_ready) begin
      job_c j;
      j = in_q.pop_front();
      j.in_sent = 1'b1;
      j.in_cycle = cycle;
      in_valid_q <= 1'b0;
    end
    if (out_done_valid && out_done_ready) begin
      job_c j;
      j = out_q.pop_front();
      j.out_sent = 1'b1;
      j.out_cycle = cycle;
      out_valid_q <= 1'b0;
    end
    if (in_q.size() != 0 && in_q[0].cb_seen == in_q[0].c && in_q[0].in_due == 0)
      in_q[0].in_due = cycle + 1 + longint'($urandom_range(cur.done_lat));
    if (out_q.size() != 0 && out_q[0].out_due == 0 && (cur.free_order != 0 || out_q[0].in_sent))
      out_q[0].out_due = cycle + 1 + longint'($urandom_range(cur.done_lat));
    offer = chance(70);
    if ((!in_done_valid || in_done_ready) && in_q.size() != 0 && in_q[0].in_due != 0
        && in_q[0].in_due <= cycle && !in_q[0].in_sent && offer) begin
      in_valid_q <= 1'b1;
      in_done.tag <= in_q[0].tag();
      in_done.err <= in_q[0].read_err;
      in_done.tb_crc_ok <= 1'($urandom_range(1));
    end
    offer = chance(70);
    if ((!out_done_valid || out_done_ready) && out_q.size() != 0 && out_q[0].out_due != 0
        && out_q[0].out_due <= cycle && !out_q[0].out_sent && offer) begin
      out_valid_q <= 1'b1;
      out_done.tag <= out_q[0].tag();
      out_done.err <= out_q[0].out_err;
      out_done.tb_crc_ok <= 1'($urandom_range(1));
    end
  endtask

  // Completion writes: one beat per entry in descriptor order, room counted at the issue
  task automatic step_cmpl_write();
    logic [AXI_DATA_W-1:0] entry;
    if (awvalid_prev && !awready_prev && !(awvalid && awaddr == awaddr_prev))
      fail("completion write address withdrawn or changed before it was taken");
    if (full_deadline != 0) begin
      if (cycle > full_deadline) begin
        fail("completion not written within a cycle of the consumer index write on a full ring");
        full_deadline = 0;
      end else if (awvalid) begin
        full_deadline = 0;
        full_waits++;
      end
    end
    if (awvalid && awready) begin
      logic [AXI_ADDR_W-1:0] expect_addr;
      job_c j;
      expect_addr = cur.cmpl_base + 64'(64 * (cmpl_issue % cur.cmpl_size));
      if (awlen != 0) fail($sformatf("completion write of %0d beats", int'(awlen) + 1));
      if (awaddr != expect_addr) fail($sformatf("completion write at %h, expected %h", awaddr, expect_addr));
      if (cmpl_issue + 1 - cons_sw > cur.cmpl_size - 1)
        fail($sformatf("completion write into a full ring (entry %0d, %0d consumed)", cmpl_issue, cons_sw));
      if (cmpl_issue >= era.size()) begin
        fail("completion write without a job");
      end else begin
        j = era[cmpl_issue];
        if (!j.fetched || j.fetch_quiesce)
          fail($sformatf("completion of entry %0d, never fetched", cmpl_issue));
        if (halt_index >= 0 && cmpl_issue >= halt_index)
          fail("completion of an entry at or past the read error");
        if (j.legal && !(j.in_sent && j.out_sent))
          fail($sformatf("completion of entry %0d before both of its reports", cmpl_issue));
        w_q.push_back(j);
      end
      cmpl_issue++;
      aw_total++;
      if (aw_total - b_total > CMPL_WRITES)
        fail($sformatf("%0d completion writes outstanding", aw_total - b_total));
    end
    aw_rand <= chance(75);

    if (wvalid && wready) begin
      job_c j;
      j = w_q.pop_front();
      if (wstrb != '1) fail("completion strobes");
      if (!wlast) fail("completion beat without wlast");
      entry = expect_entry(j);
      if (wdata != entry)
        fail($sformatf("entry %0d (tag %0d) is\n  %h, expected\n  %h", j.index, j.tag(), wdata, entry));
      b_q.push_back('{j, cycle + longint'($urandom_range(cur.b_lat_max, cur.b_lat_min))});
      w_total++;
    end
    wready <= chance(80) && (aw_total > w_total);

    if (bvalid && bready) begin
      ev_q.push_back('{b_job, cycle});
      b_total++;
      bvalid <= 1'b0;
    end
    if ((!bvalid || bready) && b_q.size() != 0 && b_q[0].due <= cycle) begin
      b_job = b_q[0].job;
      void'(b_q.pop_front());
      bvalid <= 1'b1;
      bresp <= b_job.bresp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  endtask

  // Completion events, one per write response, with the flags of that entry
  task automatic step_events();
    if (cmpl_event) begin
      if (ev_q.size() == 0) begin
        fail("completion event without a write response");
      end else begin
        job_c j;
        j = ev_q[0].job;
        void'(ev_q.pop_front());
        if (cmpl_write_err != j.bresp_err)
          fail($sformatf("entry %0d write error event %0d", j.index, cmpl_write_err));
        if (desc_err_event != !j.legal)
          fail($sformatf("entry %0d desc_err event %0d", j.index, desc_err_event));
        if (read_err_event != (j.legal && j.read_err))
          fail($sformatf("entry %0d read_err event %0d", j.index, read_err_event));
        if (out_err_event != (j.legal && j.out_err))
          fail($sformatf("entry %0d out_err event %0d", j.index, out_err_event));
        j.completed = 1'b1;
        era_done++;
        prod_model = (prod_model + 1) % cur.cmpl_size;
        cons_due.push_back(cycle + longint'($urandom_range(cur.cons_lag_max, cur.cons_lag_min)));
      end
    end else if (cmpl_write_err || desc_err_event || read_err_event || out_err_event) begin
      fail("error event without a completion event");
    end
    if (ev_q.size() != 0 && cycle - ev_q[0].due > EVENT_LATENCY) begin
      fail("no completion event for a write response");
      void'(ev_q.pop_front());
    end

    if (halt_event) begin
      halt_events++;
      if (halt_index < 0 || halt_events > 1) fail("ring-halt event without a read error");
    end
    if (halt_index >= 0 && cycle > halt_cycle + HALT_LATENCY) begin
      if (!halted) fail("ring not halted after a descriptor read error");
      if (halt_events != 1) fail($sformatf("%0d ring-halt events", halt_events));
    end
    if (halt_index < 0 && halted) fail("ring halted without a read error");
  endtask

  // Software: post descriptors when the ring has room, free completions after a delay
  task automatic step_software();
    if (srst_active || srst_request || want_srst) return;
    if (prod_total < era.size() && prod_total - cons_total < cur.desc_size - 1 && chance(60)) begin
      ring_mem[prod_total%cur.desc_size] = era[prod_total].raw;
      prod_total++;
      desc_prod <= 16'(prod_total % cur.desc_size);
    end
    if (cons_due.size() != 0 && cons_due[0] <= cycle) begin
      bit full;
      bit head_ready;
      full = (cmpl_issue - cons_sw == cur.cmpl_size - 1);
      head_ready = 1'b0;

      // Only a legal entry with both reports in is known to wait at the completion writer itself.
      // An illegal one may still be in the derivation, which the full ring is allowed to back up.
      if (cmpl_issue < era.size()) begin
        job_c h;
        h = era[cmpl_issue];
        head_ready = h.legal && h.in_sent && h.out_sent && cycle > h.in_cycle + 20
            && cycle > h.out_cycle + 20;
      end
      if (full && head_ready && aw_total - b_total <= 2 && !awvalid && halt_index < 0)
        full_deadline = cycle + 2;
      cons_sw++;
      cmpl_cons <= 16'(cons_sw % cur.cmpl_size);
      void'(cons_due.pop_front());
    end
  endtask

  // Busy while descriptors wait, reads or writes are outstanding or a fetched job has no completion
  task automatic step_busy();
    bit need;
    need = (enable && halt_index < 0 && prod_total != cons_total) || ar_total != r_total
        || aw_total != b_total || r_ok != era_done;
    busy_need[2] = busy_need[1];
    busy_need[1] = busy_need[0];
    busy_need[0] = need && !srst_active;
    if (busy_need[0] && busy_need[1] && busy_need[2] && !busy)
      fail("ENC_BUSY low while the direction has work");
  endtask

  // Soft-reset sequence: quiesce from the cycle after the request, one clear cycle once idle
  task automatic step_srst();
    if (clear_prev) begin
      if (srst_active || srst_quiesce || srst_clear) fail("soft reset still active after its clear");
      if (desc_cons != 0 || cmpl_prod != 0 || halted) fail("indices or halt not cleared by the soft reset");
      if (arvalid || awvalid || wvalid || tb_in_valid || tb_out_valid || cb_valid)
        fail("a request left over after the soft-reset clear");
    end
    if (srst_phase) begin
      if (!srst_active) fail("soft reset not active from the cycle after its request");
      if (srst_clear) begin
        if (!axi_idle) fail("soft-reset clear while the other units have bursts outstanding");
        if (ar_total != r_total || arvalid) fail("soft-reset clear with a descriptor read outstanding");
        if (aw_total != b_total || wvalid) fail("soft-reset clear with a completion write outstanding");
        if (rready && rvalid) fail("read data taken in the soft-reset clear cycle");
        if (in_done_ready || out_done_ready || rready) clear_readies++;
      end else if (!srst_quiesce) begin
        fail("quiesce low during the soft reset");
      end
    end else if (srst_active || srst_quiesce || srst_clear) begin
      fail("soft reset active without a request");
    end
    if (srst_request) begin
      srst_phase = 1'b1;
      drain_until = cycle + longint'($urandom_range(40, 2));
    end
    srst_request <= 1'b0;
    if (want_srst && !srst_phase && !srst_request) begin
      srst_request <= 1'b1;
      want_srst = 1'b0;
      srst_count++;
      $display("[%0d] soft reset: %0d reads and %0d completion writes outstanding", cycle,
               ar_total - r_total, aw_total - b_total);
    end
    axi_idle <= !(srst_phase && cycle + 1 < drain_until);
  endtask

  // Every valid and ready output low from the second cycle of a hard reset
  task automatic check_reset_outputs();
    if (arvalid || rready || awvalid || wvalid || bready || tb_in_valid || tb_out_valid || cb_valid
        || in_done_ready || out_done_ready || cmpl_event || halt_event || srst_quiesce || srst_clear)
      fail("a valid, ready or event output is high in reset");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired after %0d cycles", cycle);

    if (!rst_n) begin
      if (!rst_prev) check_reset_outputs();
      srst_phase = 1'b0;
      want_srst = 1'b0;
      srst_request <= 1'b0;
      axi_idle <= 1'b1;
      ar_rand <= 1'b0;
      aw_rand <= 1'b0;
      in_rand <= 1'b0;
      out_rand <= 1'b0;
      cb_rand <= 1'b0;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n <= 1'b1;
          enable <= 1'b1;
          if (running) era_restart(1'b1);
        end
      end
    end else if (running) begin
      step_indices();
      step_ar();
      step_r();
      step_records();
      step_done();
      step_cmpl_write();
      step_events();
      step_busy();
      step_software();
      step_srst();

      // The clear starts a new era; the hard reset does so when it ends
      if (srst_clear) begin
        srst_phase = 1'b0;
        clears++;
        era_restart(1'b1);
      end
      if (want_hard) begin
        want_hard = 1'b0;
        hard_count++;
        $display("[%0d] hard reset: %0d reads and %0d completion writes outstanding", cycle,
                 ar_total - r_total, aw_total - b_total);
        rst_n <= 1'b0;
        enable <= 1'b0;
        desc_prod <= '0;
        cmpl_cons <= '0;
        reset_left = RESET_CYCLES;
      end
    end else begin
      step_srst();
      if (srst_clear) begin
        srst_phase = 1'b0;
        clears++;
      end
    end

    rst_prev <= rst_n;
    clear_prev <= srst_clear && rst_n;
    quiesce_prev <= srst_quiesce;
    arvalid_prev <= arvalid && rst_n && !srst_clear;
    arready_prev <= arready;
    araddr_prev <= araddr;
    awvalid_prev <= awvalid && rst_n && !srst_clear;
    awready_prev <= awready;
    awaddr_prev <= awaddr;
    tb_in_hold <= tb_in_valid && !tb_in_ready && rst_n && !srst_clear;
    tb_in_prev <= tb_in;
    tb_out_hold <= tb_out_valid && !tb_out_ready && rst_n && !srst_clear;
    tb_out_prev <= tb_out;
    cb_hold <= cb_valid && !cb_ready && rst_n && !srst_clear;
    cb_prev <= cb;
  end

  // Wait for a soft reset to run through its clear
  task automatic soft_reset_and_wait();
    int target;
    target = clears + 1;
    want_srst = 1'b1;
    while (clears < target) @(posedge clk);
  endtask

  function automatic int jobs_open();
    int n;
    n = 0;
    foreach (cur.jobs[k]) if (!cur.jobs[k].completed) n++;
    return n;
  endfunction

  task automatic run_test(test_c t);
    longint start;
    bit reset_done;
    bit halt_handled;
    int legal;
    int blocks;

    // Program the rings while the direction is idle
    running = 1'b0;
    cur = t;
    desc_base <= t.desc_base;
    desc_size <= 17'(t.desc_size);
    cmpl_base <= t.cmpl_base;
    cmpl_size <= 17'(t.cmpl_size);
    enable <= (t.enable_delay == 0);
    era_restart(1'b0);
    legal = 0;
    blocks = 0;
    foreach (t.jobs[k]) begin
      if (t.jobs[k].legal) begin
        legal++;
        blocks += t.jobs[k].c;
      end
    end
    $display("test %s: %0d descriptors, %0d legal, %0d code blocks, rings of %0d and %0d entries", t.name,
             t.jobs.size(), legal, blocks, t.desc_size, t.cmpl_size);
    @(posedge clk);
    start = cycle;
    running = 1'b1;

    // Hold the enable off while descriptors are posted
    if (t.enable_delay != 0) begin
      repeat (t.enable_delay) @(posedge clk);
      if (ar_total != 0) fail("descriptors fetched while the enable was off");
      if (prod_total == 0) fail("nothing posted while the enable was off");
      $display("test %s: %0d descriptors posted with the enable off, none fetched", t.name, prod_total);
      enable <= 1'b1;
    end

    reset_done = (t.reset_kind == 0);
    halt_handled = 1'b0;
    while (jobs_open() != 0) begin
      @(posedge clk);
      if (cycle - start > TEST_TIMEOUT)
        $fatal(1, "test %s: no progress after %0d cycles", t.name, TEST_TIMEOUT);

      // Resets in mid-traffic
      if (!reset_done) begin
        if (t.reset_kind == 1 && ar_total >= t.reset_at && ar_total - r_total >= 2) begin
          soft_reset_and_wait();
          reset_done = 1'b1;
        end else if (t.reset_kind == 2 && aw_total >= t.reset_at && aw_total - b_total >= 2) begin
          soft_reset_and_wait();
          reset_done = 1'b1;
        end else if (t.reset_kind == 3 && ar_total >= t.reset_at) begin
          want_hard = 1'b1;
          @(posedge clk);
          while (want_hard || reset_left > 0) @(posedge clk);
          reset_done = 1'b1;
        end
      end

      // A halted ring runs the jobs before the error, then restarts by a soft reset
      if (halt_index >= 0 && !halt_handled && era_done == halt_index && cycle > halt_cycle + HALT_LATENCY)
      begin
        if (desc_cons != 16'(halt_index % t.desc_size))
          fail($sformatf("ENC_DESC_CONS %0d left the entry with the read error", desc_cons));
        repeat (50) @(posedge clk);
        if (!halted) fail("ring not halted before its soft reset");
        $display("test %s: ring halted at entry %0d, %0d completions before it", t.name, halt_index,
                 era_done);
        soft_reset_and_wait();
        halt_handled = 1'b1;
      end
    end

    // Idle once every job has its completion
    repeat (30) @(posedge clk);
    if (busy) fail("ENC_BUSY high with no work left");
    if (desc_cons != desc_prod) fail("descriptors left in the ring");
    if (arvalid || awvalid || wvalid || tb_in_valid || tb_out_valid || cb_valid || r_q.size() != 0
        || b_q.size() != 0)
      fail("requests left at the end of the test");
    $display("test %s: %0d cycles, %0d soft resets and %0d hard resets so far", t.name, cycle - start,
             srst_count, hard_count);

    // Leave the direction clean for the next ring setup
    soft_reset_and_wait();
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) dir = "build/unit/ym_enc_front";
    load_vectors({dir, "/ym_enc_front_vectors.txt"});
    $display("loaded %0d tests", tests.size());
    running = 1'b0;
    enable = 1'b0;
    desc_base = '0;
    desc_size = 17'd1;
    desc_prod = '0;
    cmpl_base = '0;
    cmpl_size = 17'd1;
    cmpl_cons = '0;
    srst_request = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = '0;
    in_valid_q = 1'b0;
    in_done = '0;
    out_valid_q = 1'b0;
    out_done = '0;
    axi_idle = 1'b1;
    cur = new();
    cur.desc_size = 1;
    cur.cmpl_size = 1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    foreach (tests[k]) run_test(tests[k]);
    $display("checked: %0d full-ring waits, %0d reads after a reset, %0d reads discarded in the quiesce",
             full_waits, first_takes, quiesce_reads);
    if (clear_readies != 0)
      $display("note: a ready output was high in %0d soft-reset clear cycles", clear_readies);
    if (clear_takes != 0) $display("reports taken in %0d soft-reset clear cycles", clear_takes);
    if (first_takes != first_expected)
      fail($sformatf("%0d reads soon after a reset, expected %0d", first_takes, first_expected));
    if (errors == 0) $display("PASS ym_enc_front");
    else $display("FAIL ym_enc_front: %0d errors", errors);
    $finish;
  end

endmodule
