// Encode cover points

module ym_tb_cover_enc
  import ym_pkg::*;
  import ym_tb_enc_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_s_axil_awvalid,
  input logic o_s_axil_awready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input logic i_s_axil_wvalid,
  input logic o_s_axil_wready,
  input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input logic o_m_axi_host_awvalid,
  input logic i_m_axi_host_awready,
  input logic [AXI_ID_W-1:0] o_m_axi_host_awid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_host_awaddr,
  input logic i_m_axi_host_bvalid,
  input logic o_m_axi_host_bready,
  input logic [AXI_ID_W-1:0] i_m_axi_host_bid,
  input logic [1:0] i_m_axi_host_bresp,
  input logic o_m_axi_host_arvalid,
  input logic i_m_axi_host_arready,
  input logic [AXI_ID_W-1:0] o_m_axi_host_arid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_host_araddr,
  input logic i_m_axi_host_rvalid,
  input logic o_m_axi_host_rready,
  input logic [AXI_ID_W-1:0] i_m_axi_host_rid,
  input logic [AXI_DATA_W-1:0] i_m_axi_host_rdata,
  input logic [1:0] i_m_axi_host_rresp,
  input logic i_m_axi_host_rlast,
  input logic o_m_axi_harq_awvalid,
  input logic i_m_axi_harq_awready,
  input logic i_m_axi_harq_bvalid,
  input logic o_m_axi_harq_bready,
  input logic o_m_axi_harq_arvalid,
  input logic i_m_axi_harq_arready,
  input logic i_m_axi_harq_rvalid,
  input logic o_m_axi_harq_rready,
  input logic i_m_axi_harq_rlast,
  input logic i_s_axis_llr_tvalid,
  input logic o_s_axis_llr_tready,
  input logic i_s_axis_llr_tlast
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned RUN_KB = 1024;
  localparam int unsigned RING_LIMIT = 65536;

  // Event codes
  localparam int EB_FILLERS = 0;
  localparam int EB_REPETITION = 1;
  localparam int EB_WRAP = 2;
  localparam int EB_CUT_FILLER = 3;
  localparam int EB_CUT_WRAP = 4;
  localparam int EB_CRC16 = 5;
  localparam int EB_CRC24A = 6;
  localparam int EB_CRC24B = 7;
  localparam int EB_G_PARTIAL_BYTE = 8;
  localparam int EB_BLOCK_MID_BYTE = 9;
  localparam int EB_RUN_CROSSES_1K = 10;

  localparam int EE_ILLEGAL = 0;
  localparam int EE_ILLEGAL_TB_ADDR = 1;
  localparam int EE_ILLEGAL_SPLIT = 2;
  localparam int EE_DESC_READ = 3;
  localparam int EE_PAYLOAD_READ = 4;
  localparam int EE_OUT_WRITE = 5;
  localparam int EE_CMPL_WRITE = 6;

  localparam int ES_ENC_READ = 0;
  localparam int ES_ENC_ENCODE = 1;
  localparam int ES_ENC_WRITE = 2;
  localparam int ES_DEC_ENC_READ = 3;
  localparam int ES_DEC_ENC_ENCODE = 4;
  localparam int ES_DEC_ENC_WRITE = 5;
  localparam int ES_ENC_DEC_READ = 6;
  localparam int ES_ENC_DEC_DECODE = 7;
  localparam int ES_ENC_DEC_WRITE = 8;

  localparam int ER_DESC_WRAP = 0;
  localparam int ER_CMPL_WRAP = 1;
  localparam int ER_CMPL_FULL = 2;
  localparam int ER_DOORBELL_FETCH = 3;
  localparam int ER_PAYLOAD_4_OPEN = 4;
  localparam int ER_OUT_8_OPEN = 5;

  // Keep one bin a line in the covergroups
  // verilog_format: off
  // Covergroups
  covergroup cg_enc_code with function sample(bit graph, int set, int qm, int rv, bit lbrm);
    option.per_instance = 1;
    cp_graph: coverpoint graph {
      bins bg1 = {0};
      bins bg2 = {1};
    }
    cp_set: coverpoint set {
      bins set_0 = {0};
      bins set_1 = {1};
      bins set_2 = {2};
      bins set_3 = {3};
      bins set_4 = {4};
      bins set_5 = {5};
      bins set_6 = {6};
      bins set_7 = {7};
    }
    graph_by_set: cross cp_graph, cp_set;
    cp_qm: coverpoint qm {
      bins qm_1 = {1};
      bins qm_2 = {2};
      bins qm_4 = {4};
      bins qm_6 = {6};
      bins qm_8 = {8};
    }
    cp_rv: coverpoint rv {
      bins rv_0 = {0};
      bins rv_1 = {1};
      bins rv_2 = {2};
      bins rv_3 = {3};
    }
    cp_lbrm: coverpoint lbrm {
      bins full = {0};
      bins limited = {1};
    }
    rv_by_lbrm: cross cp_rv, cp_lbrm;
  endgroup

  covergroup cg_enc_block with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins fillers = {EB_FILLERS};
      bins repetition = {EB_REPETITION};
      bins wrap = {EB_WRAP};
      bins segment_cut_at_filler = {EB_CUT_FILLER};
      bins segment_cut_at_wrap = {EB_CUT_WRAP};
      bins crc16 = {EB_CRC16};
      bins crc24a = {EB_CRC24A};
      bins crc24b = {EB_CRC24B};
      bins g_partial_byte = {EB_G_PARTIAL_BYTE};
      bins block_mid_byte = {EB_BLOCK_MID_BYTE};
      bins run_crosses_1k = {EB_RUN_CROSSES_1K};
    }
  endgroup

  covergroup cg_enc_errors with function sample(int error_class);
    option.per_instance = 1;
    cp_class: coverpoint error_class {
      bins illegal_desc = {EE_ILLEGAL};
      bins illegal_tb_addr = {EE_ILLEGAL_TB_ADDR};
      bins illegal_split = {EE_ILLEGAL_SPLIT};
      bins desc_read_error = {EE_DESC_READ};
      bins payload_read_error = {EE_PAYLOAD_READ};
      bins output_write_error = {EE_OUT_WRITE};
      bins cmpl_write_error = {EE_CMPL_WRITE};
    }
  endgroup

  covergroup cg_enc_reset with function sample(int phase);
    option.per_instance = 1;
    cp_phase: coverpoint phase {
      bins enc_reset_in_read = {ES_ENC_READ};
      bins enc_reset_in_encode = {ES_ENC_ENCODE};
      bins enc_reset_in_write = {ES_ENC_WRITE};
      bins dec_reset_enc_read = {ES_DEC_ENC_READ};
      bins dec_reset_enc_encode = {ES_DEC_ENC_ENCODE};
      bins dec_reset_enc_write = {ES_DEC_ENC_WRITE};
      bins enc_reset_dec_read = {ES_ENC_DEC_READ};
      bins enc_reset_dec_decode = {ES_ENC_DEC_DECODE};
      bins enc_reset_dec_write = {ES_ENC_DEC_WRITE};
    }
  endgroup

  covergroup cg_enc_rings with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins desc_wrap = {ER_DESC_WRAP};
      bins cmpl_wrap = {ER_CMPL_WRAP};
      bins cmpl_full = {ER_CMPL_FULL};
      bins doorbell_in_fetch = {ER_DOORBELL_FETCH};
      bins payload_reads_4_open = {ER_PAYLOAD_4_OPEN};
      bins out_writes_8_open = {ER_OUT_8_OPEN};
    }
  endgroup
  // verilog_format: on

  cg_enc_code code = new();
  cg_enc_block block = new();
  cg_enc_errors errors = new();
  cg_enc_reset reset = new();
  cg_enc_rings rings = new();

  // Port state of both directions
  logic [63:0] desc_base;
  logic [63:0] cmpl_base;
  int unsigned cmpl_size;
  int unsigned cmpl_cons;
  int unsigned cmpl_index;
  int unsigned desc_reads;
  int unsigned cmpl_writes;
  int unsigned enc_desc_open;
  int unsigned payload_open;
  int unsigned enc_writes_open;
  int unsigned out_open;
  int unsigned enc_fetched;
  int unsigned enc_completed;
  int unsigned dec_reads_open;
  int unsigned dec_writes_open;
  int unsigned dec_fetched;
  int unsigned dec_completed;
  int unsigned harq_reads_open;
  int unsigned harq_writes_open;
  bit in_packet;
  bit reg_aw_held;
  bit reg_w_held;
  logic [AXIL_ADDR_W-1:0] reg_aw_addr;
  logic [AXIL_DATA_W-1:0] reg_w_data;

  // Sample the job and block facts of a fetched encode descriptor
  function automatic void sample_descriptor(logic [AXI_DATA_W-1:0] beat);
    ym_tb_enc_desc_t desc;
    ym_tb_enc_tb_t tb;
    ym_tb_enc_selection_t facts;
    desc = unpack_descriptor(beat);
    tb = derive(desc, Z_MAX);
    if (tb.bad_tb_addr) errors.sample(EE_ILLEGAL_TB_ADDR);
    if (tb.bad_split) errors.sample(EE_ILLEGAL_SPLIT);
    if (tb.reason != ILLEGAL_NONE) begin
      errors.sample(EE_ILLEGAL);
      return;
    end
    code.sample(desc.bg2, int'(tb.ils), int'(desc.qm), int'(desc.rv), desc.lbrm);
    if (tb.c > 1) block.sample(EB_CRC24B);
    else block.sample(tb.crc24 ? EB_CRC24A : EB_CRC16);
    if (desc.g % 8 != 0) block.sample(EB_G_PARTIAL_BYTE);
    if (tb.c > 1 && block_e(tb, 0) % 8 != 0) block.sample(EB_BLOCK_MID_BYTE);
    if (64'(desc.out_addr[9:0]) + tb.run_beats * 64 > RUN_KB) block.sample(EB_RUN_CROSSES_1K);
    for (int unsigned r = 0; r < tb.c; r++) begin
      facts = selection(tb, desc.qm, r);
      if (facts.fillers) block.sample(EB_FILLERS);
      if (facts.repetition) block.sample(EB_REPETITION);
      if (facts.wrap) block.sample(EB_WRAP);
      if (facts.cut_at_filler) block.sample(EB_CUT_FILLER);
      if (facts.cut_at_wrap) block.sample(EB_CUT_WRAP);
    end
  endfunction

  // Phases of both directions when a soft reset is requested
  function automatic void sample_reset(bit encode);
    bit enc_read;
    bit enc_write;
    bit enc_busy;
    bit dec_read;
    bit dec_write;
    bit dec_busy;
    enc_read = payload_open != 0;
    enc_write = enc_writes_open != 0;
    enc_busy = enc_fetched > enc_completed && !enc_read && !enc_write;
    dec_read = dec_reads_open != 0 || harq_reads_open != 0 || in_packet;
    dec_write = dec_writes_open != 0 || harq_writes_open != 0;
    dec_busy = dec_fetched > dec_completed && !dec_read && !dec_write;
    if (encode) begin
      if (enc_read) reset.sample(ES_ENC_READ);
      if (enc_busy) reset.sample(ES_ENC_ENCODE);
      if (enc_write) reset.sample(ES_ENC_WRITE);
      if (dec_read) reset.sample(ES_ENC_DEC_READ);
      if (dec_busy) reset.sample(ES_ENC_DEC_DECODE);
      if (dec_write) reset.sample(ES_ENC_DEC_WRITE);
    end else begin
      if (enc_read) reset.sample(ES_DEC_ENC_READ);
      if (enc_busy) reset.sample(ES_DEC_ENC_ENCODE);
      if (enc_write) reset.sample(ES_DEC_ENC_WRITE);
    end
  endfunction

  function automatic void register_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    case ({
      addr[AXIL_ADDR_W-1:2], 2'b00
    })
      REG_ENC_DESC_BASE_LO: desc_base[31:0] = {data[31:6], 6'b0};
      REG_ENC_DESC_BASE_HI: desc_base[63:32] = data;
      REG_ENC_CMPL_BASE_LO: cmpl_base[31:0] = {data[31:6], 6'b0};
      REG_ENC_CMPL_BASE_HI: cmpl_base[63:32] = data;
      REG_ENC_CMPL_SIZE: if (data != 0 && data <= RING_LIMIT) cmpl_size = data;
      REG_ENC_CMPL_CONS: if (data < cmpl_size) cmpl_cons = data;
      REG_ENC_DESC_PROD: if (enc_desc_open != 0) rings.sample(ER_DOORBELL_FETCH);
      REG_CONTROL: if (data[1]) sample_reset(0);
      REG_ENC_CONTROL: begin
        if (data[ENC_CONTROL_SOFT_RESET]) begin
          sample_reset(1);
          desc_reads = 0;
          cmpl_writes = 0;
          cmpl_index = 0;
          cmpl_cons = 0;
          enc_fetched = enc_completed;
        end
      end
      default: ;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmpl_size = 1;
      cmpl_cons = 0;
      cmpl_index = 0;
      desc_reads = 0;
      cmpl_writes = 0;
      enc_desc_open = 0;
      payload_open = 0;
      enc_writes_open = 0;
      out_open = 0;
      enc_fetched = 0;
      enc_completed = 0;
      dec_reads_open = 0;
      dec_writes_open = 0;
      dec_fetched = 0;
      dec_completed = 0;
      harq_reads_open = 0;
      harq_writes_open = 0;
      in_packet = 0;
      reg_aw_held = 0;
      reg_w_held = 0;
    end else begin

      // Register writes pair one address with one data beat
      if (i_s_axil_awvalid && o_s_axil_awready) begin
        reg_aw_addr = i_s_axil_awaddr;
        reg_aw_held = 1;
      end
      if (i_s_axil_wvalid && o_s_axil_wready) begin
        reg_w_data = i_s_axil_wdata;
        reg_w_held = 1;
      end
      if (reg_aw_held && reg_w_held) begin
        register_write(reg_aw_addr, reg_w_data);
        reg_aw_held = 0;
        reg_w_held = 0;
      end

      // Host reads of both directions
      if (o_m_axi_host_arvalid && i_m_axi_host_arready) begin
        case (o_m_axi_host_arid)
          HOST_ID_ENC_DESC: begin
            if (desc_reads != 0 && o_m_axi_host_araddr == desc_base) rings.sample(ER_DESC_WRAP);
            desc_reads++;
            enc_desc_open++;
          end
          HOST_ID_PAYLOAD: begin
            payload_open++;
            if (payload_open == ENC_PAYLOAD_BURSTS) rings.sample(ER_PAYLOAD_4_OPEN);
          end
          default: dec_reads_open++;
        endcase
      end
      if (i_m_axi_host_rvalid && o_m_axi_host_rready) begin
        case (i_m_axi_host_rid)
          HOST_ID_ENC_DESC: begin
            if (i_m_axi_host_rresp == AXI_RESP_OKAY) begin
              sample_descriptor(i_m_axi_host_rdata);
              enc_fetched++;
            end else begin
              errors.sample(EE_DESC_READ);
            end
            if (i_m_axi_host_rlast && enc_desc_open != 0) enc_desc_open--;
          end
          HOST_ID_PAYLOAD: begin
            if (i_m_axi_host_rresp != AXI_RESP_OKAY) errors.sample(EE_PAYLOAD_READ);
            if (i_m_axi_host_rlast && payload_open != 0) payload_open--;
          end
          default: begin
            if (i_m_axi_host_rresp == AXI_RESP_OKAY) dec_fetched++;
            if (i_m_axi_host_rlast && dec_reads_open != 0) dec_reads_open--;
          end
        endcase
      end

      // Host writes of both directions
      if (o_m_axi_host_awvalid && i_m_axi_host_awready) begin
        if (o_m_axi_host_awid == HOST_ID_ENC_CMPL) begin
          if (cmpl_writes != 0 && o_m_axi_host_awaddr == cmpl_base) rings.sample(ER_CMPL_WRAP);
          cmpl_writes++;
          cmpl_index = (cmpl_index + 1) % cmpl_size;
          if ((cmpl_index + 1) % cmpl_size == cmpl_cons) rings.sample(ER_CMPL_FULL);
          enc_completed++;
        end
        if (o_m_axi_host_awid == HOST_ID_ENC_OUT) begin
          out_open++;
          if (out_open == 8) rings.sample(ER_OUT_8_OPEN);
        end
        if (o_m_axi_host_awid inside {HOST_ID_ENC_OUT, HOST_ID_ENC_CMPL}) enc_writes_open++;
        else dec_writes_open++;
        if (o_m_axi_host_awid == HOST_ID_CMPL) dec_completed++;
      end
      if (i_m_axi_host_bvalid && o_m_axi_host_bready) begin
        if (i_m_axi_host_bid inside {HOST_ID_ENC_OUT, HOST_ID_ENC_CMPL}) begin
          if (enc_writes_open != 0) enc_writes_open--;
          if (i_m_axi_host_bresp != AXI_RESP_OKAY)
            errors.sample(i_m_axi_host_bid == HOST_ID_ENC_CMPL ? EE_CMPL_WRITE : EE_OUT_WRITE);
        end else if (dec_writes_open != 0) begin
          dec_writes_open--;
        end
        if (i_m_axi_host_bid == HOST_ID_ENC_OUT && out_open != 0) out_open--;
      end

      // HARQ bursts and packets, for the phase of the decode direction
      if (o_m_axi_harq_arvalid && i_m_axi_harq_arready) harq_reads_open++;
      if (i_m_axi_harq_rvalid && o_m_axi_harq_rready && i_m_axi_harq_rlast && harq_reads_open != 0)
        harq_reads_open--;
      if (o_m_axi_harq_awvalid && i_m_axi_harq_awready) harq_writes_open++;
      if (i_m_axi_harq_bvalid && o_m_axi_harq_bready && harq_writes_open != 0) harq_writes_open--;
      if (i_s_axis_llr_tvalid && o_s_axis_llr_tready) in_packet = !i_s_axis_llr_tlast;
    end
  end

endmodule
