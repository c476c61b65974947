// Encode-direction test flow

module ym_tb_enc
  import ym_pkg::*;
  import ym_tb_pkg::*;
  import ym_tb_enc_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic o_irq,
  input logic i_s_axil_awvalid,
  input logic o_s_axil_awready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input logic i_s_axil_wvalid,
  input logic o_s_axil_wready,
  input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input logic o_s_axil_bvalid,
  input logic i_s_axil_bready,
  input logic o_m_axi_host_awvalid,
  input logic i_m_axi_host_awready,
  input logic [AXI_ID_W-1:0] o_m_axi_host_awid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_host_awaddr,
  input logic [AXI_LEN_W-1:0] o_m_axi_host_awlen,
  input logic o_m_axi_host_wvalid,
  input logic i_m_axi_host_wready,
  input logic [AXI_DATA_W-1:0] o_m_axi_host_wdata,
  input logic [AXI_STRB_W-1:0] o_m_axi_host_wstrb,
  input logic o_m_axi_host_wlast,
  input logic i_m_axi_host_bvalid,
  input logic o_m_axi_host_bready,
  input logic [AXI_ID_W-1:0] i_m_axi_host_bid,
  input logic [1:0] i_m_axi_host_bresp,
  input logic o_m_axi_host_arvalid,
  input logic i_m_axi_host_arready,
  input logic [AXI_ID_W-1:0] o_m_axi_host_arid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_host_araddr,
  input logic [AXI_LEN_W-1:0] o_m_axi_host_arlen,
  input logic i_m_axi_host_rvalid,
  input logic o_m_axi_host_rready,
  input logic [AXI_ID_W-1:0] i_m_axi_host_rid,
  input logic [AXI_DATA_W-1:0] i_m_axi_host_rdata,
  input logic [1:0] i_m_axi_host_rresp,
  input logic i_m_axi_host_rlast,
  input logic i_s_axis_llr_tvalid
);
  timeunit 1ns; timeprecision 1ps;

  localparam logic [31:0] ENC_IRQ_BITS = (32'(1) << IRQ_ENC_CMPL) | (32'(1) << IRQ_ENC_RING_HALT) |
      (32'(1) << IRQ_ENC_CMPL_WRITE_ERR);
  localparam logic [31:0] STATUS_ENC_BITS = 32'hF << STATUS_ENC_BUSY;
  localparam int unsigned RING_LIMIT = 65536;
  localparam int unsigned IRQ_WAIT = 1000;
  localparam int unsigned OTHER_CAUSE_WAIT = 16;
  localparam logic [LLR_W-1:0] LLR_ZERO_BIT = 8'sd127;
  localparam logic [LLR_W-1:0] LLR_ONE_BIT = -8'sd127;

  ym_tb_enc_check #(
    .Z_MAX(Z_MAX)
  ) u_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_s_axil_awvalid(i_s_axil_awvalid),
    .i_s_axil_awready(o_s_axil_awready),
    .i_s_axil_awaddr(i_s_axil_awaddr),
    .i_s_axil_wvalid(i_s_axil_wvalid),
    .i_s_axil_wready(o_s_axil_wready),
    .i_s_axil_wdata(i_s_axil_wdata),
    .i_s_axil_bvalid(o_s_axil_bvalid),
    .i_s_axil_bready(i_s_axil_bready),
    .i_awvalid(o_m_axi_host_awvalid),
    .i_awready(i_m_axi_host_awready),
    .i_awid(o_m_axi_host_awid),
    .i_awaddr(o_m_axi_host_awaddr),
    .i_awlen(o_m_axi_host_awlen),
    .i_wvalid(o_m_axi_host_wvalid),
    .i_wready(i_m_axi_host_wready),
    .i_wdata(o_m_axi_host_wdata),
    .i_wstrb(o_m_axi_host_wstrb),
    .i_wlast(o_m_axi_host_wlast),
    .i_bvalid(i_m_axi_host_bvalid),
    .i_bready(o_m_axi_host_bready),
    .i_bid(i_m_axi_host_bid),
    .i_bresp(i_m_axi_host_bresp),
    .i_arvalid(o_m_axi_host_arvalid),
    .i_arready(i_m_axi_host_arready),
    .i_arid(o_m_axi_host_arid),
    .i_araddr(o_m_axi_host_araddr),
    .i_arlen(o_m_axi_host_arlen),
    .i_rvalid(i_m_axi_host_rvalid),
    .i_rready(o_m_axi_host_rready),
    .i_rid(i_m_axi_host_rid),
    .i_rdata(i_m_axi_host_rdata),
    .i_rresp(i_m_axi_host_rresp),
    .i_rlast(i_m_axi_host_rlast)
  );

  // Case settings
  bit active = 0;
  int unsigned num_jobs = 0;
  int unsigned dec_jobs = 0;
  logic [63:0] desc_base;
  logic [63:0] cmpl_base;
  int unsigned desc_size;
  int unsigned cmpl_size;
  int unsigned expect_completions;
  bit serial;
  bit irq_mode;
  bit resubmit;
  bit perf_mode;
  bit perf_check;
  bit rmw_race;
  bit refill;
  bit other_busy_check;
  ym_tb_beat_file descriptors;
  longint unsigned doorbell_delay;
  longint unsigned hold_until;
  string srst_kind = "";
  longint unsigned srst_at;
  longint unsigned srst_delay;
  longint unsigned perf_target;
  int loopback_job = -1;

  // Progress since the last encode soft reset; completion service pauses during that reset
  int unsigned seen = 0;
  int unsigned prod_index = 0;
  bit srst_busy = 0;
  bit serve_stop = 0;
  int unsigned serve_target = 0;
  longint unsigned doorbell_cycles[$];

  // First decode doorbell, the reference of enc_doorbell_delay
  bit dec_doorbell_seen = 0;
  bit reg_aw_taken;
  bit reg_w_taken;
  logic [AXIL_ADDR_W-1:0] reg_aw_addr;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_doorbell_seen <= 0;
      reg_aw_taken = 0;
      reg_w_taken = 0;
    end else begin
      if (i_s_axil_awvalid && o_s_axil_awready) begin
        reg_aw_addr = i_s_axil_awaddr;
        reg_aw_taken = 1;
      end
      if (i_s_axil_wvalid && o_s_axil_wready) reg_w_taken = 1;
      if (reg_aw_taken && reg_w_taken) begin
        if ({reg_aw_addr[AXIL_ADDR_W-1:2], 2'b00} == REG_DESC_PROD) dec_doorbell_seen <= 1;
        reg_aw_taken = 0;
        reg_w_taken = 0;
      end
    end
  end

  function automatic bit encode_key(string name);
    return (name.len() > 4 && name.substr(0, 3) == "enc_") || name == "loopback_job" ||
        name == "dec_perf_with_enc" || name == "srst_other_busy";
  endfunction

  // Take the encode keys of config.txt; a case without enc_num_jobs runs as before
  function automatic void configure(ym_tb_config cfg, int unsigned decode_jobs, bit target_check,
                                    bit dec_soft_reset);
    int triggers;
    dec_jobs = decode_jobs;
    active = cfg.has("enc_num_jobs");
    u_check.active = active;
    if (!active) begin
      foreach (cfg.value[name])
      if (encode_key(name)) note_error($sformatf("config.txt has %s but no enc_num_jobs", name));
      return;
    end
    num_jobs = int'(cfg.need("enc_num_jobs"));
    desc_base = cfg.need("enc_desc_base");
    desc_size = int'(cfg.need("enc_desc_size"));
    cmpl_base = cfg.need("enc_cmpl_base");
    cmpl_size = int'(cfg.need("enc_cmpl_size"));
    serial = cfg.get("enc_serial", 0) != 0;
    irq_mode = cfg.get("enc_irq", 0) != 0;
    resubmit = cfg.get("enc_resubmit", 0) != 0;
    perf_mode = cfg.get("enc_perf", 0) != 0;
    perf_check = target_check;
    perf_target = cfg.get("enc_perf_target", 0);
    doorbell_delay = cfg.get("enc_doorbell_delay", 0);
    hold_until = cfg.get("enc_cmpl_hold_cycles", 0);
    srst_delay = cfg.get("enc_soft_reset_delay", 0);
    loopback_job = cfg.has("loopback_job") ? int'(cfg.get("loopback_job", 0)) : -1;
    refill = cfg.get("enc_desc_refill", 0) != 0;
    other_busy_check = cfg.get("srst_other_busy", 0) != 0;

    // One soft-reset trigger at most
    triggers = 0;
    foreach (cfg.value[name]) begin
      if (name.len() > 18 && name.substr(0, 17) == "enc_soft_reset_at_") begin
        triggers++;
        srst_kind = name.substr(18, name.len() - 1);
        srst_at = cfg.value[name];
      end
    end
    if (triggers > 1) note_error("a case has one encode soft-reset trigger");
    if (!(srst_kind inside {"", "payload_ar", "out_aw", "cmpl_aw", "cycle"}))
      note_error($sformatf("unknown encode soft-reset trigger enc_soft_reset_at_%s", srst_kind));
    expect_completions =
        int'(cfg.get("enc_expect_completions", srst_kind == "" ? num_jobs : (resubmit ? num_jobs : 0)));

    // Rules between the keys
    if (desc_size == 0 || desc_size > RING_LIMIT || cmpl_size == 0 || cmpl_size > RING_LIMIT)
      note_error("encode ring sizes must be 1 to 65536 entries");
    if (num_jobs >= desc_size && !refill)
      note_error($sformatf("%0d encode jobs do not fit a ring of %0d entries", num_jobs, desc_size));
    if (refill && (serial || srst_kind != "" || perf_mode))
      note_error("enc_desc_refill needs enc_serial 0, no soft reset and no encode perf");
    if (expect_completions > num_jobs)
      note_error($sformatf("%0d encode completions expected for %0d jobs", expect_completions, num_jobs));
    if (irq_mode && IRQ_W <= IRQ_ENC_CMPL) note_error("enc_irq set, but the design has no encode interrupt");
    if (srst_kind != "" && serial) note_error("an encode soft reset needs enc_serial 0");
    if (resubmit && srst_kind == "") note_error("enc_resubmit needs an encode soft-reset trigger");
    if (perf_mode && (serial || srst_kind != "")) note_error("enc_perf needs enc_serial 0 and no soft reset");
    if (perf_mode && perf_check && perf_target == 0) note_error("enc_perf needs enc_perf_target");
    if (loopback_job >= 0 && (loopback_job >= int'(num_jobs) || loopback_job >= int'(decode_jobs)))
      note_error($sformatf("loopback_job %0d needs that many encode and decode jobs", loopback_job));
    if (loopback_job >= 0 && (srst_kind != "" || dec_soft_reset))
      note_error("loopback_job and a soft reset exclude each other");
    if (cfg.get("dec_perf_with_enc", 0) != 0 && num_jobs == 0)
      note_error("dec_perf_with_enc needs encode jobs");
    rmw_race = num_jobs != 0 && decode_jobs != 0 && !serial && !perf_mode && !refill && srst_kind == "" &&
        !dec_soft_reset;
    $display(
        "[tb] encode: %0d jobs, rings at %h (%0d) and %h (%0d), %s, serial %0d, doorbell %0d cycles after the decode one%s",
        num_jobs, desc_base, desc_size, cmpl_base, cmpl_size, irq_mode ? "interrupt" : "polling", serial,
        doorbell_delay, srst_kind == "" ? "" : {", soft reset at ", srst_kind});
  endfunction

  // Case files of the encode direction
  typedef struct {
    int unsigned entry;
    logic [TAG_W-1:0] tag;
    logic [63:0] tb_addr;
    longint unsigned a;
    logic [63:0] out_addr;
    longint unsigned g;
    longint unsigned beats;
    int unsigned last;
    int unsigned state;
  } expected_job_t;

  expected_job_t expected_jobs[$];

  task automatic load_files();
    int fd;
    int line_number;
    string line;
    string words[$];
    string where;
    expected_job_t job;
    logic [63:0] value[10];
    if (!active) return;
    if (refill) begin
      descriptors = ym_tb.read_file("enc_descriptors.hex", FILE_MEM, 1);
      if (descriptors != null && descriptors.size() != int'(num_jobs))
        note_error(
            $sformatf(
            "enc_descriptors.hex holds %0d descriptors for %0d encode jobs", descriptors.size(), num_jobs));
    end

    // The model's view of every fetch, compared with the testbench's own derivation
    expected_jobs.delete();
    fd = $fopen({ym_tb.case_dir, "/expect_enc_jobs.txt"}, "r");
    if (fd == 0) return;
    line_number = 0;
    while ($fgets(
        line, fd
    )) begin
      line_number++;
      split_words(line, words);
      if (words.size() == 0 || words[0].substr(0, 0) == "#") continue;
      where = $sformatf("expect_enc_jobs.txt:%0d", line_number);
      if (words[0] != "enc" || words.size() != 11) begin
        note_error($sformatf("%s: expected enc K ENTRY TAG TB_ADDR A OUT_ADDR G BEATS LAST STATE", where));
        continue;
      end
      for (int i = 1; i < 11; i++) value[i-1] = 64'(hex_word(words[i], where));
      if (value[0] != 64'(expected_jobs.size()))
        note_error($sformatf("%s: fetch %0d out of order", where, value[0]));
      job = '{
          entry: int'(value[1]),
          tag: value[2][TAG_W-1:0],
          tb_addr: value[3],
          a: value[4],
          out_addr: value[5],
          g: value[6],
          beats: value[7],
          last: int'(value[8]),
          state: int'(value[9])
      };
      expected_jobs.push_back(job);
    end
    $fclose(fd);
    $display("[tb] expect_enc_jobs.txt: %0d fetches", expected_jobs.size());
  endtask

  // Encode interrupt causes for IRQ_ENABLE
  function automatic logic [31:0] irq_bits();
    return active && irq_mode ? 32'(1) << IRQ_ENC_CMPL : '0;
  endfunction

  // Fresh state for a run, with the demapper held before the packet that the loopback sends, from
  // the first cycle after reset on
  function automatic void restart();
    if (loopback_job >= 0) ym_tb.u_llr_src.pause_at = longint'(beats_before_packet(loopback_job));
    seen = 0;
    prod_index = 0;
    srst_busy = 0;
    serve_stop = 0;
    doorbell_cycles.delete();
  endfunction

  task automatic expect_reg(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] mask, string what);
    logic [31:0] data;
    ym_tb.u_regs.read_ok(addr, data);
    if (((data ^ value) & mask) !== '0)
      note_error($sformatf("%s: register %h expected %h seen %h (mask %h)", what, addr, value, data, mask));
  endtask

  task automatic check_config(string when);
    expect_reg(REG_ENC_DESC_BASE_LO, {desc_base[31:6], 6'b0}, '1, {"ENC_DESC_BASE_LO ", when});
    expect_reg(REG_ENC_DESC_BASE_HI, desc_base[63:32], '1, {"ENC_DESC_BASE_HI ", when});
    expect_reg(REG_ENC_DESC_SIZE, desc_size, '1, {"ENC_DESC_SIZE ", when});
    expect_reg(REG_ENC_CMPL_BASE_LO, {cmpl_base[31:6], 6'b0}, '1, {"ENC_CMPL_BASE_LO ", when});
    expect_reg(REG_ENC_CMPL_BASE_HI, cmpl_base[63:32], '1, {"ENC_CMPL_BASE_HI ", when});
    expect_reg(REG_ENC_CMPL_SIZE, cmpl_size, '1, {"ENC_CMPL_SIZE ", when});
  endtask

  // Reset values, the write rules of every encode register, then the rings
  task automatic program_registers();
    logic [AXIL_ADDR_W-1:0] counters[4];
    if (!active) return;
    counters = '{REG_ENC_ERR_DESC, REG_ENC_ERR_READ, REG_ENC_ERR_WRITE, REG_ENC_PERF_BLOCKS};

    // Reset values
    expect_reg(REG_ENC_CONTROL, 0, '1, "ENC_CONTROL after reset");
    expect_reg(REG_STATUS, 0, STATUS_ENC_BITS, "STATUS encode bits after reset");
    expect_reg(REG_ENC_DESC_BASE_LO, 0, '1, "ENC_DESC_BASE_LO after reset");
    expect_reg(REG_ENC_DESC_BASE_HI, 0, '1, "ENC_DESC_BASE_HI after reset");
    expect_reg(REG_ENC_DESC_SIZE, 1, '1, "ENC_DESC_SIZE after reset");
    expect_reg(REG_ENC_DESC_PROD, 0, '1, "ENC_DESC_PROD after reset");
    expect_reg(REG_ENC_DESC_CONS, 0, '1, "ENC_DESC_CONS after reset");
    expect_reg(REG_ENC_CMPL_BASE_LO, 0, '1, "ENC_CMPL_BASE_LO after reset");
    expect_reg(REG_ENC_CMPL_BASE_HI, 0, '1, "ENC_CMPL_BASE_HI after reset");
    expect_reg(REG_ENC_CMPL_SIZE, 1, '1, "ENC_CMPL_SIZE after reset");
    expect_reg(REG_ENC_CMPL_PROD, 0, '1, "ENC_CMPL_PROD after reset");
    expect_reg(REG_ENC_CMPL_CONS, 0, '1, "ENC_CMPL_CONS after reset");
    foreach (counters[i]) expect_reg(counters[i], 0, '1, "encode counter after reset");
    expect_reg(REG_IRQ_STATUS, 0, ENC_IRQ_BITS, "IRQ_STATUS encode causes after reset");

    // Bases keep bits 63:6, sizes take 1 to 65536 only
    ym_tb.u_regs.write_ok(REG_ENC_DESC_BASE_LO, '1);
    ym_tb.u_regs.write_ok(REG_ENC_DESC_BASE_HI, '1);
    ym_tb.u_regs.write_ok(REG_ENC_CMPL_BASE_LO, '1);
    ym_tb.u_regs.write_ok(REG_ENC_CMPL_BASE_HI, '1);
    expect_reg(REG_ENC_DESC_BASE_LO, 32'hFFFF_FFC0, '1, "ENC_DESC_BASE_LO written with ones");
    expect_reg(REG_ENC_DESC_BASE_HI, '1, '1, "ENC_DESC_BASE_HI written with ones");
    expect_reg(REG_ENC_CMPL_BASE_LO, 32'hFFFF_FFC0, '1, "ENC_CMPL_BASE_LO written with ones");
    expect_reg(REG_ENC_CMPL_BASE_HI, '1, '1, "ENC_CMPL_BASE_HI written with ones");
    ym_tb.u_regs.write_ok(REG_ENC_DESC_SIZE, 0);
    ym_tb.u_regs.write_ok(REG_ENC_CMPL_SIZE, RING_LIMIT + 1);
    expect_reg(REG_ENC_DESC_SIZE, 1, '1, "ENC_DESC_SIZE after a write of 0");
    expect_reg(REG_ENC_CMPL_SIZE, 1, '1, "ENC_CMPL_SIZE after a write of 65537");
    ym_tb.u_regs.write_ok(REG_ENC_DESC_SIZE, RING_LIMIT);
    expect_reg(REG_ENC_DESC_SIZE, RING_LIMIT, '1, "ENC_DESC_SIZE written with 65536");

    // Rings of the case
    ym_tb.u_regs.write_ok(REG_ENC_DESC_BASE_LO, desc_base[31:0]);
    ym_tb.u_regs.write_ok(REG_ENC_DESC_BASE_HI, desc_base[63:32]);
    ym_tb.u_regs.write_ok(REG_ENC_DESC_SIZE, desc_size);
    ym_tb.u_regs.write_ok(REG_ENC_CMPL_BASE_LO, cmpl_base[31:0]);
    ym_tb.u_regs.write_ok(REG_ENC_CMPL_BASE_HI, cmpl_base[63:32]);
    ym_tb.u_regs.write_ok(REG_ENC_CMPL_SIZE, cmpl_size);
    check_config("setup");

    // Indices out of range and read-only registers ignore writes, counters clear on any write
    ym_tb.u_regs.write_ok(REG_ENC_DESC_PROD, desc_size);
    ym_tb.u_regs.write_ok(REG_ENC_CMPL_CONS, cmpl_size);
    ym_tb.u_regs.write_ok(REG_ENC_DESC_CONS, 1);
    ym_tb.u_regs.write_ok(REG_ENC_CMPL_PROD, 1);
    expect_reg(REG_ENC_DESC_PROD, 0, '1, "ENC_DESC_PROD after a write of the ring size");
    expect_reg(REG_ENC_CMPL_CONS, 0, '1, "ENC_CMPL_CONS after a write of the ring size");
    expect_reg(REG_ENC_DESC_CONS, 0, '1, "ENC_DESC_CONS after a write");
    expect_reg(REG_ENC_CMPL_PROD, 0, '1, "ENC_CMPL_PROD after a write");
    foreach (counters[i]) begin
      ym_tb.u_regs.write_ok(counters[i], '1);
      expect_reg(counters[i], 0, '1, "encode counter after a write");
    end

    // The ring is enabled now, or by the DR-33 sequence after its doorbell
    if (!rmw_race) begin
      ym_tb.u_regs.write_ok(REG_ENC_CONTROL, 32'(1) << ENC_CONTROL_ENABLE);
      expect_reg(REG_ENC_CONTROL, 32'(1) << ENC_CONTROL_ENABLE, '1, "ENC_CONTROL after enable");
    end
    $display("[tb] cycle %0d: encode registers checked, rings programmed, %s", ym_tb.cycle,
             rmw_race ? "enable held for the DR-33 sequence" : "enabled");
  endtask

  // Post the first jobs of the ring with one doorbell
  task automatic submit(int unsigned count);
    ym_tb.u_regs.write_ok(REG_ENC_DESC_PROD, count % desc_size);
    doorbell_cycles.push_back(
        ym_tb.u_regs.last_aw_cycle > ym_tb.u_regs.last_w_cycle ?
                                  ym_tb.u_regs.last_aw_cycle : ym_tb.u_regs.last_w_cycle);
    $display("[tb] cycle %0d: ENC_DESC_PROD = %0d", ym_tb.cycle, count % desc_size);
  endtask

  // Post every job with its own doorbell, writing its descriptor into its entry once the ring has
  // room for it
  task automatic submit_refill();
    int unsigned fetched;
    logic [31:0] cons_seen;
    logic [31:0] cons;
    fetched = 0;
    cons_seen = 0;
    for (int unsigned k = 0; k < num_jobs; k++) begin
      while (k - fetched >= desc_size - 1) begin
        repeat (8 + ym_tb.u_regs.next_rand() % 32) @(posedge i_clk);
        ym_tb.u_regs.read_ok(REG_ENC_DESC_CONS, cons);
        fetched += (cons + desc_size - cons_seen) % desc_size;
        cons_seen = cons;
      end
      ym_tb.u_host_mem.put_beat(descriptors.addr[k], descriptors.data[k]);
      submit(k + 1);
    end
    $display("[tb] cycle %0d: %0d encode jobs posted through a ring of %0d", ym_tb.cycle, num_jobs,
             desc_size);
  endtask

  // Read ENC_CMPL_PROD, count the new completions and hand their entries back
  task automatic update_completions(int unsigned expected_total);
    logic [31:0] prod;
    int unsigned delta;
    ym_tb.u_regs.read_ok(REG_ENC_CMPL_PROD, prod);
    if (prod >= cmpl_size) begin
      note_error($sformatf("ENC_CMPL_PROD %0d outside a ring of %0d", prod, cmpl_size));
      return;
    end
    delta = (prod + cmpl_size - prod_index) % cmpl_size;
    if (delta == 0) return;
    seen += delta;
    prod_index = prod;
    u_check.check_prod_read(seen, ym_tb.u_regs.last_ar_cycle, ym_tb.u_regs.cycle);
    $display("[tb] cycle %0d: %0d of %0d encode completions seen", ym_tb.cycle, seen, expected_total);
    if (seen > expected_total)
      note_error($sformatf("%0d encode completions for %0d expected", seen, expected_total));
    ym_tb.u_regs.write_ok(REG_ENC_CMPL_CONS, prod);
  endtask

  // Take completions by interrupt or by polling until serve_target is reached or serve_stop is
  // set. Only the encode causes are cleared, because the decode flow owns the others.
  task automatic serve();
    logic [31:0] status;
    int unsigned waited;
    if (ym_tb.cycle < hold_until) begin
      $display("[tb] cycle %0d: encode completion ring left undrained until cycle %0d", ym_tb.cycle,
               hold_until);
      while (ym_tb.cycle < hold_until && !serve_stop) @(posedge i_clk);
    end
    while (!serve_stop && seen < serve_target) begin
      if (srst_busy) begin
        @(posedge i_clk);
        continue;
      end
      waited = 0;
      if (irq_mode) begin
        while (o_irq !== 1'b1 && !serve_stop && !srst_busy && waited < IRQ_WAIT) begin
          @(posedge i_clk);
          waited++;
        end
        if (o_irq === 1'b1 && !serve_stop && !srst_busy) begin
          ym_tb.u_regs.read_ok(REG_IRQ_STATUS, status);
          if ((status & ENC_IRQ_BITS) != 0) ym_tb.u_regs.write_ok(REG_IRQ_STATUS, status & ENC_IRQ_BITS);
          else repeat (OTHER_CAUSE_WAIT) @(posedge i_clk);
        end
      end else begin
        waited = 20 + ym_tb.u_regs.next_rand() % 400;
        while (waited != 0 && !serve_stop && !srst_busy) begin
          @(posedge i_clk);
          waited--;
        end
      end
      if (!serve_stop && !srst_busy) update_completions(serve_target);
      if (error_count > 20) ym_tb.finish_case();
    end
  endtask

  task automatic wait_completions(int unsigned target);
    serve_stop = 0;
    serve_target = target;
    serve();
  endtask

  // DR-33: each driver's read-modify-write of its own control register while the other
  // direction runs. The encode ring is enabled by the first sequence, with its jobs posted.
  task automatic control_rmw();
    logic [31:0] control;
    logic [31:0] enc_control;
    ym_tb.u_regs.read_ok(REG_CONTROL, control);
    ym_tb.u_regs.read_ok(REG_ENC_CONTROL, enc_control);
    if (control[1:0] != 2'b01 || enc_control[1:0] != 2'b00)
      note_error($sformatf("DR-33: CONTROL %h and ENC_CONTROL %h before the sequence", control, enc_control));
    ym_tb.u_regs.write_ok(REG_ENC_CONTROL, enc_control | (32'(1) << ENC_CONTROL_ENABLE));
    ym_tb.u_regs.write_ok(REG_CONTROL, control);
    expect_reg(REG_ENC_CONTROL, 32'(1) << ENC_CONTROL_ENABLE, 32'h3,
               "DR-33: ENC_CONTROL after the CONTROL write");
    expect_reg(REG_CONTROL, control, 32'h3, "DR-33: CONTROL after the ENC_CONTROL write");

    // The other order, both directions running
    ym_tb.u_regs.read_ok(REG_ENC_CONTROL, enc_control);
    ym_tb.u_regs.read_ok(REG_CONTROL, control);
    ym_tb.u_regs.write_ok(REG_CONTROL, control);
    ym_tb.u_regs.write_ok(REG_ENC_CONTROL, enc_control);
    expect_reg(REG_CONTROL, 32'h1, 32'h3, "DR-33: CONTROL after the ENC_CONTROL write");
    expect_reg(REG_ENC_CONTROL, 32'(1) << ENC_CONTROL_ENABLE, 32'h3,
               "DR-33: ENC_CONTROL after the CONTROL write");
    $display("[tb] cycle %0d: DR-33 sequences done, %0d encode completions and %0d decode completions seen",
             ym_tb.cycle, seen, ym_tb.cmpl_seen);
  endtask

  // Beats of llr.hex before the packet of decode job k, which the case leaves out
  function automatic longint unsigned beats_before_packet(int k);
    int packets;
    packets = 0;
    for (int i = 0; i < ym_tb.llr.size(); i++) begin
      if (packets == k) return i;
      packets += int'(ym_tb.llr.last[i]);
    end
    if (packets != k)
      note_error($sformatf("loopback: llr.hex holds %0d packets, fewer than %0d", packets, k));
    return ym_tb.llr.size();
  endfunction

  // Bit n of an output run, bit 0 being the most significant bit of its first byte
  function automatic bit run_bit(logic [63:0] addr, longint unsigned n);
    logic [63:0] byte_addr;
    logic [AXI_DATA_W-1:0] beat;
    byte_addr = addr + 64'(n / 8);
    beat = ym_tb.u_host_mem.get_beat(byte_addr);
    return beat[8*int'(byte_addr[5:0])+7-int'(n%8)];
  endfunction

  // Send decode job k's packet built from encode job k's output run, once that job has
  // completed. The model's convention is that a positive LLR favours bit 0.
  task automatic loopback(int k);
    longint unsigned pause;
    logic [AXI_DATA_W-1:0] dec_desc;
    logic [AXI_DATA_W-1:0] enc_desc;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_DATA_W-1:0] beat;
    logic [TAG_W-1:0] tag;
    longint unsigned g;
    longint unsigned n;
    pause = beats_before_packet(k);
    while (seen <= k) @(posedge i_clk);
    while (ym_tb.u_llr_src.sent < pause || i_s_axis_llr_tvalid) @(posedge i_clk);

    // Parameters from both descriptors in host memory
    dec_desc = ym_tb.u_host_mem.get_beat(ym_tb.desc_base + 64'(k * DESC_BYTES));
    enc_desc = ym_tb.u_host_mem.get_beat(desc_base + 64'(k * DESC_BYTES));
    tag = dec_desc[15:0];
    g = 64'(dec_desc[127:96]);
    if ({dec_desc[23], dec_desc[16]} != {enc_desc[23], enc_desc[16]} || dec_desc[31:24] != enc_desc[31:24] ||
        dec_desc[33:32] != enc_desc[33:32] || dec_desc[87:64] != enc_desc[87:64] || g != 64'(enc_desc[127:96]) ||
        dec_desc[159:128] != enc_desc[159:128])
      note_error($sformatf(
                 "loopback: decode job %0d and encode job %0d differ in graph, lbrm, Qm, Nl, rv, A, G or tbs_lbrm",
                 k,
                 k
                 ));
    for (longint unsigned b = 0; b < (g + WORD_POS - 1) / WORD_POS; b++) begin
      beat = '0;
      for (int unsigned l = 0; l < WORD_POS; l++) begin
        n = b * WORD_POS + l;
        if (n < g) beat[LLR_W*l+:LLR_W] = run_bit(enc_desc[255:192], n) ? LLR_ONE_BIT : LLR_ZERO_BIT;
      end
      data.push_back(beat);
    end
    for (int i = data.size() - 1; i >= 0; i--) ym_tb.u_llr_src.put_front(tag, i == data.size() - 1, data[i]);
    ym_tb.u_llr_src.pause_at = -1;
    $display("[tb] cycle %0d: loopback packet of %0d beats for decode job %0d (tag %h) from encode job %0d",
             ym_tb.cycle, data.size(), k, tag, k);
  endtask

  // Index for the write stream during a soft reset: it must differ from the value before the
  // reset and from 0, and post no job beyond those that follow, so that its outcome shows
  function automatic int unsigned stream_index(int unsigned previous, int unsigned after);
    for (int unsigned m = 1; m <= after; m++) if (m != previous) return m;
    return 0;
  endfunction

  // One encode soft reset: request, watch, checks, then the jobs posted again
  task automatic soft_reset();
    logic [31:0] control;
    logic [31:0] data;
    int unsigned previous;
    int unsigned held;
    int unsigned inside_reads;
    longint unsigned last_busy_ar;
    longint unsigned first_idle_ar;

    // Trigger
    case (srst_kind)
      "payload_ar": while (u_check.payload_ar_count < srst_at) @(posedge i_clk);
      "out_aw": while (u_check.out_aw_count < srst_at) @(posedge i_clk);
      "cmpl_aw": while (u_check.cmpl_aw_count < srst_at) @(posedge i_clk);
      default: while (ym_tb.cycle < doorbell_cycles[0] + srst_at) @(posedge i_clk);
    endcase
    $display(
        "[tb] cycle %0d: encode soft-reset trigger %s %0d reached, %0d payload reads, %0d output writes, %0d completions",
        ym_tb.cycle, srst_kind, srst_at, u_check.payload_ar_count, u_check.out_aw_count,
        u_check.cmpl_aw_count);
    repeat (srst_delay) @(posedge i_clk);

    // Read-modify-write of ENC_CONTROL, then writes of ENC_DESC_PROD in every cycle the slave takes
    // one. They are ignored while the reset lasts and applied from the first cycle after it, so
    // their value differs from the index before the reset and from 0 where the jobs allow.
    srst_busy = 1;
    ym_tb.u_regs.read_ok(REG_ENC_CONTROL, control);
    if (control[1:0] != 2'b01) note_error($sformatf("ENC_CONTROL %h before the encode soft reset", control));
    previous = num_jobs % desc_size;
    held = stream_index(previous, resubmit ? num_jobs : 0);
    u_check.srst_taken = 0;
    u_check.watch_offers.delete();
    u_check.watch_ids.delete();
    u_check.watch = 1;
    ym_tb.u_regs.stream_stop = 0;
    fork
      ym_tb.u_regs.write_stream(REG_ENC_CONTROL, control | (32'(1) << ENC_CONTROL_SOFT_RESET),
                                REG_ENC_DESC_PROD, held);
      begin
        watch_reset(0, 1, previous, last_busy_ar, first_idle_ar, inside_reads);
        repeat (4) @(posedge i_clk);
        ym_tb.u_regs.stream_stop = 1;
      end
    join
    u_check.watch = 0;
    if (!u_check.srst_taken) note_error("the ENC_CONTROL write of the soft reset was not seen at the slave");
    $display(
        "[tb] encode soft reset requested with %0d payload reads, %0d output writes and %0d completion writes open, %0d jobs in flight",
        u_check.srst_payload_open, u_check.srst_out_open, u_check.srst_cmpl_open, u_check.srst_jobs_open);

    // The burst that the trigger names must still be open, or the case tests nothing
    if (srst_delay == 0 && srst_kind == "payload_ar" && u_check.srst_payload_open == 0)
      note_error("no payload read open when the encode soft reset was requested");
    if (srst_delay == 0 && srst_kind == "out_aw" && u_check.srst_out_open == 0)
      note_error("no output write open when the encode soft reset was requested");
    if (srst_delay == 0 && srst_kind == "cmpl_aw" && u_check.srst_cmpl_open == 0)
      note_error("no completion write open when the encode soft reset was requested");
    check_stream(last_busy_ar, first_idle_ar, "encode");
    foreach (u_check.watch_offers[i]) begin
      if (u_check.watch_offers[i] > ym_tb.u_regs.stream_answered[0] && u_check.watch_offers[i] <= last_busy_ar)
        note_error($sformatf(
                   "encode burst of ID %0d offered in cycle %0d, during its soft reset",
                   u_check.watch_ids[i],
                   u_check.watch_offers[i]
                   ));
    end
    u_check.soft_reset_done();
    $display(
        "[tb] cycle %0d: encode soft reset done, last seen in progress at cycle %0d, ENC_DESC_PROD = %0d written %0d times, %0d reads in the reset",
        ym_tb.cycle, last_busy_ar, held, ym_tb.u_regs.stream_taken.size() - 1, inside_reads);

    // Indices cleared and the held write applied, configuration kept, decode untouched
    expect_reg(REG_ENC_DESC_PROD, held, '1, "ENC_DESC_PROD written after the encode soft reset");
    ym_tb.u_regs.read_ok(REG_ENC_DESC_CONS, data);
    if (data > held)
      note_error($sformatf("ENC_DESC_CONS %0d after the encode soft reset, %0d posted", data, held));
    expect_reg(REG_ENC_CMPL_CONS, 0, '1, "ENC_CMPL_CONS after the encode soft reset");
    if (held == 0) expect_reg(REG_ENC_CMPL_PROD, 0, '1, "ENC_CMPL_PROD after the encode soft reset");
    expect_reg(REG_ENC_CONTROL, 32'(1) << ENC_CONTROL_ENABLE, 32'h3,
               "ENC_CONTROL after the encode soft reset");
    expect_reg(REG_STATUS, 0, 32'h7 << STATUS_ENC_SRST,
               "STATUS encode reset and error bits after the soft reset");
    expect_reg(REG_IRQ_ENABLE, 32'(ym_tb.irq_enable), 32'((1 << IRQ_W) - 1),
               "IRQ_ENABLE after the encode soft reset");
    check_config("after the encode soft reset");
    if (!ym_tb.soft_reset_requested())
      expect_reg(REG_CONTROL, 32'h1, 32'h3, "CONTROL after the encode soft reset");
    seen = 0;
    prod_index = 0;
    doorbell_cycles.delete();
    srst_busy = 0;
    if (resubmit && held != num_jobs) submit(num_jobs);
  endtask

  // Follow a soft reset to its end with reads of its control register. An index read counts as
  // made inside the reset when a later control read still shows the reset, and must then show the
  // index from before it.
  task automatic watch_reset(input bit decode, input bit check_index, input int unsigned previous,
                             output longint unsigned last_busy, output longint unsigned first_idle,
                             output int unsigned inside_reads);
    logic [AXIL_ADDR_W-1:0] control_addr;
    logic [AXIL_ADDR_W-1:0] index_addr;
    int unsigned reset_bit;
    int unsigned status_bit;
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] index;
    bit index_pending;
    bit status_seen;
    bit time_seen;
    bit in_progress;
    control_addr = decode ? REG_CONTROL : REG_ENC_CONTROL;
    index_addr = decode ? REG_DESC_PROD : REG_ENC_DESC_PROD;
    reset_bit = decode ? 1 : ENC_CONTROL_SOFT_RESET;
    status_bit = decode ? 1 : STATUS_ENC_SRST;
    last_busy = 0;
    first_idle = 0;
    inside_reads = 0;
    index_pending = 0;
    status_seen = 0;
    time_seen = 0;
    index = '0;
    while (ym_tb.u_regs.stream_taken.size() == 0) @(posedge i_clk);

    // The case proves that the other direction was running when the reset came
    if (other_busy_check) begin
      ym_tb.u_regs.read_ok(REG_STATUS, status);
      if (!status[decode?STATUS_ENC_BUSY : 0])
        note_error($sformatf(
                   "STATUS %h at the %s soft reset: the %s direction is not busy",
                   status,
                   decode ? "decode" : "encode",
                   decode ? "encode" : "decode"
                   ));
    end
    in_progress = 1;
    while (in_progress) begin
      ym_tb.u_regs.read_ok(control_addr, data);
      in_progress = data[reset_bit] || ym_tb.u_regs.last_ar_cycle <= ym_tb.u_regs.stream_taken[0];
      if (!data[reset_bit]) begin
        if (!in_progress) first_idle = ym_tb.u_regs.last_ar_cycle;
        continue;
      end
      last_busy = ym_tb.u_regs.last_ar_cycle;
      if (index_pending) begin
        inside_reads++;
        index_pending = 0;
        if (index != previous)
          note_error($sformatf(
                     "ring index %h reads %0d inside the soft reset after writes to it, %0d before the reset",
                     index_addr,
                     index,
                     previous
                     ));
      end
      if (decode && ym_tb.srst_first_ready <= last_busy)
        note_error($sformatf("ready high in cycle %0d during the soft reset", ym_tb.srst_first_ready));

      // Status, TIME and the index once each while the reset lasts
      if (!status_seen) begin
        status_seen = 1;
        ym_tb.u_regs.read_ok(REG_STATUS, status);
        if (!status[status_bit])
          note_error($sformatf("STATUS %h does not show the soft reset of register %h", status, control_addr
                     ));
      end else if (decode && ym_tb.time_written && !time_seen) begin
        time_seen = 1;
        ym_tb.check_time("TIME during the soft reset");
      end else if (check_index && inside_reads == 0 && ym_tb.u_regs.stream_taken.size() > 1) begin
        ym_tb.u_regs.read_ok(index_addr, index);
        index_pending = ym_tb.u_regs.stream_taken[1] < ym_tb.u_regs.last_ar_cycle;
      end
    end
  endtask

  // The slave takes writes while the reset lasts, and one of the writes offered back to back falls
  // between the last control read that showed the reset and the first that did not. The slave takes
  // one write every second cycle, so that write comes within two cycles of the end.
  function automatic void check_stream(longint unsigned last_busy, longint unsigned first_idle,
                                       string direction);
    int unsigned during;
    int unsigned window;
    longint unsigned low;
    longint unsigned first_after;
    during = 0;
    window = 0;
    first_after = 0;
    low = last_busy != 0 ? last_busy : ym_tb.u_regs.stream_taken[0];
    foreach (ym_tb.u_regs.stream_taken[i]) begin
      if (i != 0 && ym_tb.u_regs.stream_taken[i] <= last_busy) during++;
      if (ym_tb.u_regs.stream_taken[i] > low && ym_tb.u_regs.stream_taken[i] <= first_idle) begin
        if (window == 0) first_after = ym_tb.u_regs.stream_taken[i];
        window++;
      end
    end
    if (last_busy != 0 && during == 0)
      note_error($sformatf("no register write taken while the %s soft reset showed", direction));
    if (first_idle == 0) note_error($sformatf("the end of the %s soft reset was not seen", direction));
    else if (window == 0)
      note_error($sformatf(
                 "no register write taken in cycles %0d to %0d, around the end of the %s soft reset",
                 low + 1,
                 first_idle,
                 direction
                 ));
    $display(
        "[tb] %s soft reset: %0d writes taken while it showed, ended in cycles %0d to %0d, first write there in cycle %0d",
        direction, during, low + 1, first_idle, first_after);
  endfunction

  // Encode jobs, with the doorbell after the decode one
  task automatic run();
    if (!active) return;
    while (!dec_doorbell_seen && !(dec_jobs == 0)) @(posedge i_clk);
    repeat (doorbell_delay) @(posedge i_clk);
    if (serial) begin
      for (int unsigned k = 0; k < num_jobs; k++) begin
        submit(k + 1);
        wait_completions(k + 1);
      end
    end else begin
      if (!refill) submit(num_jobs);
      fork
        if (refill) submit_refill();
        begin
          if (srst_kind != "") begin
            fork
              begin
                serve_target = '1;
                serve_stop = 0;
                serve();
              end
              begin
                soft_reset();
                serve_stop = 1;
              end
            join
            if (expect_completions != 0) wait_completions(expect_completions);
          end else begin
            wait_completions(expect_completions);
          end
        end
        if (loopback_job >= 0) loopback(loopback_job);
        if (rmw_race) control_rmw();
      join
    end
    $display("[tb] cycle %0d: %0d encode completions seen", ym_tb.cycle, seen);
  endtask

  // Cycles per encoded block between the first and the last completion response
  function automatic void report_perf();
    longint unsigned span;
    int unsigned blocks;
    int unsigned per_block;
    int j;
    if (u_check.cmpl_answer.size() < 2) begin
      note_error("encode perf: fewer than two completions");
      return;
    end
    blocks = 0;
    for (int i = 1; i < u_check.cmpl_answer.size(); i++) begin
      j = u_check.cmpl_of_job[i];
      if (j >= 0 && u_check.jobs[j].legal) blocks += u_check.jobs[j].tb.c;
    end
    if (blocks == 0) begin
      note_error("encode perf: the completions after the first hold no code blocks");
      return;
    end
    span = u_check.cmpl_answer[$] - u_check.cmpl_answer[0];
    per_block = int'((span + blocks - 1) / blocks);
    if (perf_check) $display("ENC_PERF cycles_per_block=%0d target=%0d", per_block, perf_target);
    else $display("ENC_PERF cycles_per_block=%0d target=none", per_block);
    $display("[tb] encode perf: %0d cycles for %0d blocks after the first completion", span, blocks);
    if (perf_check && per_block > perf_target)
      note_error($sformatf("encode perf: %0d cycles per block above the target of %0d", per_block, perf_target
                 ));
  endfunction

  // Doorbell to completion response of each one-block job that its own doorbell posted to an idle
  // ring: every job with enc_serial 1, the first one otherwise, and none around a soft reset
  function automatic void report_latency();
    int j;
    if (srst_kind != "") return;
    foreach (doorbell_cycles[k]) begin
      if (k >= u_check.cmpl_answer.size() || (k != 0 && !serial)) break;
      j = u_check.cmpl_of_job[k];
      if (j < 0 || !u_check.jobs[j].legal || u_check.jobs[j].tb.c != 1) continue;
      $display("ENC_LATENCY job=%0d cycles=%0d tag=%h", k, u_check.cmpl_answer[k] - doorbell_cycles[k],
               u_check.jobs[j].desc.tag);
    end
  endfunction

  // Counters against the completions seen at the port
  task automatic check_counters();
    int unsigned desc_errors;
    int unsigned read_errors;
    int unsigned write_errors;
    int unsigned blocks;
    int j;
    logic [31:0] data;
    desc_errors = 0;
    read_errors = 0;
    write_errors = 0;
    blocks = 0;
    foreach (u_check.jobs[k]) begin
      if (!u_check.jobs[k].completed) continue;
      desc_errors += 32'(!u_check.jobs[k].legal);
      read_errors += 32'(u_check.jobs[k].read_errors != 0);
      write_errors += 32'(u_check.jobs[k].out_errors != 0);
      if (u_check.jobs[k].legal) blocks += u_check.jobs[k].tb.c;
    end
    foreach (u_check.cmpl_resp[i]) write_errors += 32'(u_check.cmpl_resp[i] != AXI_RESP_OKAY);
    expect_reg(REG_ENC_ERR_DESC, desc_errors, '1, "ENC_ERR_DESC against the completions");
    expect_reg(REG_ENC_ERR_READ, read_errors, '1, "ENC_ERR_READ against the completions");
    if (srst_kind == "")
      expect_reg(REG_ENC_ERR_WRITE, write_errors, '1, "ENC_ERR_WRITE against the completions");
    ym_tb.u_regs.read_ok(REG_ENC_PERF_BLOCKS, data);
    if (srst_kind == "" ? data != blocks : data < blocks)
      note_error($sformatf("ENC_PERF_BLOCKS %0d, the completed jobs hold %0d blocks", data, blocks));
  endtask

  // Every fetch against the model's line: descriptor fields, run length, last strobes, legality.
  // A soft reset makes the fetches before it depend on timing, so only cases without one compare.
  // The model gives G, the beats and the last strobes as 0 for an illegal descriptor.
  function automatic void compare_fetches();
    expected_job_t line;
    int unsigned compared;
    int unsigned tail;
    if (expected_jobs.size() == 0 || srst_kind != "") return;
    compared = 0;
    if (u_check.jobs.size() != expected_jobs.size())
      note_error(
          $sformatf(
          "%0d encode fetches seen, expect_enc_jobs.txt lists %0d", u_check.jobs.size(), expected_jobs.size()
          ));
    foreach (u_check.jobs[k]) begin
      if (k >= expected_jobs.size()) break;
      line = expected_jobs[k];
      tail = int'(((u_check.jobs[k].desc.g % RUN_BEAT_BITS) + 7) / 8);
      if (tail == 0) tail = AXI_STRB_W;
      if (u_check.jobs[k].entry != line.entry || u_check.jobs[k].desc.tag != line.tag ||
          u_check.jobs[k].desc.tb_addr != line.tb_addr || u_check.jobs[k].desc.tbs != line.a ||
          u_check.jobs[k].desc.out_addr != line.out_addr || (line.state != 0 && u_check.jobs[k].desc.g != line.g))
        note_error($sformatf(
                   "encode fetch %0d: entry %0d tag %h differs from its line in expect_enc_jobs.txt",
                   k,
                   u_check.jobs[k].entry,
                   u_check.jobs[k].desc.tag
                   ));
      else if (u_check.jobs[k].legal != (line.state != 0))
        note_error($sformatf(
                   "encode fetch %0d (tag %h): the testbench finds it %s (%s), the model %s",
                   k,
                   line.tag,
                   u_check.jobs[k].legal ? "legal" : "illegal",
                   illegal_name(
                       u_check.jobs[k].tb.reason
                   ),
                   line.state != 0 ? "legal" : "illegal"
                   ));
      else if (u_check.jobs[k].legal && (u_check.jobs[k].tb.run_beats != line.beats || tail != line.last))
        note_error($sformatf(
                   "encode fetch %0d (tag %h): %0d beats with %0d bytes in the last, the model gives %0d and %0d",
                   k,
                   line.tag,
                   u_check.jobs[k].tb.run_beats,
                   tail,
                   line.beats,
                   line.last
                   ));
      else compared++;
    end
    $display("[tb] encode fetches: %0d of %0d agree with expect_enc_jobs.txt", compared,
             expected_jobs.size());
  endfunction

  task automatic final_checks();
    if (!active) return;
    u_check.final_check();
    compare_fetches();
    check_counters();
    if (seen != expect_completions)
      note_error($sformatf("%0d encode completions seen, %0d expected", seen, expect_completions));
    if (perf_mode) report_perf();
    report_latency();
  endtask

endmodule
