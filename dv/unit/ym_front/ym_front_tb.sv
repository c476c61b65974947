// ym_front unit testbench

module ym_front_tb;
  import ym_pkg::*;

  parameter int unsigned Z_MAX = 384;
  parameter bit HARQ_COMPAND = 1'b1;
  parameter int unsigned DEC_CORES = 2;
  parameter int NUM_DESC = 500;
  parameter string NAME = "ym_front";
  parameter bit STANDALONE = 1'b1;

  localparam longint unsigned DESC_BASE = 64'h0000_0012_3456_0000;
  localparam int DESC_RING = 64;
  localparam longint unsigned CMPL_BASE = 64'h0000_00AB_CD00_0000;
  localparam int CMPL_RING = 5;
  localparam longint MAX_CYCLES = 3_000_000;

  // Bit positions of the encode events
  localparam int ENC_EVENTS = 7;
  localparam int EV_CMPL = 0;
  localparam int EV_CMPL_WRITE_ERR = 1;
  localparam int EV_HALT = 2;
  localparam int EV_DESC_ERR = 3;
  localparam int EV_READ_ERR = 4;
  localparam int EV_OUT_ERR = 5;
  localparam int EV_PERF_BLOCK = 6;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == MAX_CYCLES);
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  // DUT ports
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_bvalid, s_bready;
  logic s_arvalid, s_arready, s_rvalid, s_rready;
  logic [AXIL_ADDR_W-1:0] s_awaddr, s_araddr;
  logic [AXIL_DATA_W-1:0] s_wdata, s_rdata;
  logic [3:0] s_wstrb;
  logic [1:0] s_bresp, s_rresp;

  logic arvalid, arready, rvalid, rready, rlast;
  logic [AXI_ID_W-1:0] arid, rid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize, arprot;
  logic [1:0] arburst, rresp;
  logic [3:0] arcache;
  logic [AXI_DATA_W-1:0] rdata;

  logic c_awvalid, c_awready, c_wvalid, c_wready, c_wlast, c_bvalid, c_bready;
  logic [AXI_ADDR_W-1:0] c_awaddr;
  logic [AXI_LEN_W-1:0] c_awlen;
  logic [AXI_DATA_W-1:0] c_wdata;
  logic [AXI_STRB_W-1:0] c_wstrb;
  logic [1:0] c_bresp;

  logic tb_ing_valid, tb_ing_ready, tb_harq_valid, tb_harq_ready, tb_out_valid, tb_out_ready;
  logic tb_soft_valid, tb_soft_ready;
  ym_tb_ctx_t tb_ing, tb_harq, tb_out, tb_soft;
  logic cb_valid, cb_ready;
  ym_cb_ctx_t cb;
  logic ing_done_valid, ing_done_ready, harq_done_valid, harq_done_ready;
  logic out_done_valid, out_done_ready, status_valid, status_ready;
  logic soft_done_valid, soft_done_ready;
  ym_tb_done_t ing_done, harq_done, out_done, soft_done;
  ym_cb_status_t status;
  logic tag_drop, perf_block, perf_soft_block;
  logic [DEC_CORES-1:0] perf_core_block;
  logic [DEC_CORES-1:0] perf_iter;
  logic srst_quiesce, srst_clear, axi_idle, irq;
  logic time_load;
  logic [TIME_W-1:0] time_value;
  logic [TIME_W-1:0] time_count;
  logic [RESV_UNIT_W-1:0] reserve_unit;
  logic [15:0] iter_cycles[DEC_CORES];

  // Encode direction as ym_front sees it
  logic enc_enable, enc_srst_request, enc_srst_active, enc_srst_clear;
  logic [AXI_ADDR_W-1:0] enc_desc_base, enc_cmpl_base;
  logic [16:0] enc_desc_size, enc_cmpl_size;
  logic [15:0] enc_desc_prod, enc_cmpl_cons;
  logic enc_busy = 1'b0;
  logic enc_halted = 1'b0;
  logic [15:0] enc_desc_cons = '0;
  logic [15:0] enc_cmpl_prod = '0;
  logic [ENC_EVENTS-1:0] enc_events;

  ym_front #(
    .Z_MAX(Z_MAX),
    .DUAL_ISSUE(1'b1),
    .HARQ_COMPAND(HARQ_COMPAND),
    .DEC_CORES(DEC_CORES)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_s_axil_awvalid(s_awvalid),
    .o_s_axil_awready(s_awready),
    .i_s_axil_awaddr(s_awaddr),
    .i_s_axil_wvalid(s_wvalid),
    .o_s_axil_wready(s_wready),
    .i_s_axil_wdata(s_wdata),
    .i_s_axil_wstrb(s_wstrb),
    .o_s_axil_bvalid(s_bvalid),
    .i_s_axil_bready(s_bready),
    .o_s_axil_bresp(s_bresp),
    .i_s_axil_arvalid(s_arvalid),
    .o_s_axil_arready(s_arready),
    .i_s_axil_araddr(s_araddr),
    .o_s_axil_rvalid(s_rvalid),
    .i_s_axil_rready(s_rready),
    .o_s_axil_rdata(s_rdata),
    .o_s_axil_rresp(s_rresp),
    .o_m_axi_host_arvalid(arvalid),
    .i_m_axi_host_arready(arready),
    .o_m_axi_host_arid(arid),
    .o_m_axi_host_araddr(araddr),
    .o_m_axi_host_arlen(arlen),
    .o_m_axi_host_arsize(arsize),
    .o_m_axi_host_arburst(arburst),
    .o_m_axi_host_arcache(arcache),
    .o_m_axi_host_arprot(arprot),
    .i_m_axi_host_rvalid(rvalid),
    .o_m_axi_host_rready(rready),
    .i_m_axi_host_rid(rid),
    .i_m_axi_host_rdata(rdata),
    .i_m_axi_host_rresp(rresp),
    .i_m_axi_host_rlast(rlast),
    .o_cmpl_awvalid(c_awvalid),
    .i_cmpl_awready(c_awready),
    .o_cmpl_awaddr(c_awaddr),
    .o_cmpl_awlen(c_awlen),
    .o_cmpl_wvalid(c_wvalid),
    .i_cmpl_wready(c_wready),
    .o_cmpl_wdata(c_wdata),
    .o_cmpl_wstrb(c_wstrb),
    .o_cmpl_wlast(c_wlast),
    .i_cmpl_bvalid(c_bvalid),
    .o_cmpl_bready(c_bready),
    .i_cmpl_bresp(c_bresp),
    .o_tb_ing_valid(tb_ing_valid),
    .i_tb_ing_ready(tb_ing_ready),
    .o_tb_ing(tb_ing),
    .o_tb_harq_valid(tb_harq_valid),
    .i_tb_harq_ready(tb_harq_ready),
    .o_tb_harq(tb_harq),
    .o_tb_out_valid(tb_out_valid),
    .i_tb_out_ready(tb_out_ready),
    .o_tb_out(tb_out),
    .o_tb_soft_valid(tb_soft_valid),
    .i_tb_soft_ready(tb_soft_ready),
    .o_tb_soft(tb_soft),
    .o_cb_rrec_valid(cb_valid),
    .i_cb_rrec_ready(cb_ready),
    .o_cb_rrec(cb),
    .i_ing_done_valid(ing_done_valid),
    .o_ing_done_ready(ing_done_ready),
    .i_ing_done(ing_done),
    .i_harq_done_valid(harq_done_valid),
    .o_harq_done_ready(harq_done_ready),
    .i_harq_done(harq_done),
    .i_out_done_valid(out_done_valid),
    .o_out_done_ready(out_done_ready),
    .i_out_done(out_done),
    .i_soft_done_valid(soft_done_valid),
    .o_soft_done_ready(soft_done_ready),
    .i_soft_done(soft_done),
    .i_cb_status_valid(status_valid),
    .o_cb_status_ready(status_ready),
    .i_cb_status(status),
    .i_tag_drop(tag_drop),
    .i_perf_block(perf_block),
    .i_perf_core_block(perf_core_block),
    .i_perf_iter(perf_iter),
    .i_perf_soft_block(perf_soft_block),
    .i_part_release(1'b0),
    .i_part_release_cell('0),
    .o_time_load(time_load),
    .o_time_value(time_value),
    .i_time(time_count),
    .o_reserve_unit(reserve_unit),
    .i_iter_cycles(iter_cycles),
    .o_srst_quiesce(srst_quiesce),
    .o_srst_clear(srst_clear),
    .i_axi_idle(axi_idle),
    .o_enc_enable(enc_enable),
    .o_enc_desc_base(enc_desc_base),
    .o_enc_desc_size(enc_desc_size),
    .o_enc_desc_prod(enc_desc_prod),
    .o_enc_cmpl_base(enc_cmpl_base),
    .o_enc_cmpl_size(enc_cmpl_size),
    .o_enc_cmpl_cons(enc_cmpl_cons),
    .o_enc_srst_request(enc_srst_request),
    .i_enc_srst_active(enc_srst_active),
    .i_enc_srst_clear(enc_srst_clear),
    .i_enc_busy(enc_busy),
    .i_enc_halted(enc_halted),
    .i_enc_desc_cons(enc_desc_cons),
    .i_enc_cmpl_prod(enc_cmpl_prod),
    .i_enc_cmpl_event(enc_events[EV_CMPL]),
    .i_enc_cmpl_write_err(enc_events[EV_CMPL_WRITE_ERR]),
    .i_enc_halt_event(enc_events[EV_HALT]),
    .i_enc_desc_err_event(enc_events[EV_DESC_ERR]),
    .i_enc_read_err_event(enc_events[EV_READ_ERR]),
    .i_enc_out_err_event(enc_events[EV_OUT_ERR]),
    .i_enc_perf_block(enc_events[EV_PERF_BLOCK]),
    .o_irq(irq)
  );

  // Test vectors and per-job outcomes chosen by the testbench
  typedef struct packed {
    logic [5:0] pad;
    logic desc_err;
    logic [7:0] num_cb;
    logic [13:0] kprime;
    logic [8:0] zc;
    logic [2:0] ils;
    logic [14:0] ncb;
    logic [14:0] k0;
    logic [23:0] e_lo;
    logic [23:0] e_hi;
    logic [7:0] num_lo;
    logic tb_crc24;
  } expect_t;

  logic [511:0] desc_vec [NUM_DESC];
  expect_t expect_vec [NUM_DESC];
  logic len_err_vec [NUM_DESC];
  logic harq_err_vec [NUM_DESC];
  logic out_err_vec [NUM_DESC];
  logic soft_err_vec [NUM_DESC];
  logic tb_crc_vec [NUM_DESC];
  logic [7:0] cb_status_vec [NUM_DESC][MAX_CB];
  logic stop_vec [NUM_DESC][MAX_CB];
  logic late_vec [NUM_DESC][MAX_CB];
  logic [TIME_W-1:0] end_vec [NUM_DESC][MAX_CB];

  int errors = 0;
  bit done = 1'b0;
  int bp_host = 20;
  int bp_unit = 30;
  int lat_max = 150;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Descriptor fields as the specification's table places them
  function automatic ym_job_t spec_job(input logic [511:0] d);
    ym_job_t j;
    j = '0;
    j.tag = d[15:0];
    {j.lbrm, j.offset_ms, j.early_term, j.compand, j.harq_en, j.harq_flush, j.ndi, j.bg2} = d[23:16];
    j.qm = d[27:24];
    j.nl = d[30:28];
    j.rv = d[33:32];
    j.pre_iter = d[37:36];
    j.max_iter = d[45:40];
    j.ms_offset = d[51:48];
    j.llr_scale = d[63:56];
    j.tbs = d[87:64];
    j.g = d[127:96];
    j.tbs_lbrm = d[159:128];
    j.out_addr = d[255:192];
    j.harq_addr = d[319:256];
    j.cookie = d[383:320];
    j.deadline = d[191:160];
    j.budget_en = d[384];
    j.slot = d[391:388];
    j.min_iter = d[397:392];
    j.slot_blocks_after = d[411:400];
    j.soft_en = d[416];
    j.soft_mode = d[417];
    j.soft_addr = d[511:448];
    return j;
  endfunction

  // Jobs of the current era (cleared by each soft reset) in ring order
  int era_vec[$];
  int era_cmpl = 0;

  // Host memory
  logic [511:0] host_mem [longint unsigned];
  bit read_err_addr [longint unsigned];

  function automatic logic [511:0] mem_read(input longint unsigned addr);
    if (host_mem.exists(addr)) return host_mem[addr];
    return '0;
  endfunction

  // Descriptor read port with latency and backpressure
  typedef struct {
    longint unsigned addr;
    longint due;
  } read_t;
  read_t read_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      read_q.delete();
    end else begin
      if (arvalid && arready) begin
        if (arlen != 0 || arsize != AXI_SIZE_64B || arburst != AXI_BURST_INCR || arid != HOST_ID_DESC
            || araddr[5:0] != 0)
          fail("bad descriptor read request");
        read_q.push_back('{araddr, cycle + $urandom_range(lat_max, 1)});
      end
      arready <= ($urandom_range(99) >= bp_host);
      if (rvalid && rready) rvalid <= 1'b0;
      if ((!rvalid || rready) && read_q.size() != 0 && read_q[0].due <= cycle && $urandom_range(
              99
          ) >= bp_host) begin
        rvalid <= 1'b1;
        rdata <= mem_read(read_q[0].addr);
        rresp <= read_err_addr.exists(read_q[0].addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        rid <= HOST_ID_DESC;
        rlast <= 1'b1;
        void'(read_q.pop_front());
      end
    end
  end

  // Completion write port with latency and backpressure
  longint unsigned aw_q[$];
  longint b_q[$];
  logic [512:0] wbeat_q[$];
  int w_beat = 0;
  int cmpl_written = 0;
  int sw_cmpl_cons = 0;
  int sw_consumed = 0;
  int bresp_err_countdown = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_awready <= 1'b0;
      c_wready <= 1'b0;
      c_bvalid <= 1'b0;
      aw_q.delete();
      b_q.delete();
      wbeat_q.delete();
      w_beat = 0;
    end else begin
      if (c_awvalid && c_awready) begin
        if (c_awlen != AXI_LEN_W'(CMPL_BEATS - 1)) fail("completion burst length");
        if ((c_awaddr - CMPL_BASE) % CMPL_BYTES != 0 || c_awaddr < CMPL_BASE
            || c_awaddr >= CMPL_BASE + CMPL_BYTES * CMPL_RING)
          fail("completion address");
        aw_q.push_back(c_awaddr);
        cmpl_written++;
        if (((cmpl_written - sw_consumed)) > CMPL_RING - 1) fail("completion ring overrun");
      end
      // Data may lead its address, so pair beats with addresses in order
      if (c_wvalid && c_wready) begin
        if (c_wstrb != '1) fail("completion strobes");
        wbeat_q.push_back({c_wlast, c_wdata});
      end
      while (aw_q.size() != 0 && wbeat_q.size() != 0) begin
        host_mem[aw_q[0]+64*w_beat] = wbeat_q[0][511:0];
        if (wbeat_q[0][512] != (w_beat == CMPL_BEATS - 1)) fail("completion wlast");
        void'(wbeat_q.pop_front());
        w_beat++;
        if (w_beat == CMPL_BEATS) begin
          w_beat = 0;
          void'(aw_q.pop_front());
          b_q.push_back(cycle + $urandom_range(lat_max, 1));
        end
      end
      c_awready <= ($urandom_range(99) >= bp_host);
      c_wready <= ($urandom_range(99) >= bp_host);
      if (c_bvalid && c_bready) c_bvalid <= 1'b0;
      if ((!c_bvalid || c_bready) && b_q.size() != 0 && b_q[0] <= cycle) begin
        c_bvalid <= 1'b1;
        c_bresp <= AXI_RESP_OKAY;
        if (bresp_err_countdown > 0) begin
          bresp_err_countdown--;
          if (bresp_err_countdown == 0) c_bresp <= AXI_RESP_SLVERR;
        end
        void'(b_q.pop_front());
      end
    end
  end

  // Lifting sizes met in legal records, per graph
  bit zc_seen[2][512];

  // Check a transport-block record against the vectors
  task automatic check_tb(input string name, input ym_tb_ctx_t rec, input int k);
    int v;
    expect_t e;
    if (k >= era_vec.size()) begin
      fail($sformatf("%s: record %0d beyond the submitted jobs", name, k));
      return;
    end
    v = era_vec[k];
    e = expect_vec[v];
    if (!e.desc_err) zc_seen[desc_vec[v][16]][e.zc] = 1'b1;
    if (rec.job != spec_job(desc_vec[v])) fail($sformatf("%s: job fields of vector %0d", name, v));
    if (rec.desc_err != e.desc_err || rec.num_cb != e.num_cb || rec.kprime != e.kprime
        || rec.zc != e.zc || rec.ils != e.ils || rec.ncb != e.ncb || rec.k0 != e.k0
        || rec.e_lo != e.e_lo || rec.e_hi != e.e_hi || rec.num_lo != e.num_lo
        || rec.tb_crc24 != e.tb_crc24) begin
      fail($sformatf(
           {
             "%s: vector %0d got err %0d C %0d K' %0d Zc %0d iLS %0d Ncb %0d k0 %0d ",
             "E %0d/%0d lo %0d crc24 %0d, expected err %0d C %0d K' %0d Zc %0d iLS %0d ",
             "Ncb %0d k0 %0d E %0d/%0d lo %0d crc24 %0d"
           },
           name,
           v,
           rec.desc_err,
           rec.num_cb,
           rec.kprime,
           rec.zc,
           rec.ils,
           rec.ncb,
           rec.k0,
           rec.e_lo,
           rec.e_hi,
           rec.num_lo,
           rec.tb_crc24,
           e.desc_err,
           e.num_cb,
           e.kprime,
           e.zc,
           e.ils,
           e.ncb,
           e.k0,
           e.e_lo,
           e.e_hi,
           e.num_lo,
           e.tb_crc24
           ));
    end
  endtask

  // Unit models: take contexts, then report in order after a random delay
  typedef struct {
    int k;
    int r;
    longint due;
  } report_t;

  int ing_k = 0, harq_k = 0, out_k = 0, soft_k = 0;
  int cb_k = 0, cb_r = 0;
  int derived_total = 0;
  longint derive_cycles = 0;

  always @(posedge clk) if (u_dut.derive_busy) derive_cycles++;
  report_t ing_q[$], harq_q[$], out_q[$], status_q[$], soft_q[$];

  // Soft-output reports wait while soft_hold is set
  bit soft_hold = 1'b0;
  bit soft_delivered[NUM_DESC];
  int soft_done_v = 0;
  int era_issue = 0;

  function automatic int next_legal(input int k);
    int n;
    n = k;
    while (n < era_vec.size() && expect_vec[era_vec[n]].desc_err) n++;
    return n;
  endfunction

  // A legal job with soft_en
  function automatic bit soft_job(input int v);
    return !expect_vec[v].desc_err && desc_vec[v][416];
  endfunction

  function automatic int next_soft(input int k);
    int n;
    n = k;
    while (n < era_vec.size() && !soft_job(era_vec[n])) n++;
    return n;
  endfunction

  function automatic ym_tb_done_t make_done(input int k, input int which);
    ym_tb_done_t d;
    int v;
    v = era_vec[k];
    d.tag = desc_vec[v][15:0];
    case (which)
      0: d.err = len_err_vec[v];
      1: d.err = harq_err_vec[v];
      2: d.err = out_err_vec[v];
      default: d.err = soft_err_vec[v];
    endcase
    d.tb_crc_ok = (which == 2) ? tb_crc_vec[v] : 1'b0;
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || srst_clear) begin
      tb_ing_ready <= 1'b0;
      tb_harq_ready <= 1'b0;
      tb_out_ready <= 1'b0;
      tb_soft_ready <= 1'b0;
      cb_ready <= 1'b0;
      ing_done_valid <= 1'b0;
      harq_done_valid <= 1'b0;
      out_done_valid <= 1'b0;
      soft_done_valid <= 1'b0;
      status_valid <= 1'b0;
      ing_q.delete();
      harq_q.delete();
      out_q.delete();
      soft_q.delete();
      status_q.delete();
      ing_k = 0;
      harq_k = 0;
      out_k = 0;
      soft_k = 0;
      era_issue = 0;
      foreach (soft_delivered[v]) soft_delivered[v] = 1'b0;
      cb_k = 0;
      cb_r = 0;
    end else begin
      if (tb_ing_valid && tb_ing_ready) begin
        check_tb("tb_ing", tb_ing, ing_k);
        ing_q.push_back('{ing_k, 0, cycle + $urandom_range(400)});
        ing_k++;
        derived_total++;
      end
      if (tb_harq_valid && tb_harq_ready) begin
        check_tb("tb_harq", tb_harq, harq_k);
        harq_q.push_back('{harq_k, 0, cycle + $urandom_range(600)});
        harq_k++;
      end
      if (tb_out_valid && tb_out_ready) begin
        check_tb("tb_out", tb_out, out_k);
        out_q.push_back('{out_k, 0, cycle + $urandom_range(800)});
        out_k++;
      end
      if (tb_soft_valid && tb_soft_ready) begin
        soft_k = next_soft(soft_k);
        check_tb("tb_soft", tb_soft, soft_k);
        if (soft_k < era_vec.size()) soft_q.push_back('{soft_k, 0, cycle + $urandom_range(1000)});
        soft_k++;
      end
      if (cb_valid && cb_ready) begin
        int v;
        expect_t e;
        cb_k = next_legal(cb_k);
        if (cb_k >= era_vec.size()) begin
          fail("cb_rrec: block beyond the submitted jobs");
        end else begin
          v = era_vec[cb_k];
          e = expect_vec[v];
          if (cb.tag != desc_vec[v][15:0] || cb.cb_idx != 8'(cb_r) || cb.num_cb != e.num_cb
              || cb.cb_last != (cb_r == e.num_cb - 1) || cb.bg2 != desc_vec[v][16]
              || cb.zc != e.zc || cb.ils != e.ils || cb.kprime != e.kprime || cb.ncb != e.ncb
              || cb.k0 != e.k0 || cb.e != ((cb_r < e.num_lo) ? e.e_lo : e.e_hi)
              || cb.tb_crc24 != e.tb_crc24 || cb.early_term != desc_vec[v][21]
              || cb.offset_ms != desc_vec[v][22] || cb.ms_offset != desc_vec[v][51:48]
              || cb.pre_iter != desc_vec[v][37:36] || cb.max_iter != desc_vec[v][45:40]
              || cb.harq_en != desc_vec[v][19] || cb.compand != desc_vec[v][20]
              || cb.budget_en != desc_vec[v][384] || cb.slot != desc_vec[v][391:388]
              || cb.min_iter != desc_vec[v][397:392] || cb.deadline != desc_vec[v][191:160]
              || cb.blocks_after != BLK_AFTER_W'(e.num_cb - 1 - cb_r + desc_vec[v][411:400])
              || cb.soft_en != desc_vec[v][416] || cb.soft_mode != desc_vec[v][417]) begin
            fail($sformatf("cb_rrec: vector %0d block %0d", v, cb_r));
          end
          status_q.push_back('{cb_k, cb_r, cycle + $urandom_range(300)});
          cb_r++;
          if (cb_r == e.num_cb) begin
            cb_r = 0;
            cb_k++;
          end
        end
      end

      tb_ing_ready <= ($urandom_range(99) >= bp_unit);
      tb_harq_ready <= ($urandom_range(99) >= bp_unit);
      tb_out_ready <= ($urandom_range(99) >= bp_unit);
      tb_soft_ready <= ($urandom_range(99) >= bp_unit);
      cb_ready <= ($urandom_range(99) >= bp_unit);

      // Reports in order, each after its due cycle
      if (ing_done_valid && ing_done_ready) ing_done_valid <= 1'b0;
      if ((!ing_done_valid || ing_done_ready) && ing_q.size() != 0 && ing_q[0].due <= cycle) begin
        ing_done_valid <= 1'b1;
        ing_done <= make_done(ing_q[0].k, 0);
        void'(ing_q.pop_front());
      end
      if (harq_done_valid && harq_done_ready) harq_done_valid <= 1'b0;
      if ((!harq_done_valid || harq_done_ready) && harq_q.size() != 0 && harq_q[0].due <= cycle) begin
        harq_done_valid <= 1'b1;
        harq_done <= make_done(harq_q[0].k, 1);
        void'(harq_q.pop_front());
      end
      if (out_done_valid && out_done_ready) out_done_valid <= 1'b0;
      if ((!out_done_valid || out_done_ready) && out_q.size() != 0 && out_q[0].due <= cycle) begin
        out_done_valid <= 1'b1;
        out_done <= make_done(out_q[0].k, 2);
        void'(out_q.pop_front());
      end
      if (soft_done_valid && soft_done_ready) begin
        soft_done_valid <= 1'b0;
        soft_delivered[soft_done_v] = 1'b1;
      end
      if ((!soft_done_valid || soft_done_ready) && soft_q.size() != 0 && soft_q[0].due <= cycle
          && !soft_hold) begin
        soft_done_valid <= 1'b1;
        soft_done <= make_done(soft_q[0].k, 3);
        soft_done_v = era_vec[soft_q[0].k];
        void'(soft_q.pop_front());
      end
      if (status_valid && status_ready) status_valid <= 1'b0;
      if ((!status_valid || status_ready) && status_q.size() != 0 && status_q[0].due <= cycle) begin
        int v;
        v = era_vec[status_q[0].k];
        status_valid <= 1'b1;
        status.cb_idx <= 8'(status_q[0].r);
        status.cb_last <= (status_q[0].r == expect_vec[v].num_cb - 1);
        {status.crc_ok, status.iters} <= cb_status_vec[v][status_q[0].r];
        status.budget_stop <= stop_vec[v][status_q[0].r];
        status.late <= late_vec[v][status_q[0].r];
        status.end_time <= end_vec[v][status_q[0].r];
        void'(status_q.pop_front());
      end
    end
  end

  // A soft_en job's entry is issued only after its soft-output report
  always @(posedge clk) begin
    if (rst_n && !srst_clear && u_dut.u_cmpl.issue) begin
      if (era_issue >= era_vec.size()) begin
        fail("completion issued beyond the submitted jobs");
      end else if (soft_job(era_vec[era_issue]) && !soft_delivered[era_vec[era_issue]]) begin
        fail($sformatf("completion of vector %0d issued before its soft-output report", era_vec[era_issue]));
      end
      era_issue = era_issue + 1;
    end
  end

  // Other units drain for a random time after the quiesce
  int idle_wait = 0;
  int min_drain = 1;
  int quiesce_starts = 0;
  bit drained = 1'b0;
  always @(posedge clk) begin
    if (!srst_quiesce) drained = 1'b0;
    if (!rst_n) begin
      axi_idle <= 1'b1;
    end else if (srst_quiesce && !drained) begin
      drained = 1'b1;
      quiesce_starts++;
      idle_wait = $urandom_range(200 + min_drain, min_drain);
      axi_idle <= 1'b0;
    end else if (idle_wait > 1) begin
      idle_wait--;
    end else if (idle_wait == 1) begin
      idle_wait = 0;
      axi_idle <= 1'b1;
    end
    if (srst_clear && !axi_idle) fail("soft-reset clear while a unit is busy");
  end

  // Event pulses counted by the testbench
  int tag_drop_count = 0, block_count = 0, iter_count = 0, soft_block_count = 0;
  int core_block_count[2] = '{0, 0};
  int both_iter_cycles = 0;
  bit pulses_on = 1'b0;
  bit tag_drop_on_write = 1'b0;
  bit tag_drop_force = 1'b0;
  logic tag_drop_r;
  logic perf_soft_r;
  bit soft_pulse_force = 1'b0;
  bit soft_pulse_on_write = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_drop_r <= 1'b0;
      perf_block <= 1'b0;
      perf_soft_r <= 1'b0;
      perf_core_block <= '0;
      perf_iter <= '0;
    end else begin
      if (tag_drop) tag_drop_count++;
      if (perf_block) block_count++;
      if (perf_soft_block) soft_block_count++;
      iter_count += $countones(perf_iter);
      if (&perf_iter && DEC_CORES > 1) both_iter_cycles++;
      for (int c = 0; c < int'(DEC_CORES); c++) begin
        if (perf_core_block[c]) core_block_count[c]++;
        perf_core_block[c] <= pulses_on && ($urandom_range(99) < 5);
        perf_iter[c] <= pulses_on && ($urandom_range(99) < 20);
      end
      tag_drop_r <= pulses_on && ($urandom_range(999) < 3);
      perf_block <= pulses_on && ($urandom_range(99) < 5);
      perf_soft_r <= pulses_on && ($urandom_range(99) < 4);
    end
  end
  assign tag_drop = tag_drop_r || tag_drop_force || (tag_drop_on_write && u_dut.u_regs.do_write);
  assign perf_soft_block = perf_soft_r || soft_pulse_force || (soft_pulse_on_write && u_dut.u_regs.do_write);

  // Drive encode events from the tests, the traffic run or register writes
  logic [ENC_EVENTS-1:0] enc_event_force = '0;
  logic [ENC_EVENTS-1:0] enc_event_random;
  logic [ENC_EVENTS-1:0] enc_event_on_write = '0;
  int enc_event_count[ENC_EVENTS];
  assign enc_events = enc_event_force | enc_event_random | (u_dut.u_regs.do_write ? enc_event_on_write : '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_event_random <= '0;
    end else begin
      for (int i = 0; i < ENC_EVENTS; i++) if (enc_events[i]) enc_event_count[i]++;
      enc_event_random[EV_CMPL] <= pulses_on && ($urandom_range(99) < 3);
      enc_event_random[EV_CMPL_WRITE_ERR] <= pulses_on && ($urandom_range(999) < 1);
      enc_event_random[EV_HALT] <= pulses_on && ($urandom_range(999) < 2);
      enc_event_random[EV_DESC_ERR] <= pulses_on && ($urandom_range(99) < 2);
      enc_event_random[EV_READ_ERR] <= pulses_on && ($urandom_range(99) < 2);
      enc_event_random[EV_OUT_ERR] <= pulses_on && ($urandom_range(99) < 2);
      enc_event_random[EV_PERF_BLOCK] <= pulses_on && ($urandom_range(99) < 5);
    end
  end

  // Model the encode soft reset
  int enc_srst_cycles = 40;
  int enc_srst_wait = 0;
  int enc_requests = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      enc_srst_active <= 1'b0;
      enc_srst_clear <= 1'b0;
      enc_srst_wait = 0;
    end else begin
      enc_srst_clear <= 1'b0;
      if (enc_srst_request) begin
        enc_requests++;
        if (enc_srst_active) fail("encode soft-reset request while one is in progress");
      end
      if (enc_srst_clear) begin
        enc_srst_active <= 1'b0;
      end else if (enc_srst_active) begin
        if (enc_srst_wait > 1) enc_srst_wait--;
        else enc_srst_clear <= 1'b1;
      end else if (enc_srst_request) begin
        enc_srst_active <= 1'b1;
        enc_srst_wait = enc_srst_cycles;
      end
    end
  end

  // Track the soft-reset phase ({clear, in progress}) of the cycle in which each register write
  // takes effect, which is the cycle before its B response is offered. The decode phase is rebuilt
  // from the CONTROL write and o_srst_clear rather than taken from the design.
  bit dec_srst_on = 1'b0;
  bit bvalid_prev = 1'b0;
  longint enc_request_cycle = -1;
  longint write_effect_cycle = 0;
  logic [1:0] dec_phase_prev = '0;
  logic [1:0] enc_phase_prev = '0;
  logic [1:0] write_dec_phase = '0;
  logic [1:0] write_enc_phase = '0;
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_srst_on = 1'b0;
      bvalid_prev = 1'b0;
      dec_phase_prev = '0;
      enc_phase_prev = '0;
    end else begin
      if (s_bvalid && !bvalid_prev) begin
        write_effect_cycle = cycle - 1;
        write_dec_phase = dec_phase_prev;
        write_enc_phase = enc_phase_prev;
        if (s_awaddr[AXIL_ADDR_W-1:2] == REG_CONTROL[AXIL_ADDR_W-1:2] && s_wstrb[0] && s_wdata[1]
            && !dec_phase_prev[0])
          dec_srst_on = 1'b1;
        if (s_awaddr[AXIL_ADDR_W-1:2] == REG_ENC_CONTROL[AXIL_ADDR_W-1:2] && s_wstrb[0] && s_wdata[1]
            && !enc_phase_prev[0] && enc_request_cycle != cycle - 1)
          fail("encode soft-reset request not in the cycle the ENC_CONTROL write takes effect");
      end
      if (enc_srst_request) enc_request_cycle = cycle;
      if (srst_clear && !dec_srst_on) fail("decode soft-reset clear without a SOFT_RESET write");
      dec_phase_prev = {srst_clear, dec_srst_on};
      enc_phase_prev = {enc_srst_clear, enc_srst_active};
      if (srst_clear) dec_srst_on = 1'b0;
      bvalid_prev = s_bvalid;
    end
  end

  // Flag any drop of the encode enable while a test watches it
  bit enc_enable_watch = 1'b0;
  always @(posedge clk) begin
    if (enc_enable_watch && enc_enable !== 1'b1) fail("encode enable dropped by a CONTROL write");
  end

  // Count statuses with the budget-stop bit
  int stop_count = 0;
  always @(posedge clk) begin
    if (rst_n && status_valid && status_ready && status.budget_stop) stop_count++;
  end

  // Model the time counter, loaded by TIME writes
  int time_loads = 0;
  logic [TIME_W-1:0] load_value;
  logic [TIME_W-1:0] load_base;
  always @(posedge clk) begin
    if (!rst_n) time_count <= '0;
    else if (time_load) time_count <= time_value;
    else time_count <= time_count + 1'b1;
    if (rst_n && time_load) begin
      time_loads++;
      load_value = time_value;
      load_base = time_count;
    end
  end

  initial begin
    for (int c = 0; c < int'(DEC_CORES); c++) iter_cycles[c] = '0;
  end

  // AXI4-Lite master
  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    fork
      begin
        repeat ($urandom_range(2)) @(posedge clk);
        s_awvalid <= 1'b1;
        s_awaddr <= addr;
        do @(posedge clk); while (!s_awready);
        s_awvalid <= 1'b0;
      end
      begin
        repeat ($urandom_range(2)) @(posedge clk);
        s_wvalid <= 1'b1;
        s_wdata <= data;
        s_wstrb <= strb;
        do @(posedge clk); while (!s_wready);
        s_wvalid <= 1'b0;
      end
    join
    repeat ($urandom_range(2)) @(posedge clk);
    s_bready <= 1'b1;
    do @(posedge clk); while (!s_bvalid);
    s_bready <= 1'b0;
    if (s_bresp != AXI_RESP_OKAY) fail("register write response");
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    repeat ($urandom_range(1)) @(posedge clk);
    s_arvalid <= 1'b1;
    s_araddr <= addr;
    do @(posedge clk); while (!s_arready);
    s_arvalid <= 1'b0;
    repeat ($urandom_range(2)) @(posedge clk);
    s_rready <= 1'b1;
    do @(posedge clk); while (!s_rvalid);
    s_rready <= 1'b0;
    data = s_rdata;
    if (s_rresp != AXI_RESP_OKAY) fail("register read response");
  endtask

  task automatic expect_reg(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    axil_read(addr, data);
    if (data !== value)
      fail($sformatf("%s: register %03h reads %08h, expected %08h", what, addr, data, value));
  endtask

  // Offer a write and a read in the same cycle and complete both
  task automatic access_together(input logic [AXIL_ADDR_W-1:0] write_addr, input logic [31:0] write_data,
                                 input logic [AXIL_ADDR_W-1:0] read_addr, output logic [31:0] read_data);
    s_arvalid <= 1'b1;
    s_araddr <= read_addr;
    s_awvalid <= 1'b1;
    s_awaddr <= write_addr;
    s_wvalid <= 1'b1;
    s_wdata <= write_data;
    s_wstrb <= 4'hF;
    fork
      begin
        do @(posedge clk); while (!s_arready);
        s_arvalid <= 1'b0;
        s_rready <= 1'b1;
        do @(posedge clk); while (!s_rvalid);
        s_rready <= 1'b0;
        read_data = s_rdata;
        if (s_rresp != AXI_RESP_OKAY) fail("register read response");
      end
      begin
        do @(posedge clk); while (!s_awready);
        s_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_wready);
        s_wvalid <= 1'b0;
      end
    join
    s_bready <= 1'b1;
    do @(posedge clk); while (!s_bvalid);
    s_bready <= 1'b0;
    if (s_bresp != AXI_RESP_OKAY) fail("register write response");
  endtask

  // Wait for the clear of a soft reset and access the slave in the first cycle after it
  task automatic access_after_clear(input bit encode, input logic [AXIL_ADDR_W-1:0] write_addr,
                                    input logic [31:0] write_data, input logic [AXIL_ADDR_W-1:0] read_addr,
                                    output logic [31:0] read_data);
    do @(posedge clk); while (!(encode ? enc_srst_clear : srst_clear));
    access_together(write_addr, write_data, read_addr, read_data);
  endtask

  // Apply reset and access the slave in the first cycle after it
  task automatic apply_reset();
    logic [31:0] data;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    if (s_awready || s_wready || s_arready || s_bvalid || s_rvalid || arvalid || c_awvalid
        || c_wvalid || tb_ing_valid || tb_soft_valid || cb_valid || status_ready || soft_done_ready
        || rready || enc_srst_request)
      fail("ready or valid high in reset");
    rst_n <= 1'b1;
    access_together(REG_IRQ_ENABLE, 32'h5, REG_ID, data);
    if (data != ID_VALUE) fail("read in the first cycle after reset");
    axil_read(REG_IRQ_ENABLE, data);
    if (data != 32'h5) fail("write in the first cycle after reset");
    axil_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Check that a TIME read lies between the counter values around it
  task automatic check_time_read(input string what);
    logic [31:0] data;
    logic [31:0] start;
    start = time_count;
    axil_read(REG_TIME, data);
    if (data - start > time_count - start)
      fail($sformatf("%s: TIME reads %08h outside %08h to %08h", what, data, start, time_count));
  endtask

  // Load TIME with a strobed write and compare with the merge of the counter
  int time_writes = 0;

  task automatic time_write(input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] merged;
    axil_write(REG_TIME, data, strb);
    time_writes++;
    if (time_loads != time_writes) begin
      fail($sformatf("%0d TIME loads after %0d writes", time_loads, time_writes));
      return;
    end
    merged = load_base;
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    if (load_value != merged)
      fail($sformatf("TIME write %08h strobes %b over %08h loaded %08h", data, strb, load_base, load_value));
    check_time_read("TIME after a write");
  endtask

  // Check the registers of the iteration budget
  task automatic budget_register_test();
    logic [31:0] data;
    $display("ym_front_tb: budget registers");

    // TIME follows the counter and a write loads the merged value
    check_time_read("TIME after reset");
    time_write(32'h1234_5678, 4'hF);
    time_write(32'hAABB_CCDD, 4'b1000);
    time_write(32'h0000_00EE, 4'b0001);
    time_write(32'h5555_5555, 4'b0000);
    time_write(32'hFFFF_FFF0, 4'hF);
    repeat (40) @(posedge clk);
    check_time_read("TIME across its wrap");
    axil_write(REG_DESC_BASE_HI, 32'h0);
    if (time_loads != time_writes) fail("a write of another register loaded TIME");

    // BUDGET_RESERVE keeps 16 bits and merges strobed bytes
    axil_write(REG_BUDGET_RESERVE, 32'hFFFF_FFFF);
    expect_reg(REG_BUDGET_RESERVE, 32'h0000_FFFF, "BUDGET_RESERVE width");
    if (reserve_unit != 16'hFFFF) fail("o_reserve_unit after a write");
    axil_write(REG_BUDGET_RESERVE, 32'hAABB_CCDD, 4'b0010);
    expect_reg(REG_BUDGET_RESERVE, 32'h0000_CCFF, "BUDGET_RESERVE strobes");
    axil_write(REG_BUDGET_RESERVE, 32'h1234_565A, 4'b1101);
    expect_reg(REG_BUDGET_RESERVE, 32'h0000_CC5A, "BUDGET_RESERVE upper bytes");
    if (reserve_unit != 16'hCC5A) fail("o_reserve_unit after a strobed write");

    // ITER_CYCLES follow their inputs and ignore writes
    for (int c = 0; c < int'(DEC_CORES); c++) iter_cycles[c] = 16'(16'hA000 + 16'h0111 * c);
    axil_write(REG_ITER_CYCLES, 32'h5);
    axil_write(REG_ITER_CYCLES + 12'h4, 32'h5);
    expect_reg(REG_ITER_CYCLES, 32'h0000_A000, "ITER_CYCLES0");
    expect_reg(REG_ITER_CYCLES + 12'h4, (DEC_CORES > 1) ? 32'h0000_A111 : 32'h0, "ITER_CYCLES1");
    for (int c = 0; c < int'(DEC_CORES); c++) iter_cycles[c] = 16'(16'h0FFF - c);
    expect_reg(REG_ITER_CYCLES, 32'h0000_0FFF, "ITER_CYCLES0 follows its input");

    // Count one event, clear, then clear in the cycle of an event
    force u_dut.budget_stop_event = 1'b1;
    force u_dut.deadline_event = 1'b1;
    @(posedge clk);
    release u_dut.budget_stop_event;
    release u_dut.deadline_event;
    @(posedge clk);
    expect_reg(REG_PERF_BUDGET_STOPS, 32'h1, "PERF_BUDGET_STOPS event");
    expect_reg(REG_ERR_DEADLINE, 32'h1, "ERR_DEADLINE event");
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_DEADLINE, "deadline cause");
    if (irq) fail("deadline interrupt while disabled");
    axil_write(REG_IRQ_ENABLE, 32'h1 << IRQ_DEADLINE);
    @(posedge clk);
    if (!irq) fail("deadline interrupt not raised");
    axil_write(REG_PERF_BUDGET_STOPS, 32'h0, 4'h0);
    expect_reg(REG_PERF_BUDGET_STOPS, 32'h0, "PERF_BUDGET_STOPS cleared by a write without strobes");
    axil_write(REG_ERR_DEADLINE, 32'hFFFF_FFFF);
    expect_reg(REG_ERR_DEADLINE, 32'h0, "ERR_DEADLINE cleared by a write");
    force u_dut.budget_stop_event = u_dut.u_regs.do_write;
    axil_write(REG_PERF_BUDGET_STOPS, 32'h0);
    release u_dut.budget_stop_event;
    force u_dut.deadline_event = u_dut.u_regs.do_write;
    axil_write(REG_ERR_DEADLINE, 32'h0);
    release u_dut.deadline_event;
    expect_reg(REG_PERF_BUDGET_STOPS, 32'h1, "PERF_BUDGET_STOPS event in the clearing cycle");
    expect_reg(REG_ERR_DEADLINE, 32'h1, "ERR_DEADLINE event in the clearing cycle");

    // Let the deadline cause win over its clear, then clear it
    force u_dut.deadline_event = u_dut.u_regs.do_write;
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_DEADLINE);
    release u_dut.deadline_event;
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_DEADLINE, "deadline set wins over clear");
    expect_reg(REG_ERR_DEADLINE, 32'h2, "ERR_DEADLINE after the set-wins write");
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_DEADLINE, 4'b1110);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_DEADLINE, "deadline clear needs the strobe of byte 0");
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_DEADLINE);
    expect_reg(REG_IRQ_STATUS, 32'h0, "deadline write-1-to-clear");
    @(posedge clk);
    if (irq) fail("deadline interrupt not cleared");
    axil_write(REG_IRQ_ENABLE, 32'h0);
    axil_write(REG_PERF_BUDGET_STOPS, 32'h0);
    axil_write(REG_ERR_DEADLINE, 32'h0);
    data = 0;
  endtask

  // Count soft-output blocks, clear by a write, and count an event in the clearing cycle
  task automatic soft_register_test();
    $display("ym_front_tb: soft-output block counter");
    soft_pulse_force = 1'b1;
    repeat (3) @(posedge clk);
    soft_pulse_force = 1'b0;
    @(posedge clk);
    expect_reg(REG_PERF_SOFT_BLOCKS, 32'h3, "PERF_SOFT_BLOCKS events");
    axil_write(REG_PERF_SOFT_BLOCKS, 32'hFFFF_FFFF, 4'h0);
    expect_reg(REG_PERF_SOFT_BLOCKS, 32'h0, "PERF_SOFT_BLOCKS cleared by a write without strobes");
    soft_pulse_on_write = 1'b1;
    axil_write(REG_PERF_SOFT_BLOCKS, 32'h0);
    soft_pulse_on_write = 1'b0;
    expect_reg(REG_PERF_SOFT_BLOCKS, 32'h1, "PERF_SOFT_BLOCKS event in the clearing cycle");
    axil_write(REG_PERF_SOFT_BLOCKS, 32'h0);
    expect_reg(REG_PERF_SOFT_BLOCKS, 32'h0, "PERF_SOFT_BLOCKS cleared");
    soft_block_count = 0;
  endtask

  // Read an encode register and compare the output that carries it
  task automatic expect_enc_reg(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] value,
                                input string what);
    logic [31:0] port;
    expect_reg(addr, value, what);
    case (addr)
      REG_ENC_CONTROL: port = {31'd0, enc_enable};
      REG_ENC_DESC_BASE_LO: port = enc_desc_base[31:0];
      REG_ENC_DESC_BASE_HI: port = enc_desc_base[63:32];
      REG_ENC_DESC_SIZE: port = 32'(enc_desc_size);
      REG_ENC_DESC_PROD: port = 32'(enc_desc_prod);
      REG_ENC_CMPL_BASE_LO: port = enc_cmpl_base[31:0];
      REG_ENC_CMPL_BASE_HI: port = enc_cmpl_base[63:32];
      REG_ENC_CMPL_SIZE: port = 32'(enc_cmpl_size);
      REG_ENC_CMPL_CONS: port = 32'(enc_cmpl_cons);
      default: port = value;
    endcase
    if (addr == REG_ENC_CONTROL) port[ENC_CONTROL_SOFT_RESET] = value[ENC_CONTROL_SOFT_RESET];
    if (port !== value)
      fail($sformatf("%s: output of register %03h is %08h, expected %08h", what, addr, port, value));
  endtask

  // Raise encode events for some cycles
  task automatic enc_pulse(input logic [ENC_EVENTS-1:0] which, input int cycles = 1);
    enc_event_force <= which;
    repeat (cycles) @(posedge clk);
    enc_event_force <= '0;
    @(posedge clk);
  endtask

  // Start an encode soft reset that keeps the enable and wait for its end
  task automatic enc_soft_reset();
    logic [31:0] data;
    axil_read(REG_ENC_CONTROL, data);
    axil_write(REG_ENC_CONTROL, data | (32'h1 << ENC_CONTROL_SOFT_RESET));
    do axil_read(REG_ENC_CONTROL, data); while (data[ENC_CONTROL_SOFT_RESET]);
  endtask

  // Check the size rules of an encode ring
  task automatic enc_size_test(input logic [AXIL_ADDR_W-1:0] addr, input string name);
    axil_write(addr, 32'd0);
    expect_enc_reg(addr, 32'd1, {name, " write of 0"});
    axil_write(addr, 32'd65537);
    expect_enc_reg(addr, 32'd1, {name, " write above 65536"});
    axil_write(addr, 32'hFFFF_FFFF);
    expect_enc_reg(addr, 32'd1, {name, " write of all ones"});
    axil_write(addr, 32'd65536);
    expect_enc_reg(addr, 32'd65536, {name, " of 65536"});
    axil_write(addr, 32'h0000_0000, 4'b0100);
    expect_enc_reg(addr, 32'd65536, {name, " strobed write that merges to 0"});
    axil_write(addr, 32'h0000_0020, 4'b0001);
    expect_enc_reg(addr, 32'd65536, {name, " strobed write that merges above 65536"});
    axil_write(addr, 32'd2);
    expect_enc_reg(addr, 32'd2, {name, " of 2"});
    axil_write(addr, 32'h0000_1234, 4'b0010);
    expect_enc_reg(addr, 32'h0000_1202, {name, " strobed write in range"});
  endtask

  // Check the index rules of an encode ring
  task automatic enc_index_test(input logic [AXIL_ADDR_W-1:0] size_addr, input logic [AXIL_ADDR_W-1:0] addr,
                                input string name);
    axil_write(size_addr, 32'd16);
    axil_write(addr, 32'd16);
    expect_enc_reg(addr, 32'd0, {name, " at the size"});
    axil_write(addr, 32'd15);
    expect_enc_reg(addr, 32'd15, {name, " below the size"});
    axil_write(addr, 32'h0000_0100, 4'b0010);
    expect_enc_reg(addr, 32'd15, {name, " strobed write that merges above the size"});
    axil_write(addr, 32'h0000_0107, 4'b0001);
    expect_enc_reg(addr, 32'd7, {name, " strobed write in range"});
    axil_write(addr, 32'hFFFF_FFFF);
    expect_enc_reg(addr, 32'd7, {name, " write of all ones"});
    axil_write(size_addr, 32'd65536);
    axil_write(addr, 32'd65535);
    expect_enc_reg(addr, 32'd65535, {name, " of 65535"});
    axil_write(addr, 32'd0);
    expect_enc_reg(addr, 32'd0, {name, " of 0"});
  endtask

  // Check the encode registers
  task automatic enc_register_test();
    int requests;
    $display("ym_front_tb: encode registers");
    requests = enc_requests;

    // Check the enable bit and strobes
    axil_write(REG_ENC_CONTROL, 32'hFFFF_FFFD);
    expect_enc_reg(REG_ENC_CONTROL, 32'h1, "ENC_CONTROL.ENABLE set");
    axil_write(REG_ENC_CONTROL, 32'h0, 4'hE);
    expect_enc_reg(REG_ENC_CONTROL, 32'h1, "ENC_CONTROL write without the strobe of byte 0");
    axil_write(REG_ENC_CONTROL, 32'h0);
    expect_enc_reg(REG_ENC_CONTROL, 32'h0, "ENC_CONTROL.ENABLE cleared");
    axil_write(REG_ENC_CONTROL, 32'h2, 4'h0);
    expect_enc_reg(REG_ENC_CONTROL, 32'h0, "ENC_CONTROL.SOFT_RESET without strobe");
    if (enc_requests != requests) fail("encode soft-reset request without a SOFT_RESET write");
    expect_reg(REG_CONTROL, 32'h0, "ENC_CONTROL writes leave CONTROL");

    // Check the ring bases
    axil_write(REG_ENC_DESC_BASE_LO, 32'hFFFF_FFFF);
    expect_enc_reg(REG_ENC_DESC_BASE_LO, 32'hFFFF_FFC0, "encode descriptor base alignment");
    axil_write(REG_ENC_DESC_BASE_HI, 32'h1122_3344);
    axil_write(REG_ENC_DESC_BASE_HI, 32'hAABB_CCDD, 4'b0100);
    expect_enc_reg(REG_ENC_DESC_BASE_HI, 32'h11BB_3344, "encode descriptor base strobes");
    axil_write(REG_ENC_CMPL_BASE_LO, 32'hFFFF_FFFF);
    expect_enc_reg(REG_ENC_CMPL_BASE_LO, 32'hFFFF_FFC0, "encode completion base alignment");
    axil_write(REG_ENC_CMPL_BASE_LO, 32'h0000_0040);
    expect_enc_reg(REG_ENC_CMPL_BASE_LO, 32'h0000_0040, "encode completion base on 64 bytes");
    axil_write(REG_ENC_CMPL_BASE_HI, 32'h5566_7788);
    expect_enc_reg(REG_ENC_CMPL_BASE_HI, 32'h5566_7788, "encode completion base high word");
    axil_write(REG_ENC_DESC_BASE_LO, 32'h0012_3480);
    expect_enc_reg(REG_ENC_DESC_BASE_LO, 32'h0012_3480, "encode descriptor base on 64 bytes");
    expect_reg(REG_DESC_BASE_LO, 32'hFFFF_FFC0, "decode descriptor base kept");
    expect_reg(REG_CMPL_BASE_LO, 32'hFFFF_FF00, "decode completion base kept");

    // Sizes and indices
    enc_size_test(REG_ENC_DESC_SIZE, "ENC_DESC_SIZE");
    enc_size_test(REG_ENC_CMPL_SIZE, "ENC_CMPL_SIZE");
    enc_index_test(REG_ENC_DESC_SIZE, REG_ENC_DESC_PROD, "ENC_DESC_PROD");
    enc_index_test(REG_ENC_CMPL_SIZE, REG_ENC_CMPL_CONS, "ENC_CMPL_CONS");
    axil_write(REG_ENC_DESC_SIZE, 32'd16);
    axil_write(REG_ENC_CMPL_SIZE, 32'd8);
    expect_reg(REG_DESC_SIZE, 32'd100, "decode ring size kept");
    expect_reg(REG_CMPL_SIZE, 32'd7, "decode completion ring size kept");

    // Check the read-only indices
    enc_desc_cons <= 16'hA5C3;
    enc_cmpl_prod <= 16'h3C5A;
    @(posedge clk);
    axil_write(REG_ENC_DESC_CONS, 32'h0);
    axil_write(REG_ENC_CMPL_PROD, 32'h0);
    expect_reg(REG_ENC_DESC_CONS, 32'h0000_A5C3, "ENC_DESC_CONS follows its input");
    expect_reg(REG_ENC_CMPL_PROD, 32'h0000_3C5A, "ENC_CMPL_PROD follows its input");
    enc_desc_cons <= '0;
    enc_cmpl_prod <= '0;
    @(posedge clk);
    expect_reg(REG_ENC_DESC_CONS, 32'h0, "ENC_DESC_CONS back to 0");

    // Check the encode state in STATUS
    axil_write(REG_PERF_BUSY, 32'h0);
    enc_busy <= 1'b1;
    @(posedge clk);
    expect_reg(REG_STATUS, 32'h1 << STATUS_ENC_BUSY, "STATUS.ENC_BUSY");
    repeat (50) @(posedge clk);
    expect_reg(REG_PERF_BUSY, 32'h0, "PERF_BUSY while only the encode direction is busy");
    enc_halted <= 1'b1;
    @(posedge clk);
    expect_reg(REG_STATUS, (32'h1 << STATUS_ENC_BUSY) | (32'h1 << STATUS_ENC_RING_HALTED),
               "STATUS.ENC_RING_HALTED");
    enc_busy <= 1'b0;
    @(posedge clk);
    expect_reg(REG_STATUS, 32'h1 << STATUS_ENC_RING_HALTED, "STATUS.ENC_BUSY cleared");
    enc_halted <= 1'b0;
    @(posedge clk);
    expect_reg(REG_STATUS, 32'h0, "STATUS.ENC_RING_HALTED cleared");

    // Check the encode completion cause
    enc_pulse(ENC_EVENTS'(1 << EV_CMPL));
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_CMPL, "ENC_CMPL cause");
    if (irq) fail("interrupt while the encode causes are disabled");
    axil_write(REG_IRQ_ENABLE, ~(32'h1 << IRQ_ENC_CMPL));
    @(posedge clk);
    if (irq) fail("interrupt from a disabled ENC_CMPL cause");
    axil_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ENC_CMPL);
    @(posedge clk);
    if (!irq) fail("interrupt not raised for ENC_CMPL");
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_CMPL, 4'b1110);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_CMPL, "ENC_CMPL clear needs the strobe of byte 0");
    enc_event_on_write <= ENC_EVENTS'(1 << EV_CMPL);
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_CMPL);
    enc_event_on_write <= '0;
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_CMPL, "ENC_CMPL set wins over clear");
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_CMPL);
    expect_reg(REG_IRQ_STATUS, 32'h0, "ENC_CMPL write-1-to-clear");
    @(posedge clk);
    if (irq) fail("ENC_CMPL interrupt not cleared");

    // Check the ring-halt cause
    enc_pulse(ENC_EVENTS'(1 << EV_HALT));
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_RING_HALT, "ENC_RING_HALT cause");
    if (irq) fail("interrupt from a disabled ENC_RING_HALT cause");
    axil_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ENC_RING_HALT);
    @(posedge clk);
    if (!irq) fail("interrupt not raised for ENC_RING_HALT");
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_RING_HALT);
    expect_reg(REG_IRQ_STATUS, 32'h0, "ENC_RING_HALT write-1-to-clear");

    // Check a completion write error
    axil_write(REG_ENC_ERR_WRITE, 32'h0);
    enc_pulse(ENC_EVENTS'(1 << EV_CMPL_WRITE_ERR));
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_CMPL_WRITE_ERR, "ENC_CMPL_WRITE_ERR cause");
    expect_reg(REG_STATUS, 32'h1 << STATUS_ENC_CMPL_WRITE_ERR, "STATUS.ENC_CMPL_WRITE_ERR");
    expect_reg(REG_ENC_ERR_WRITE, 32'h1, "ENC_ERR_WRITE counts a completion write error");
    if (irq) fail("interrupt from a disabled ENC_CMPL_WRITE_ERR cause");
    axil_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ENC_CMPL_WRITE_ERR);
    @(posedge clk);
    if (!irq) fail("interrupt not raised for ENC_CMPL_WRITE_ERR");
    axil_write(REG_STATUS, 32'hFFFF_FFFF);
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_CMPL_WRITE_ERR);
    expect_reg(REG_IRQ_STATUS, 32'h0, "ENC_CMPL_WRITE_ERR write-1-to-clear");
    @(posedge clk);
    if (irq) fail("ENC_CMPL_WRITE_ERR interrupt not cleared");
    repeat (20) @(posedge clk);
    expect_reg(REG_STATUS, 32'h1 << STATUS_ENC_CMPL_WRITE_ERR, "STATUS.ENC_CMPL_WRITE_ERR is sticky");

    // Clear the decode causes alone
    enc_pulse(ENC_EVENTS'((1 << EV_CMPL) | (1 << EV_HALT) | (1 << EV_CMPL_WRITE_ERR)));
    axil_write(REG_IRQ_ENABLE, 32'hFF);
    axil_write(REG_IRQ_STATUS, 32'h1F);
    expect_reg(REG_IRQ_STATUS, 32'hE0, "decode causes cleared, encode causes kept");
    if (!irq) fail("interrupt with the encode causes enabled");
    axil_write(REG_IRQ_STATUS, 32'hE0);
    expect_reg(REG_IRQ_STATUS, 32'h0, "encode causes cleared");
    axil_write(REG_IRQ_ENABLE, 32'h0);

    // Count events
    foreach (enc_event_count[i]) enc_event_count[i] = 0;
    axil_write(REG_ENC_ERR_DESC, 32'h0);
    axil_write(REG_ENC_ERR_READ, 32'h0);
    axil_write(REG_ENC_ERR_WRITE, 32'h0);
    axil_write(REG_ENC_PERF_BLOCKS, 32'h0);
    enc_pulse(ENC_EVENTS'(1 << EV_DESC_ERR), 3);
    enc_pulse(ENC_EVENTS'(1 << EV_READ_ERR), 2);
    enc_pulse(ENC_EVENTS'(1 << EV_OUT_ERR));
    enc_pulse(ENC_EVENTS'((1 << EV_OUT_ERR) | (1 << EV_CMPL_WRITE_ERR)));
    enc_pulse(ENC_EVENTS'(1 << EV_PERF_BLOCK), 4);
    expect_reg(REG_ENC_ERR_DESC, 32'd3, "ENC_ERR_DESC events");
    expect_reg(REG_ENC_ERR_READ, 32'd2, "ENC_ERR_READ events");
    expect_reg(REG_ENC_ERR_WRITE, 32'd3, "ENC_ERR_WRITE events, two in one cycle");
    expect_reg(REG_ENC_PERF_BLOCKS, 32'd4, "ENC_PERF_BLOCKS events");
    expect_reg(REG_ERR_DESC, 32'd0, "encode events leave ERR_DESC");
    expect_reg(REG_ERR_WRITE, 32'd0, "encode events leave ERR_WRITE");
    expect_reg(REG_PERF_BLOCKS, 32'd0, "encode events leave PERF_BLOCKS");
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ENC_CMPL_WRITE_ERR, "only the write error raised a cause");
    axil_write(REG_IRQ_STATUS, 32'hE0);

    // Clear the counters
    axil_write(REG_ENC_ERR_DESC, 32'hFFFF_FFFF, 4'h0);
    expect_reg(REG_ENC_ERR_DESC, 32'h0, "ENC_ERR_DESC cleared by a write without strobes");
    axil_write(REG_ENC_ERR_READ, 32'h5);
    expect_reg(REG_ENC_ERR_READ, 32'h0, "ENC_ERR_READ cleared by a write");
    axil_write(REG_ENC_PERF_BLOCKS, 32'h0);
    expect_reg(REG_ENC_PERF_BLOCKS, 32'h0, "ENC_PERF_BLOCKS cleared by a write");
    enc_event_on_write <= ENC_EVENTS'(1 << EV_DESC_ERR);
    axil_write(REG_ENC_ERR_DESC, 32'h0);
    enc_event_on_write <= ENC_EVENTS'((1 << EV_OUT_ERR) | (1 << EV_CMPL_WRITE_ERR));
    axil_write(REG_ENC_ERR_WRITE, 32'h0);
    enc_event_on_write <= ENC_EVENTS'(1 << EV_PERF_BLOCK);
    axil_write(REG_ENC_PERF_BLOCKS, 32'h0);
    enc_event_on_write <= '0;
    expect_reg(REG_ENC_ERR_DESC, 32'h1, "ENC_ERR_DESC event in the clearing cycle");
    expect_reg(REG_ENC_ERR_WRITE, 32'h2, "ENC_ERR_WRITE two events in the clearing cycle");
    expect_reg(REG_ENC_PERF_BLOCKS, 32'h1, "ENC_PERF_BLOCKS event in the clearing cycle");
    axil_write(REG_IRQ_STATUS, 32'hE0);
    axil_write(REG_ENC_ERR_DESC, 32'h0);
    axil_write(REG_ENC_ERR_WRITE, 32'h0);
    axil_write(REG_ENC_PERF_BLOCKS, 32'h0);
    if (enc_requests != requests) fail("encode soft-reset request during the register test");
  endtask

  // Check register writes during an encode soft reset
  task automatic enc_soft_reset_test();
    logic [31:0] data;
    int requests;
    int quiesces;
    $display("ym_front_tb: encode soft reset");
    axil_write(REG_ENC_CONTROL, 32'h1);
    axil_write(REG_ENC_DESC_PROD, 32'd5);
    axil_write(REG_ENC_CMPL_CONS, 32'd3);
    axil_write(REG_DESC_PROD, 32'd4);
    axil_write(REG_ENC_ERR_READ, 32'h0);
    enc_pulse(ENC_EVENTS'(1 << EV_READ_ERR));
    enc_desc_cons <= 16'd2;
    enc_cmpl_prod <= 16'd1;
    enc_halted <= 1'b1;
    requests = enc_requests;
    quiesces = quiesce_starts;
    enc_srst_cycles = 300;

    // Start the soft reset
    axil_write(REG_ENC_CONTROL, 32'h3);
    if (enc_requests != requests + 1)
      fail($sformatf("%0d encode soft-reset requests for one write", enc_requests - requests));
    expect_enc_reg(REG_ENC_CONTROL, 32'h3, "encode soft reset in progress");
    expect_reg(
        REG_STATUS,
        (32'h1 << STATUS_ENC_SRST) | (32'h1 << STATUS_ENC_RING_HALTED) | (32'h1 << STATUS_ENC_CMPL_WRITE_ERR),
        "status during the encode soft reset");
    expect_reg(REG_CONTROL, 32'h0, "CONTROL during the encode soft reset");
    axil_write(REG_ENC_CONTROL, 32'h3);
    if (enc_requests != requests + 1) fail("SOFT_RESET write while it reads 1 raised a request");

    // Write registers of both directions
    axil_write(REG_IRQ_ENABLE, 32'h5);
    expect_reg(REG_IRQ_ENABLE, 32'h5, "IRQ_ENABLE write during the encode soft reset");
    axil_write(REG_ENC_DESC_PROD, 32'd6);
    expect_enc_reg(REG_ENC_DESC_PROD, 32'd5, "ENC_DESC_PROD write during the encode soft reset");
    axil_write(REG_ENC_CMPL_CONS, 32'd4);
    expect_enc_reg(REG_ENC_CMPL_CONS, 32'd3, "ENC_CMPL_CONS write during the encode soft reset");
    axil_write(REG_DESC_PROD, 32'd7);
    expect_reg(REG_DESC_PROD, 32'd7, "DESC_PROD write during the encode soft reset");
    axil_write(REG_CMPL_CONS, 32'd2);
    expect_reg(REG_CMPL_CONS, 32'd2, "CMPL_CONS write during the encode soft reset");

    // Write ENC_DESC_PROD and read ENC_CONTROL in the first cycle after the clear
    if (!enc_srst_active) begin
      fail("encode soft reset ended before its accesses");
    end else begin
      access_after_clear(1'b1, REG_ENC_DESC_PROD, 32'd2, REG_ENC_CONTROL, data);
      if (data !== 32'h1)
        fail($sformatf("ENC_CONTROL reads %08h in the first cycle after the encode soft reset", data));
    end
    enc_srst_cycles = 40;

    // Return the encode state to idle, as its own clear does
    enc_halted <= 1'b0;
    enc_desc_cons <= '0;
    enc_cmpl_prod <= '0;
    @(posedge clk);
    expect_enc_reg(REG_ENC_CONTROL, 32'h1, "encode soft reset keeps ENABLE and clears its bit");
    expect_enc_reg(REG_ENC_DESC_PROD, 32'd2, "ENC_DESC_PROD write in the first cycle after the clear");
    expect_enc_reg(REG_ENC_CMPL_CONS, 32'd0, "encode soft reset clears ENC_CMPL_CONS");
    expect_reg(REG_STATUS, 32'h0, "encode soft reset clears STATUS.ENC_CMPL_WRITE_ERR");
    expect_enc_reg(REG_ENC_DESC_BASE_LO, 32'h0012_3480, "encode soft reset keeps ENC_DESC_BASE_LO");
    expect_enc_reg(REG_ENC_DESC_BASE_HI, 32'h11BB_3344, "encode soft reset keeps ENC_DESC_BASE_HI");
    expect_enc_reg(REG_ENC_CMPL_BASE_LO, 32'h0000_0040, "encode soft reset keeps ENC_CMPL_BASE_LO");
    expect_enc_reg(REG_ENC_CMPL_BASE_HI, 32'h5566_7788, "encode soft reset keeps ENC_CMPL_BASE_HI");
    expect_enc_reg(REG_ENC_DESC_SIZE, 32'd16, "encode soft reset keeps ENC_DESC_SIZE");
    expect_enc_reg(REG_ENC_CMPL_SIZE, 32'd8, "encode soft reset keeps ENC_CMPL_SIZE");
    expect_reg(REG_ENC_ERR_READ, 32'd1, "encode soft reset keeps ENC_ERR_READ");
    expect_reg(REG_IRQ_ENABLE, 32'h5, "encode soft reset keeps IRQ_ENABLE");
    expect_reg(REG_DESC_PROD, 32'd7, "encode soft reset keeps DESC_PROD");
    expect_reg(REG_CMPL_CONS, 32'd2, "encode soft reset keeps CMPL_CONS");
    if (quiesce_starts != quiesces) fail("encode soft reset started a decode soft reset");
    if (enc_requests != requests + 1) fail("encode soft-reset requests after the clear");

    // Leave both directions idle
    axil_write(REG_ENC_CONTROL, 32'h0);
    axil_write(REG_ENC_DESC_PROD, 32'd0);
    axil_write(REG_ENC_ERR_READ, 32'h0);
    axil_write(REG_DESC_PROD, 32'd0);
    axil_write(REG_CMPL_CONS, 32'd0);
    axil_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Sweep index writes across the end of a soft reset. A write that takes effect in the clear
  // cycle must be ignored, and a later one applied.
  task automatic index_sweep(input bit encode);
    logic [AXIL_ADDR_W-1:0] size_addr;
    logic [AXIL_ADDR_W-1:0] index_addr;
    logic [1:0] phase;
    logic [31:0] data;
    int value;
    int clear_hits;
    int after_hits;
    int rounds;
    longint start;
    longint first_gap;
    size_addr = encode ? REG_ENC_DESC_SIZE : REG_DESC_SIZE;
    index_addr = encode ? REG_ENC_DESC_PROD : REG_DESC_PROD;
    $display("ym_front_tb: %s index writes across the end of the soft reset", encode ? "encode" : "decode");
    axil_write(size_addr, 32'd1000);
    clear_hits = 0;
    after_hits = 0;
    rounds = 0;
    first_gap = 1000;
    while ((clear_hits < 2 || after_hits < 2) && rounds < 200) begin
      rounds++;
      value = 0;
      if (encode) enc_srst_cycles = $urandom_range(30, 2);
      axil_write(encode ? REG_ENC_CONTROL : REG_CONTROL, 32'h2);
      @(negedge clk);
      start = write_effect_cycle;
      do begin
        value++;
        axil_write(index_addr, 32'(value));

        // Read the phase half a cycle later, to avoid a race with the monitor at the clock edge
        @(negedge clk);
        phase = encode ? write_enc_phase : write_dec_phase;

        // Check the earliest write inside the soft reset
        if (value == 1 && phase == 2'b01) begin
          if (write_effect_cycle - start < first_gap) first_gap = write_effect_cycle - start;
          axil_read(index_addr, data);
          if (data !== 32'd0)
            fail(
                $sformatf(
                "index write %0d cycles into the soft reset reads back %08h", write_effect_cycle - start, data
                ));
        end
      end while (phase == 2'b01 && value < 900);
      axil_read(index_addr, data);
      if (phase == 2'b11) begin
        clear_hits++;
        if (data !== 32'd0)
          fail($sformatf("index write %0d in the clear cycle reads back %08h", value, data));
      end else begin
        after_hits++;
        if (data !== 32'(value))
          fail($sformatf("index write %0d after the soft reset reads back %08h", value, data));
      end
      axil_write(index_addr, 32'd0);
    end
    $display("ym_front_tb: %0d rounds, %0d writes in the clear cycle, %0d after it, first %0d cycles in",
             rounds, clear_hits, after_hits, first_gap);
    if (clear_hits < 2 || after_hits < 2) fail("index writes did not reach both sides of the clear");
    enc_srst_cycles = 40;
    axil_write(size_addr, encode ? 32'd16 : 32'd100);
  endtask

  // Check that each control register holds only its own direction's bits
  task automatic control_split_test();
    logic [31:0] data;
    $display("ym_front_tb: control registers of the two directions");
    axil_write(REG_ENC_CONTROL, 32'h1);
    enc_enable_watch = 1'b1;
    axil_read(REG_CONTROL, data);
    axil_write(REG_CONTROL, data | 32'h1);
    axil_write(REG_CONTROL, data);
    axil_write(REG_CONTROL, 32'hFFFF_FFFD);
    expect_enc_reg(REG_ENC_CONTROL, 32'h1, "CONTROL writes leave ENC_CONTROL");
    expect_reg(REG_CONTROL, 32'h1, "CONTROL.ENABLE");
    enc_enable_watch = 1'b0;
    axil_write(REG_ENC_CONTROL, 32'h0);
    expect_reg(REG_CONTROL, 32'h1, "ENC_CONTROL write leaves CONTROL");
    axil_write(REG_ENC_CONTROL, 32'hFFFF_FFFD);
    expect_reg(REG_CONTROL, 32'h1, "ENC_CONTROL write of ones leaves CONTROL");
    axil_write(REG_CONTROL, 32'h0);
    expect_enc_reg(REG_ENC_CONTROL, 32'h1, "CONTROL write of 0 leaves ENC_CONTROL");
    axil_write(REG_ENC_CONTROL, 32'h0);
    expect_enc_reg(REG_ENC_CONTROL, 32'h0, "ENC_CONTROL cleared");
  endtask

  // Register map, access types and interrupt rules
  task automatic register_test();
    logic [31:0] data;
    int requests;
    logic [AXIL_ADDR_W-1:0] zero_regs [44];
    zero_regs = '{
        REG_PERF_SOFT_BLOCKS,
        REG_BUDGET_RESERVE,
        REG_PERF_BUDGET_STOPS,
        REG_ERR_DEADLINE,
        REG_ITER_CYCLES,
        REG_ITER_CYCLES + 12'h4,
        REG_DESC_BASE_LO,
        REG_DESC_BASE_HI,
        REG_DESC_PROD,
        REG_DESC_CONS,
        REG_CMPL_BASE_LO,
        REG_CMPL_BASE_HI,
        REG_CMPL_PROD,
        REG_CMPL_CONS,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_ERR_TAG,
        REG_ERR_DESC,
        REG_ERR_LENGTH,
        REG_ERR_HARQ,
        REG_ERR_WRITE,
        REG_PERF_BLOCKS,
        REG_PERF_ITERS,
        REG_PERF_BUSY,
        REG_PERF_CORE_BLOCKS,
        REG_PERF_CORE_BLOCKS + 12'h4,
        REG_ENC_CONTROL,
        REG_ENC_DESC_BASE_LO,
        REG_ENC_DESC_BASE_HI,
        REG_ENC_DESC_PROD,
        REG_ENC_DESC_CONS,
        REG_ENC_CMPL_BASE_LO,
        REG_ENC_CMPL_BASE_HI,
        REG_ENC_CMPL_PROD,
        REG_ENC_CMPL_CONS,
        REG_ENC_ERR_DESC,
        REG_ENC_ERR_READ,
        REG_ENC_ERR_WRITE,
        REG_ENC_PERF_BLOCKS,
        12'h104,
        12'h17C,
        12'h194,
        12'h0FC,
        12'h018
    };
    $display("ym_front_tb: register test");
    expect_reg(REG_ID, ID_VALUE, "reset");
    expect_reg(REG_VERSION, 32'h0001_0005, "reset");
    expect_reg(
        REG_BUILD,
        32'(Z_MAX) | (32'(HARQ_COMPAND) << 17) | (32'd1 << 16) | (32'(DEC_CORES) << 20) | (32'd8 << 24),
        "reset");
    expect_reg(REG_CONTROL, 0, "reset");
    expect_reg(REG_STATUS, 0, "reset");
    expect_reg(REG_DESC_SIZE, 1, "reset");
    expect_reg(REG_CMPL_SIZE, 1, "reset");
    expect_reg(REG_ENC_DESC_SIZE, 1, "reset");
    expect_reg(REG_ENC_CMPL_SIZE, 1, "reset");
    foreach (zero_regs[i]) expect_reg(zero_regs[i], 0, "reset");
    if (enc_enable !== 1'b0 || enc_desc_base !== '0 || enc_desc_size !== 17'd1 || enc_desc_prod !== '0
        || enc_cmpl_base !== '0 || enc_cmpl_size !== 17'd1 || enc_cmpl_cons !== '0 || enc_srst_request !== 1'b0)
      fail("encode register outputs after reset");

    // Read-write fields, alignment and strobes
    axil_write(REG_DESC_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(REG_DESC_BASE_LO, 32'hFFFF_FFC0, "descriptor base alignment");
    axil_write(REG_CMPL_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(REG_CMPL_BASE_LO, 32'hFFFF_FF00, "completion base alignment");
    axil_write(REG_DESC_BASE_HI, 32'h1122_3344);
    axil_write(REG_DESC_BASE_HI, 32'hAABB_CCDD, 4'b0010);
    expect_reg(REG_DESC_BASE_HI, 32'h1122_CC44, "byte strobes");

    // Ring sizes and indices outside their range are ignored
    axil_write(REG_DESC_SIZE, 0);
    expect_reg(REG_DESC_SIZE, 1, "size zero ignored");
    axil_write(REG_DESC_SIZE, 65537);
    expect_reg(REG_DESC_SIZE, 1, "size above 65536 ignored");
    axil_write(REG_DESC_SIZE, 65536);
    expect_reg(REG_DESC_SIZE, 65536, "size 65536");
    axil_write(REG_DESC_SIZE, 100);
    axil_write(REG_DESC_PROD, 100);
    expect_reg(REG_DESC_PROD, 0, "producer at the size ignored");
    axil_write(REG_DESC_PROD, 99);
    expect_reg(REG_DESC_PROD, 99, "producer below the size");
    axil_write(REG_DESC_PROD, 0);
    axil_write(REG_CMPL_SIZE, 7);
    axil_write(REG_CMPL_CONS, 7);
    expect_reg(REG_CMPL_CONS, 0, "consumer at the size ignored");
    axil_write(REG_CMPL_CONS, 6);
    expect_reg(REG_CMPL_CONS, 6, "consumer below the size");
    axil_write(REG_CMPL_CONS, 0);

    // Read-only registers ignore writes
    axil_write(REG_ID, 32'h0);
    expect_reg(REG_ID, ID_VALUE, "ID is read-only");
    axil_write(REG_DESC_CONS, 32'h5);
    expect_reg(REG_DESC_CONS, 0, "DESC_CONS is read-only");
    axil_write(REG_CMPL_PROD, 32'h5);
    expect_reg(REG_CMPL_PROD, 0, "CMPL_PROD is read-only");

    // Interrupt: level, enable, write-1-to-clear, set wins over clear
    tag_drop_force = 1'b1;
    @(posedge clk);
    tag_drop_force = 1'b0;
    @(posedge clk);
    expect_reg(REG_IRQ_STATUS, 32'h2, "tag-drop cause");
    expect_reg(REG_ERR_TAG, 32'h1, "tag-drop count");
    if (irq) fail("interrupt while disabled");
    axil_write(REG_IRQ_ENABLE, 32'hF);
    @(posedge clk);
    if (!irq) fail("interrupt not raised");
    axil_write(REG_IRQ_STATUS, 32'h1);
    expect_reg(REG_IRQ_STATUS, 32'h2, "clear of another cause");
    tag_drop_on_write = 1'b1;
    axil_write(REG_IRQ_STATUS, 32'h2);
    tag_drop_on_write = 1'b0;
    expect_reg(REG_IRQ_STATUS, 32'h2, "set wins over clear");
    expect_reg(REG_ERR_TAG, 32'h2, "count of the pulse in the write cycle");
    axil_write(REG_IRQ_STATUS, 32'h2);
    expect_reg(REG_IRQ_STATUS, 32'h0, "write-1-to-clear");
    @(posedge clk);
    if (irq) fail("interrupt not cleared");
    axil_write(REG_ERR_TAG, 32'h0);
    expect_reg(REG_ERR_TAG, 32'h0, "counter cleared by a write");
    axil_write(REG_IRQ_ENABLE, 32'h0);
    tag_drop_count = 0;

    budget_register_test();
    soft_register_test();

    enc_register_test();
    enc_soft_reset_test();

    // Start a decode soft reset while idle. Keep the other units busy long enough for the
    // accesses below.
    $display("ym_front_tb: decode soft reset");
    axil_write(REG_DESC_PROD, 32'd5);
    axil_write(REG_CMPL_CONS, 32'd3);
    requests = enc_requests;
    min_drain = 400;
    axil_write(REG_CONTROL, 32'h2);
    expect_reg(REG_CONTROL, 32'h2, "soft reset in progress");
    expect_reg(REG_STATUS, 32'h2, "status during soft reset");
    axil_write(REG_IRQ_ENABLE, 32'h3);
    expect_reg(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE write during the decode soft reset");
    axil_write(REG_DESC_PROD, 32'd7);
    expect_reg(REG_DESC_PROD, 32'd5, "DESC_PROD write during the decode soft reset");
    axil_write(REG_CMPL_CONS, 32'd4);
    expect_reg(REG_CMPL_CONS, 32'd3, "CMPL_CONS write during the decode soft reset");
    axil_write(REG_ENC_DESC_PROD, 32'd9);
    expect_enc_reg(REG_ENC_DESC_PROD, 32'd9, "ENC_DESC_PROD write during the decode soft reset");
    axil_write(REG_ENC_CMPL_CONS, 32'd6);
    expect_enc_reg(REG_ENC_CMPL_CONS, 32'd6, "ENC_CMPL_CONS write during the decode soft reset");
    min_drain = 1;

    // Write DESC_PROD and read CONTROL in the first cycle after the clear
    if (!u_dut.srst_active) begin
      fail("decode soft reset ended before its accesses");
    end else begin
      access_after_clear(1'b0, REG_DESC_PROD, 32'd2, REG_CONTROL, data);
      if (data !== 32'h0) fail($sformatf("CONTROL reads %08h in the first cycle after the soft reset", data));
    end
    expect_reg(REG_CONTROL, 32'h0, "soft reset bit clears itself");
    expect_reg(REG_DESC_PROD, 32'd2, "DESC_PROD write in the first cycle after the soft reset");
    expect_reg(REG_DESC_CONS, 32'd0, "soft reset clears DESC_CONS");
    expect_reg(REG_CMPL_CONS, 32'd0, "soft reset clears CMPL_CONS");
    expect_reg(REG_IRQ_ENABLE, 32'h3, "soft reset keeps IRQ_ENABLE");
    expect_enc_reg(REG_ENC_DESC_PROD, 32'd9, "decode soft reset keeps ENC_DESC_PROD");
    expect_enc_reg(REG_ENC_CMPL_CONS, 32'd6, "decode soft reset keeps ENC_CMPL_CONS");
    if (enc_requests != requests) fail("decode soft reset raised the encode soft-reset request");
    axil_write(REG_DESC_PROD, 32'd0);
    axil_write(REG_ENC_DESC_PROD, 32'd0);
    axil_write(REG_ENC_CMPL_CONS, 32'd0);
    axil_write(REG_IRQ_ENABLE, 32'h0);
    expect_reg(REG_BUDGET_RESERVE, 32'h0000_CC5A, "soft reset keeps BUDGET_RESERVE");
    if (time_loads != time_writes) fail("soft reset loaded TIME");
    check_time_read("TIME keeps counting through a soft reset");
    axil_write(REG_BUDGET_RESERVE, 32'h0);

    index_sweep(1'b0);
    index_sweep(1'b1);
    control_split_test();
    if (errors == 0) $display("ym_front_tb: register test done");
    data = 0;
  endtask

  // Expected completion entry of one job
  function automatic logic [511:0] expect_beat(input int v, input int beat);
    logic [511:0] w;
    expect_t e;
    int sum;
    bit all_ok;
    bit miss;
    w = '0;
    e = expect_vec[v];
    if (beat == 0) begin
      miss = 1'b0;
      for (int r = 0; r < e.num_cb; r++) miss |= late_vec[v][r];
      sum = 0;
      all_ok = 1'b1;
      for (int r = 0; r < e.num_cb; r++) begin
        sum += cb_status_vec[v][r][6:0];
        all_ok &= cb_status_vec[v][r][7];
      end
      w[15:0] = desc_vec[v][15:0];
      w[16 + CST_DESC_ERR] = e.desc_err;
      if (!e.desc_err) begin
        w[16 + CST_LEN_ERR] = len_err_vec[v];
        w[16 + CST_HARQ_ERR] = harq_err_vec[v];
        w[16 + CST_OUT_ERR] = out_err_vec[v];
        w[16 + CST_TB_CRC_OK] = tb_crc_vec[v];
        w[16 + CST_ALL_CB_OK] = all_ok;
        w[16 + CST_DEADLINE_MISS] = miss;
        w[16 + CST_SOFT_ERR] = desc_vec[v][416] && soft_err_vec[v];
        w[31:24] = e.num_cb;
        w[47:32] = 16'(sum);
        w[8*CMPL_END_TIME_BYTE+:TIME_W] = end_vec[v][e.num_cb-1];
      end
      w[127:64] = desc_vec[v][383:320];
    end else begin
      for (int b = 0; b < 64; b++) begin
        int r;
        r = (beat - 1) * 64 + b;
        if (!e.desc_err && r < e.num_cb) w[8*b+:8] = cb_status_vec[v][r];
      end
      if (beat == CMPL_BEATS - 1 && !e.desc_err) begin
        for (int r = 0; r < e.num_cb; r++) w[8*(CMPL_STOP_BYTE-64*beat)+r] = stop_vec[v][r];
      end
    end
    return w;
  endfunction

  // Software: fill the descriptor ring and consume completions
  int sw_prod = 0;
  int exp_desc_err = 0, exp_len_err = 0, exp_harq_err = 0, exp_out_err = 0;
  int exp_deadline = 0;
  int widest_checked = 0;
  int soft_checked = 0;
  int soft_err_checked = 0;
  int soft_unaligned_checked = 0;

  // Output and soft-output write errors of one entry count once in ERR_WRITE
  function automatic int write_errors(input int v);
    if (expect_vec[v].desc_err) return 0;
    return int'(out_err_vec[v] || (desc_vec[v][416] && soft_err_vec[v]));
  endfunction

  task automatic consume_completions();
    logic [31:0] prod;
    axil_read(REG_CMPL_PROD, prod);
    while (sw_cmpl_cons != int'(prod)) begin
      int v;
      if (era_cmpl >= era_vec.size()) begin
        fail("completion beyond the submitted jobs");
        break;
      end
      v = era_vec[era_cmpl];
      for (int beat = 0; beat < CMPL_BEATS; beat++) begin
        logic [511:0] got;
        got = mem_read(CMPL_BASE + CMPL_BYTES * sw_cmpl_cons + 64 * beat);
        if (got !== expect_beat(v, beat)) begin
          fail($sformatf(
               "completion %0d (vector %0d) beat %0d: %h, expected %h",
               era_cmpl,
               v,
               beat,
               got[127:0],
               expect_beat(
                   v, beat
               )
               ));
        end
      end
      if (expect_vec[v].desc_err) begin
        exp_desc_err++;
        if (desc_vec[v][416] && desc_vec[v][453:448] != 0) soft_unaligned_checked++;
      end else begin
        logic [511:0] first;
        first = expect_beat(v, 0);
        exp_deadline += first[16+CST_DEADLINE_MISS];
        if (expect_vec[v].num_cb == MAX_CB) widest_checked++;
        exp_len_err += len_err_vec[v];
        exp_harq_err += harq_err_vec[v];
        exp_out_err += write_errors(v);
        if (soft_job(v)) begin
          soft_checked++;
          soft_err_checked += soft_err_vec[v];
        end
      end
      era_cmpl++;
      sw_consumed++;
      sw_cmpl_cons = (sw_cmpl_cons + 1) % CMPL_RING;
    end
    if ($urandom_range(3) == 0) repeat ($urandom_range(300)) @(posedge clk);
    axil_write(REG_CMPL_CONS, sw_cmpl_cons);
    if (irq) axil_write(REG_IRQ_STATUS, 32'h1);
  endtask

  task automatic submit(input int first, input int count);
    logic [31:0] cons;
    int next;
    next = first;
    while (next < first + count) begin
      int room;
      int batch;
      axil_read(REG_DESC_CONS, cons);
      room = DESC_RING - 1 - ((sw_prod - int'(cons) + DESC_RING) % DESC_RING);
      batch = $urandom_range(16, 1);
      if (batch > room) batch = room;
      if (batch > first + count - next) batch = first + count - next;
      for (int i = 0; i < batch; i++) begin
        host_mem[DESC_BASE+64*sw_prod] = desc_vec[next];
        era_vec.push_back(next);
        next++;
        sw_prod = (sw_prod + 1) % DESC_RING;
      end
      if (batch > 0) axil_write(REG_DESC_PROD, sw_prod);
      consume_completions();
    end
  endtask

  task automatic drain(input int total);
    while (era_cmpl < total) begin
      consume_completions();
      repeat (20) @(posedge clk);
    end
  endtask

  task automatic program_rings();
    axil_write(REG_DESC_BASE_LO, DESC_BASE[31:0]);
    axil_write(REG_DESC_BASE_HI, DESC_BASE[63:32]);
    axil_write(REG_DESC_SIZE, DESC_RING);
    axil_write(REG_CMPL_BASE_LO, CMPL_BASE[31:0]);
    axil_write(REG_CMPL_BASE_HI, CMPL_BASE[63:32]);
    axil_write(REG_CMPL_SIZE, CMPL_RING);
  endtask

  task automatic soft_reset();
    logic [31:0] data;
    axil_write(REG_CONTROL, 32'h3);
    do axil_read(REG_CONTROL, data); while (data[1]);
    era_vec.delete();
    era_cmpl = 0;
    sw_prod = 0;
    sw_cmpl_cons = 0;
    sw_consumed = 0;
    cmpl_written = 0;
    expect_reg(REG_DESC_PROD, 0, "soft reset clears DESC_PROD");
    expect_reg(REG_DESC_CONS, 0, "soft reset clears DESC_CONS");
    expect_reg(REG_CMPL_PROD, 0, "soft reset clears CMPL_PROD");
    expect_reg(REG_CMPL_CONS, 0, "soft reset clears CMPL_CONS");
  endtask

  // A completion write with an error response still advances CMPL_PROD
  task automatic completion_write_error();
    logic [31:0] data;
    int first;
    int out_errors;
    $display("ym_front_tb: completion write error");
    soft_reset();
    axil_write(REG_IRQ_STATUS, 32'hF);
    axil_write(REG_ERR_WRITE, 32'h0);
    axil_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CMPL_WRITE_ERR);
    expect_reg(REG_STATUS, 32'h0, "no write error before the test");
    first = 96;
    bresp_err_countdown = 3;
    submit(first, 6);
    drain(6);
    repeat (5) @(posedge clk);
    if (bresp_err_countdown != 0) fail("error response not sent");
    expect_reg(REG_CMPL_PROD, 6 % CMPL_RING, "CMPL_PROD advances past the failed write");
    axil_read(REG_STATUS, data);
    if (data[3] !== 1'b1) fail("STATUS.CMPL_WRITE_ERR not set");
    axil_read(REG_IRQ_STATUS, data);
    if (data[IRQ_CMPL_WRITE_ERR] !== 1'b1) fail("IRQ_STATUS.CMPL_WRITE_ERR not set");
    if (!irq) fail("interrupt not raised for a completion write error");
    out_errors = 0;
    for (int k = 0; k < 6; k++) out_errors += write_errors(first + k);
    expect_reg(REG_ERR_WRITE, 32'(1 + out_errors), "ERR_WRITE counts the completion write error");

    // The status bit is read-only and sticky, the interrupt cause is W1C
    axil_write(REG_STATUS, 32'hFFFF_FFFF);
    axil_read(REG_STATUS, data);
    if (data[3] !== 1'b1) fail("STATUS.CMPL_WRITE_ERR cleared by a write");
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_CMPL_WRITE_ERR);
    axil_read(REG_IRQ_STATUS, data);
    if (data[IRQ_CMPL_WRITE_ERR] !== 1'b0) fail("IRQ_STATUS.CMPL_WRITE_ERR not cleared");
    @(posedge clk);
    if (irq) fail("interrupt not cleared");
    axil_read(REG_STATUS, data);
    if (data[3] !== 1'b1) fail("STATUS.CMPL_WRITE_ERR not sticky");

    // A soft reset clears it
    soft_reset();
    expect_reg(REG_STATUS, 32'h0, "soft reset clears STATUS.CMPL_WRITE_ERR");
    axil_write(REG_IRQ_ENABLE, 32'h0);
    axil_write(REG_IRQ_STATUS, 32'hF);
  endtask

  // Hold the soft-output reports: no entry of a soft_en job is written until its report arrives
  task automatic soft_done_wait();
    int picks[$];
    logic [31:0] data;
    int errs;
    $display("ym_front_tb: completion waits for the soft-output report");
    soft_reset();
    axil_write(REG_ERR_WRITE, 32'h0);
    for (int v = NUM_DESC - 1; v >= 0 && picks.size() < 4; v--) begin
      if (soft_job(v)) picks.push_front(v);
    end
    if (picks.size() < 4) begin
      fail("fewer than four legal soft_en vectors");
      return;
    end

    // Two soft write errors, one of them with an output error as well
    foreach (picks[i]) begin
      soft_err_vec[picks[i]] = (i == 1 || i == 2);
      out_err_vec[picks[i]] = (i == 2 || i == 3);
    end

    soft_hold = 1'b1;
    foreach (picks[i]) begin
      host_mem[DESC_BASE+64*sw_prod] = desc_vec[picks[i]];
      era_vec.push_back(picks[i]);
      sw_prod = (sw_prod + 1) % DESC_RING;
    end
    axil_write(REG_DESC_PROD, sw_prod);
    repeat (4000) @(posedge clk);
    expect_reg(REG_CMPL_PROD, 0, "no completion while the soft-output reports are held");
    if (next_soft(soft_k) != era_vec.size())
      fail($sformatf("%0d soft-output records taken, expected 4", soft_k));
    soft_hold = 1'b0;
    drain(4);
    errs = 0;
    foreach (picks[i]) errs += write_errors(picks[i]);
    expect_reg(REG_ERR_WRITE, 32'(errs), "ERR_WRITE counts an entry with out_err and soft_err once");
    axil_read(REG_STATUS, data);
    if (data[3]) fail("soft write error reported as a completion write error");
  endtask

  // Every lifting size up to Z_MAX that a graph can select was derived
  task automatic check_zc_coverage();
    int expected [2];
    int seen [2];
    for (int g = 0; g < 2; g++) begin
      expected[g] = 0;
      seen[g] = 0;
      for (int ils = 0; ils < 8; ils++) begin
        for (int zc = int'(set_base(3'(ils))); zc <= int'(ZC_LIMIT); zc = 2 * zc) begin
          // No K' of BG2 (a multiple of 8, at least 24) selects these sizes
          if (zc <= int'(Z_MAX) && !(g == 1 && zc inside {2, 3, 5, 9, 13})) begin
            expected[g]++;
            if (zc_seen[g][zc]) seen[g]++;
            else fail($sformatf("lifting size %0d of BG%0d never derived", zc, g + 1));
          end
        end
      end
    end
    $display("ym_front_tb: lifting sizes derived, BG1 %0d of %0d, BG2 %0d of %0d", seen[0], expected[0],
             seen[1], expected[1]);
  endtask

  // CMPL_PROD and IRQ_STATUS.CMPL change in the same cycle
  logic [15:0] prod_seen;
  always @(posedge clk) begin
    if (!rst_n || srst_clear) begin
      prod_seen <= '0;
    end else begin
      prod_seen <= u_dut.cmpl_prod;
      if (u_dut.cmpl_prod != prod_seen && !u_dut.u_regs.irq_status_r[IRQ_CMPL])
        fail("IRQ_STATUS.CMPL not set in the cycle CMPL_PROD advances");
    end
  end

  // Main sequence
  initial begin
    string dir;
    string cmd;
    int fd;
    int rc;
    logic [31:0] data;

    s_awvalid = 0;
    s_wvalid = 0;
    s_bready = 0;
    s_arvalid = 0;
    s_rready = 0;

    // Generate the vectors with py3gpp
    if (!$value$plusargs("vec_dir=%s", dir)) dir = {"build/unit/", NAME};
    dir = $sformatf("%s/vectors_z%0d", dir, Z_MAX);
    cmd = $sformatf("python3 dv/unit/ym_front/gen_derive.py --count %0d --seed %0d --zmax %0d --compand %0d --out %s",
                    NUM_DESC, $urandom_range(1000), Z_MAX, HARQ_COMPAND, dir);
    $display("ym_front_tb: %s", cmd);
    rc = $system(cmd);
    if (rc != 0) $fatal(1, "vector generator failed (%0d)", rc);
    $readmemh({dir, "/desc.hex"}, desc_vec);
    $readmemh({dir, "/expect.hex"}, expect_vec);
    fd = $fopen({dir, "/expect.hex"}, "r");
    if (fd == 0 || desc_vec[NUM_DESC-1] === 'x || expect_vec[NUM_DESC-1] === 'x) $fatal(1, "vectors missing");
    $fclose(fd);
    for (int v = 0; v < NUM_DESC; v++) begin
      len_err_vec[v] = ($urandom_range(9) == 0);
      harq_err_vec[v] = ($urandom_range(9) == 0);
      out_err_vec[v] = ($urandom_range(9) == 0);
      soft_err_vec[v] = ($urandom_range(9) == 0);
      tb_crc_vec[v] = ($urandom_range(3) != 0);
      for (int r = 0; r < MAX_CB; r++) begin
        cb_status_vec[v][r] = 8'($urandom);
        stop_vec[v][r] = ($urandom_range(3) == 0);
        late_vec[v][r] = desc_vec[v][384] && ($urandom_range(7) == 0);
        end_vec[v][r] = $urandom;
      end
      if (expect_vec[v].num_cb == MAX_CB) stop_vec[v][MAX_CB-1] = 1'b1;
    end

    apply_reset();
    register_test();

    // Random jobs through a small completion ring
    $display("ym_front_tb: %0d random descriptors", NUM_DESC);
    program_rings();
    axil_write(REG_IRQ_ENABLE, 32'h1);
    axil_write(REG_CONTROL, 32'h1);
    foreach (enc_event_count[i]) enc_event_count[i] = 0;
    pulses_on = 1'b1;
    submit(0, NUM_DESC);
    drain(NUM_DESC);
    pulses_on = 1'b0;
    repeat (5) @(posedge clk);
    $display("ym_front_tb: %0d completions checked, %0d records derived, %0d derivation cycles each",
             era_cmpl, derived_total, derive_cycles / derived_total);
    expect_reg(REG_ERR_DESC, exp_desc_err, "ERR_DESC");
    expect_reg(REG_ERR_LENGTH, exp_len_err, "ERR_LENGTH");
    expect_reg(REG_ERR_HARQ, exp_harq_err, "ERR_HARQ");
    expect_reg(REG_ERR_WRITE, exp_out_err, "ERR_WRITE");
    expect_reg(REG_ERR_TAG, tag_drop_count, "ERR_TAG");
    expect_reg(REG_PERF_BLOCKS, block_count, "PERF_BLOCKS");
    expect_reg(REG_PERF_ITERS, iter_count, "PERF_ITERS");
    expect_reg(REG_PERF_CORE_BLOCKS, core_block_count[0], "PERF_CORE_BLOCKS 0");
    expect_reg(REG_PERF_CORE_BLOCKS + 12'h4, core_block_count[1], "PERF_CORE_BLOCKS 1");
    expect_reg(REG_PERF_BUDGET_STOPS, stop_count, "PERF_BUDGET_STOPS");
    expect_reg(REG_ERR_DEADLINE, exp_deadline, "ERR_DEADLINE");
    expect_reg(REG_PERF_SOFT_BLOCKS, soft_block_count, "PERF_SOFT_BLOCKS");
    if (next_soft(soft_k) != era_vec.size()) fail("soft-output records missing");
    $display("ym_front_tb: %0d soft_en completions, %0d with soft_err, %0d unaligned soft_addr rejected",
             soft_checked, soft_err_checked, soft_unaligned_checked);
    if (soft_checked == 0 || soft_err_checked == 0 || soft_unaligned_checked == 0)
      fail("no soft_en completion, soft_err or unaligned soft_addr checked");
    axil_read(REG_IRQ_STATUS, data);
    if (data[IRQ_DEADLINE] != (exp_deadline > 0)) fail("deadline cause after the jobs");
    axil_write(REG_IRQ_STATUS, 32'h1 << IRQ_DEADLINE);
    if (stop_count == 0 || exp_deadline == 0) fail("no budget stop or no deadline miss reported");
    if (Z_MAX >= 384 && widest_checked == 0) fail("no completion of 152 code blocks checked");
    $display("ym_front_tb: %0d budget stops, %0d completions with deadline_miss, %0d of 152 blocks",
             stop_count, exp_deadline, widest_checked);
    if (DEC_CORES > 1 && both_iter_cycles == 0) fail("no cycle with an iteration end on both cores");
    axil_write(REG_PERF_CORE_BLOCKS, 32'h5);
    expect_reg(REG_PERF_CORE_BLOCKS, 0, "PERF_CORE_BLOCKS 0 cleared by a write");
    axil_write(REG_PERF_CORE_BLOCKS + 12'h4, 32'h5);
    expect_reg(REG_PERF_CORE_BLOCKS + 12'h4, 0, "PERF_CORE_BLOCKS 1 cleared by a write");

    // Check the encode events of the traffic run
    expect_reg(REG_ENC_ERR_DESC, enc_event_count[EV_DESC_ERR], "ENC_ERR_DESC under traffic");
    expect_reg(REG_ENC_ERR_READ, enc_event_count[EV_READ_ERR], "ENC_ERR_READ under traffic");
    expect_reg(REG_ENC_ERR_WRITE, enc_event_count[EV_OUT_ERR] + enc_event_count[EV_CMPL_WRITE_ERR],
               "ENC_ERR_WRITE under traffic");
    expect_reg(REG_ENC_PERF_BLOCKS, enc_event_count[EV_PERF_BLOCK], "ENC_PERF_BLOCKS under traffic");
    foreach (enc_event_count[i])
    if (enc_event_count[i] == 0) fail($sformatf("encode event %0d never raised", i));
    axil_read(REG_IRQ_STATUS, data);
    if (data[7:5] !== 3'b111) fail($sformatf("encode causes under traffic: IRQ_STATUS reads %08h", data));
    axil_write(REG_IRQ_STATUS, 32'hE0);
    expect_reg(REG_STATUS, 32'h1 << STATUS_ENC_CMPL_WRITE_ERR, "idle status with an encode write error");
    enc_soft_reset();
    expect_reg(REG_STATUS, 0, "idle status");
    axil_write(REG_ENC_ERR_DESC, 32'h0);
    axil_write(REG_ENC_ERR_READ, 32'h0);
    axil_write(REG_ENC_ERR_WRITE, 32'h0);
    axil_write(REG_ENC_PERF_BLOCKS, 32'h0);
    axil_read(REG_PERF_BUSY, data);
    if (data == 0) fail("PERF_BUSY did not count");

    // Read error halts the ring until a soft reset, which keeps the counters
    $display("ym_front_tb: descriptor read error");
    soft_reset();
    expect_reg(REG_PERF_SOFT_BLOCKS, soft_block_count, "soft reset keeps PERF_SOFT_BLOCKS");
    read_err_addr[DESC_BASE+64*3] = 1'b1;
    submit(0, 6);
    repeat (400) @(posedge clk);
    drain(3);
    repeat (400) @(posedge clk);
    consume_completions();
    if (era_cmpl != 3) fail($sformatf("%0d completions before the halt, expected 3", era_cmpl));
    expect_reg(REG_DESC_CONS, 3, "DESC_CONS stops at the failed entry");
    axil_read(REG_STATUS, data);
    if (data[2] != 1'b1) fail("ring halt not reported");
    axil_read(REG_IRQ_STATUS, data);
    if (data[IRQ_RING_HALT] != 1'b1) fail("ring-halt interrupt cause");
    expect_reg(REG_ERR_DESC, 32'(exp_desc_err), "ring halt does not count in ERR_DESC");
    axil_write(REG_IRQ_STATUS, 32'hF);
    read_err_addr.delete();
    soft_reset();
    expect_reg(REG_STATUS, 0, "soft reset clears the halt");
    submit(6, 20);
    drain(20);

    // Soft reset in mid-traffic drops jobs in flight
    $display("ym_front_tb: soft reset under traffic");
    soft_reset();
    for (int i = 0; i < 30; i++) begin
      host_mem[DESC_BASE+64*sw_prod] = desc_vec[26+i];
      era_vec.push_back(26 + i);
      sw_prod = (sw_prod + 1) % DESC_RING;
    end
    axil_write(REG_DESC_PROD, sw_prod);
    repeat ($urandom_range(4000, 300)) @(posedge clk);
    consume_completions();
    repeat ($urandom_range(2000, 100)) @(posedge clk);
    soft_reset();
    submit(56, 40);
    drain(40);
    $display("ym_front_tb: %0d completions after the soft reset", era_cmpl);

    completion_write_error();
    soft_done_wait();
    check_zc_coverage();

    if (errors == 0) $display("ym_front_tb: Z_MAX %0d passed", Z_MAX);
    else $error("ym_front_tb: Z_MAX %0d, %0d errors", Z_MAX, errors);
    done = 1'b1;
    if (STANDALONE) begin
      if (errors == 0) $display("PASS %s", NAME);
      $finish;
    end
  end

endmodule
