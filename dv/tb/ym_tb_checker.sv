// Top-level port checks

module ym_tb_checker
  import ym_pkg::*;
  import ym_tb_pkg::*;
#(
  parameter int unsigned IRQ_SETTLE = 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_irq_check_en,
  input logic i_s_axil_awvalid,
  input logic o_s_axil_awready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input logic i_s_axil_wvalid,
  input logic o_s_axil_wready,
  input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
  input logic o_s_axil_bvalid,
  input logic i_s_axil_bready,
  input logic [1:0] o_s_axil_bresp,
  input logic i_s_axil_arvalid,
  input logic o_s_axil_arready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
  input logic o_s_axil_rvalid,
  input logic i_s_axil_rready,
  input logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
  input logic [1:0] o_s_axil_rresp,
  input logic o_m_axi_host_awvalid,
  input logic i_m_axi_host_awready,
  input logic [AXI_ID_W-1:0] o_m_axi_host_awid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_host_awaddr,
  input logic [AXI_LEN_W-1:0] o_m_axi_host_awlen,
  input logic [2:0] o_m_axi_host_awsize,
  input logic [1:0] o_m_axi_host_awburst,
  input logic [3:0] o_m_axi_host_awcache,
  input logic [2:0] o_m_axi_host_awprot,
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
  input logic [2:0] o_m_axi_host_arsize,
  input logic [1:0] o_m_axi_host_arburst,
  input logic [3:0] o_m_axi_host_arcache,
  input logic [2:0] o_m_axi_host_arprot,
  input logic i_m_axi_host_rvalid,
  input logic o_m_axi_host_rready,
  input logic [AXI_ID_W-1:0] i_m_axi_host_rid,
  input logic [AXI_DATA_W-1:0] i_m_axi_host_rdata,
  input logic [1:0] i_m_axi_host_rresp,
  input logic i_m_axi_host_rlast,
  input logic o_m_axi_harq_awvalid,
  input logic i_m_axi_harq_awready,
  input logic [AXI_ID_W-1:0] o_m_axi_harq_awid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_harq_awaddr,
  input logic [AXI_LEN_W-1:0] o_m_axi_harq_awlen,
  input logic [2:0] o_m_axi_harq_awsize,
  input logic [1:0] o_m_axi_harq_awburst,
  input logic [3:0] o_m_axi_harq_awcache,
  input logic [2:0] o_m_axi_harq_awprot,
  input logic o_m_axi_harq_wvalid,
  input logic i_m_axi_harq_wready,
  input logic [AXI_DATA_W-1:0] o_m_axi_harq_wdata,
  input logic [AXI_STRB_W-1:0] o_m_axi_harq_wstrb,
  input logic o_m_axi_harq_wlast,
  input logic i_m_axi_harq_bvalid,
  input logic o_m_axi_harq_bready,
  input logic [AXI_ID_W-1:0] i_m_axi_harq_bid,
  input logic [1:0] i_m_axi_harq_bresp,
  input logic o_m_axi_harq_arvalid,
  input logic i_m_axi_harq_arready,
  input logic [AXI_ID_W-1:0] o_m_axi_harq_arid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_harq_araddr,
  input logic [AXI_LEN_W-1:0] o_m_axi_harq_arlen,
  input logic [2:0] o_m_axi_harq_arsize,
  input logic [1:0] o_m_axi_harq_arburst,
  input logic [3:0] o_m_axi_harq_arcache,
  input logic [2:0] o_m_axi_harq_arprot,
  input logic i_m_axi_harq_rvalid,
  input logic o_m_axi_harq_rready,
  input logic [AXI_ID_W-1:0] i_m_axi_harq_rid,
  input logic [AXI_DATA_W-1:0] i_m_axi_harq_rdata,
  input logic [1:0] i_m_axi_harq_rresp,
  input logic i_m_axi_harq_rlast,
  input logic i_s_axis_llr_tvalid,
  input logic o_s_axis_llr_tready,
  input logic [AXI_DATA_W-1:0] i_s_axis_llr_tdata,
  input logic [TAG_W-1:0] i_s_axis_llr_tuser,
  input logic i_s_axis_llr_tlast,
  input logic o_irq
);

  // No reset cycle has passed before the first edge
  logic reset_held = 1'b0;

  always @(posedge i_clk) reset_held <= !i_rst_n;

  // Memory ports
  ym_tb_axi_check #(
    .NAME("m_axi_host"),
    .MAX_BURSTS(0),
    .BUS_RULE(1'b1)
  ) u_host_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_awvalid(o_m_axi_host_awvalid),
    .i_awready(i_m_axi_host_awready),
    .i_awid(o_m_axi_host_awid),
    .i_awaddr(o_m_axi_host_awaddr),
    .i_awlen(o_m_axi_host_awlen),
    .i_awsize(o_m_axi_host_awsize),
    .i_awburst(o_m_axi_host_awburst),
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
    .i_arsize(o_m_axi_host_arsize),
    .i_arburst(o_m_axi_host_arburst),
    .i_rvalid(i_m_axi_host_rvalid),
    .i_rready(o_m_axi_host_rready),
    .i_rid(i_m_axi_host_rid),
    .i_rdata(i_m_axi_host_rdata),
    .i_rresp(i_m_axi_host_rresp),
    .i_rlast(i_m_axi_host_rlast)
  );

  ym_tb_axi_check #(
    .NAME("m_axi_harq"),
    .MAX_BURSTS(8),
    .BUS_RULE(1'b1)
  ) u_harq_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_awvalid(o_m_axi_harq_awvalid),
    .i_awready(i_m_axi_harq_awready),
    .i_awid(o_m_axi_harq_awid),
    .i_awaddr(o_m_axi_harq_awaddr),
    .i_awlen(o_m_axi_harq_awlen),
    .i_awsize(o_m_axi_harq_awsize),
    .i_awburst(o_m_axi_harq_awburst),
    .i_wvalid(o_m_axi_harq_wvalid),
    .i_wready(i_m_axi_harq_wready),
    .i_wdata(o_m_axi_harq_wdata),
    .i_wstrb(o_m_axi_harq_wstrb),
    .i_wlast(o_m_axi_harq_wlast),
    .i_bvalid(i_m_axi_harq_bvalid),
    .i_bready(o_m_axi_harq_bready),
    .i_bid(i_m_axi_harq_bid),
    .i_bresp(i_m_axi_harq_bresp),
    .i_arvalid(o_m_axi_harq_arvalid),
    .i_arready(i_m_axi_harq_arready),
    .i_arid(o_m_axi_harq_arid),
    .i_araddr(o_m_axi_harq_araddr),
    .i_arlen(o_m_axi_harq_arlen),
    .i_arsize(o_m_axi_harq_arsize),
    .i_arburst(o_m_axi_harq_arburst),
    .i_rvalid(i_m_axi_harq_rvalid),
    .i_rready(o_m_axi_harq_rready),
    .i_rid(i_m_axi_harq_rid),
    .i_rdata(i_m_axi_harq_rdata),
    .i_rresp(i_m_axi_harq_rresp),
    .i_rlast(i_m_axi_harq_rlast)
  );

  // Host port IDs and the burst length of each source
  a_host_write_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_host_awvalid |-> o_m_axi_host_awid inside {HOST_ID_OUT, HOST_ID_CMPL, HOST_ID_SOFT,
                                                       HOST_ID_ENC_OUT, HOST_ID_ENC_CMPL})
  else note_error($sformatf("m_axi_host: write ID %0d", o_m_axi_host_awid));

  a_host_read_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_host_arvalid |-> o_m_axi_host_arid inside {HOST_ID_DESC, HOST_ID_ENC_DESC, HOST_ID_PAYLOAD})
  else note_error($sformatf("m_axi_host: read ID %0d", o_m_axi_host_arid));

  a_host_desc_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_host_arvalid && o_m_axi_host_arid inside {HOST_ID_DESC, HOST_ID_ENC_DESC} |->
        o_m_axi_host_arlen == '0)
  else
    note_error(
        $sformatf(
        "m_axi_host: descriptor read of ID %0d with %0d beats", o_m_axi_host_arid, o_m_axi_host_arlen + 1));

  a_host_cmpl_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_host_awvalid && o_m_axi_host_awid inside {HOST_ID_CMPL, HOST_ID_ENC_CMPL} |->
        o_m_axi_host_awlen == ((o_m_axi_host_awid == HOST_ID_CMPL) ? AXI_LEN_W'(CMPL_BEATS - 1) : '0))
  else
    note_error(
        $sformatf(
        "m_axi_host: completion write of ID %0d with %0d beats", o_m_axi_host_awid, o_m_axi_host_awlen + 1));

  // Slave outputs idle in reset, from its second cycle
  a_slave_reset_idle :
  assert property (@(posedge i_clk)
    (!i_rst_n && reset_held) |-> !(o_s_axil_awready || o_s_axil_wready || o_s_axil_bvalid ||
                                   o_s_axil_arready || o_s_axil_rvalid || o_s_axis_llr_tready ||
                                   o_irq))
  else note_error("register slave, stream or interrupt active during reset");

  // Register slave responses stable while waiting
  a_axil_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_s_axil_bvalid && !i_s_axil_bready) |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ))
  else note_error("s_axil: B changed while stalled");

  a_axil_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_s_axil_rvalid && !i_s_axil_rready) |=>
        o_s_axil_rvalid && $stable(
      {o_s_axil_rdata, o_s_axil_rresp}
  ))
  else note_error("s_axil: R changed while stalled");

  // Testbench drivers keep their own payloads stable
  a_axil_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_s_axil_awvalid && !o_s_axil_awready) |=> i_s_axil_awvalid && $stable(
      i_s_axil_awaddr
  ))
  else note_error("testbench: s_axil AW changed while stalled");

  a_axil_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_s_axil_wvalid && !o_s_axil_wready) |=>
        i_s_axil_wvalid && $stable(
      {i_s_axil_wdata, i_s_axil_wstrb}
  ))
  else note_error("testbench: s_axil W changed while stalled");

  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_s_axis_llr_tvalid && !o_s_axis_llr_tready) |=> i_s_axis_llr_tvalid &&
        $stable(
      {i_s_axis_llr_tdata, i_s_axis_llr_tuser, i_s_axis_llr_tlast}
  ))
  else note_error("testbench: stream beat changed while stalled");

  // Interrupt shadow from the register writes and completion responses seen at the ports
  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [AXIL_DATA_W-1:0] write_data;
  logic [IRQ_W-1:0] enable_shadow;
  logic cmpl_pending;
  logic cmpl_in_window;
  logic ambiguous;
  logic write_open;
  int unsigned off_cycles;
  int unsigned on_cycles;
  int unsigned quiet_cycles;
  logic cmpl_posted;

  assign cmpl_posted = i_m_axi_host_bvalid && o_m_axi_host_bready &&
      i_m_axi_host_bid == HOST_ID_CMPL && i_m_axi_host_bresp == AXI_RESP_OKAY;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_addr <= '0;
      write_data <= '0;
      enable_shadow <= '0;
      cmpl_pending <= 1'b0;
      cmpl_in_window <= 1'b0;
      ambiguous <= 1'b0;
      write_open <= 1'b0;
    end else begin
      if (i_s_axil_awvalid && o_s_axil_awready) write_addr <= i_s_axil_awaddr;
      if (i_s_axil_wvalid && o_s_axil_wready) write_data <= i_s_axil_wdata;
      if (!write_open && ((i_s_axil_awvalid && o_s_axil_awready) ||
                          (i_s_axil_wvalid && o_s_axil_wready))) begin
        write_open <= 1'b1;
        cmpl_in_window <= cmpl_posted;
      end else if (cmpl_posted) begin
        cmpl_in_window <= 1'b1;
      end
      if (cmpl_posted) cmpl_pending <= 1'b1;

      // A clear that raced with a completion leaves the bit unknown until the next event
      if (o_s_axil_bvalid && i_s_axil_bready && write_open) begin
        write_open <= 1'b0;
        if (write_addr == REG_IRQ_ENABLE && o_s_axil_bresp == AXI_RESP_OKAY)
          enable_shadow <= write_data[IRQ_W-1:0];
        if (write_addr == REG_IRQ_STATUS && write_data[IRQ_CMPL]) begin
          cmpl_pending <= cmpl_posted;
          ambiguous <= cmpl_in_window && !cmpl_posted;
        end
      end else if (cmpl_posted) begin
        ambiguous <= 1'b0;
      end
    end
  end

  // A register write between its first handshake and its response may already have acted
  always @(posedge i_clk) begin
    if (!i_rst_n || !i_irq_check_en || write_open) begin
      off_cycles <= 0;
      on_cycles <= 0;
      quiet_cycles <= 0;
    end else begin
      off_cycles <= (enable_shadow == '0) ? off_cycles + 1 : 0;
      on_cycles <= (enable_shadow[IRQ_CMPL] && cmpl_pending && !ambiguous) ? on_cycles + 1 : 0;
      quiet_cycles <= (enable_shadow == IRQ_W'(1 << IRQ_CMPL) && !cmpl_pending && !ambiguous) ?
          quiet_cycles + 1 : 0;
    end
  end

  a_irq_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    off_cycles > IRQ_SETTLE && enable_shadow == '0 && !write_open |-> !o_irq)
  else note_error("o_irq high with IRQ_ENABLE zero");

  a_irq_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_cycles > IRQ_SETTLE && cmpl_pending && !write_open |-> o_irq)
  else note_error("o_irq low after a completion was posted with its interrupt enabled");

  a_irq_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    quiet_cycles > IRQ_SETTLE && !cmpl_pending && !write_open |-> !o_irq)
  else note_error("o_irq high after IRQ_STATUS was cleared with no completion since");

  // Encode completion cause, followed in the same way where the design has it. Its cause is set
  // by every response of an encode completion write, because ENC_CMPL_PROD advances on each.
  if (IRQ_W > IRQ_ENC_CMPL) begin : g_enc_irq
    logic enc_pending;
    logic enc_in_window;
    logic enc_ambiguous;
    int unsigned enc_on_cycles;
    int unsigned both_quiet_cycles;
    logic enc_posted;
    logic only_completions;

    assign enc_posted = i_m_axi_host_bvalid && o_m_axi_host_bready && i_m_axi_host_bid == HOST_ID_ENC_CMPL;
    assign only_completions = enable_shadow != '0 &&
        (enable_shadow & ~(IRQ_W'(1 << IRQ_CMPL) | IRQ_W'(1 << IRQ_ENC_CMPL))) == '0;

    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        enc_pending <= 1'b0;
        enc_in_window <= 1'b0;
        enc_ambiguous <= 1'b0;
      end else begin
        if (!write_open && ((i_s_axil_awvalid && o_s_axil_awready) || (i_s_axil_wvalid && o_s_axil_wready)))
          enc_in_window <= enc_posted;
        else if (enc_posted) enc_in_window <= 1'b1;
        if (enc_posted) enc_pending <= 1'b1;
        if (o_s_axil_bvalid && i_s_axil_bready && write_open && write_addr == REG_IRQ_STATUS &&
            write_data[IRQ_ENC_CMPL]) begin
          enc_pending <= enc_posted;
          enc_ambiguous <= enc_in_window && !enc_posted;
        end else if (enc_posted) begin
          enc_ambiguous <= 1'b0;
        end
      end
    end

    always @(posedge i_clk) begin
      if (!i_rst_n || !i_irq_check_en || write_open) begin
        enc_on_cycles <= 0;
        both_quiet_cycles <= 0;
      end else begin
        enc_on_cycles <= (enable_shadow[IRQ_ENC_CMPL] && enc_pending && !enc_ambiguous) ? enc_on_cycles + 1 : 0;
        both_quiet_cycles <= (only_completions && !cmpl_pending && !ambiguous && !enc_pending &&
                              !enc_ambiguous) ? both_quiet_cycles + 1 : 0;
      end
    end

    a_irq_enc_posted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enc_on_cycles > IRQ_SETTLE && enc_pending && !write_open |-> o_irq)
    else note_error("o_irq low after an encode completion was posted with its interrupt enabled");

    a_irq_both_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      both_quiet_cycles > IRQ_SETTLE && !cmpl_pending && !enc_pending && !write_open |-> !o_irq)
    else note_error("o_irq high after IRQ_STATUS was cleared with no completion of either direction since");
  end

  // Packet ends and completion writes, matched by tag in order
  longint unsigned port_cycle;
  logic in_packet;
  logic [TAG_W-1:0] packet_tag;
  logic [TAG_W-1:0] tlast_tag[$];
  longint unsigned tlast_cycle[$];
  bit tlast_taken[$];
  logic [AXI_ID_W-1:0] host_aw_id[$];
  longint unsigned host_aw_cycle[$];
  logic [TAG_W-1:0] host_w_tag[$];
  longint unsigned host_w_cycle[$];
  bit host_w_open;
  longint unsigned cmpl_tlast_open[$];
  logic [TAG_W-1:0] cmpl_tag_open[$];

  // One entry per completion write response, read by the testbench
  logic [TAG_W-1:0] cmpl_tag[$];
  longint unsigned cmpl_latency[$];

  // Return the oldest TLAST of the tag not yet claimed by a completion, or -1
  function automatic int claim_tlast(logic [TAG_W-1:0] tag);
    foreach (tlast_tag[i]) begin
      if (!tlast_taken[i] && tlast_tag[i] == tag) begin
        tlast_taken[i] = 1'b1;
        return i;
      end
    end
    return -1;
  endfunction

  always @(posedge i_clk) begin
    logic [TAG_W-1:0] tag;
    longint unsigned start;
    int found;
    if (!i_rst_n) begin
      port_cycle <= 0;
      in_packet <= 1'b0;
      packet_tag <= '0;
      host_w_open = 1'b0;
      tlast_tag.delete();
      tlast_cycle.delete();
      tlast_taken.delete();
      host_aw_id.delete();
      host_aw_cycle.delete();
      host_w_tag.delete();
      host_w_cycle.delete();
      cmpl_tlast_open.delete();
      cmpl_tag_open.delete();
      cmpl_tag.delete();
      cmpl_latency.delete();
    end else begin
      port_cycle <= port_cycle + 1;

      // Record the end of every packet with the tag of its first beat
      if (i_s_axis_llr_tvalid && o_s_axis_llr_tready) begin
        tag = in_packet ? packet_tag : i_s_axis_llr_tuser;
        if (!in_packet) packet_tag <= i_s_axis_llr_tuser;
        in_packet <= !i_s_axis_llr_tlast;
        if (i_s_axis_llr_tlast) begin
          tlast_tag.push_back(tag);
          tlast_cycle.push_back(port_cycle);
          tlast_taken.push_back(1'b0);
        end
      end

      // Pair write addresses and write bursts in order, because the memory may take either first
      if (o_m_axi_host_awvalid && i_m_axi_host_awready) begin
        host_aw_id.push_back(o_m_axi_host_awid);
        host_aw_cycle.push_back(port_cycle);
      end
      if (o_m_axi_host_wvalid && i_m_axi_host_wready) begin
        if (!host_w_open) begin
          host_w_tag.push_back(o_m_axi_host_wdata[TAG_W-1:0]);
          host_w_cycle.push_back(port_cycle);
        end
        host_w_open = !o_m_axi_host_wlast;
      end

      // A completion's first beat carries its tag, and neither its address nor its data may
      // come before the TLAST of that tag's packet
      while (host_aw_id.size() != 0 && host_w_tag.size() != 0) begin
        tag = host_w_tag.pop_front();
        start = host_w_cycle.pop_front();
        if (host_aw_cycle[0] < start) start = host_aw_cycle[0];
        if (host_aw_id[0] == HOST_ID_CMPL) begin
          found = claim_tlast(tag);
          if (found < 0 || tlast_cycle[found] >= start)
            note_error($sformatf(
                       "completion of tag %h written in cycle %0d before the TLAST of its packet", tag, start
                       ));
          cmpl_tag_open.push_back(tag);
          cmpl_tlast_open.push_back(found < 0 ? start : tlast_cycle[found]);
        end
        void'(host_aw_id.pop_front());
        void'(host_aw_cycle.pop_front());
      end

      // Latency from TLAST to the completion write response
      if (i_m_axi_host_bvalid && o_m_axi_host_bready && i_m_axi_host_bid == HOST_ID_CMPL &&
          cmpl_tag_open.size() != 0) begin
        cmpl_tag.push_back(cmpl_tag_open.pop_front());
        cmpl_latency.push_back(port_cycle - cmpl_tlast_open.pop_front());
      end
    end
  end

endmodule
