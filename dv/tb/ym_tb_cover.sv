// Top-level cover points

module ym_tb_cover
  import ym_pkg::*;
#(
  parameter int unsigned DEC_CORES = 2
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_s_axil_awvalid,
  input logic o_s_axil_awready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input logic i_s_axil_wvalid,
  input logic o_s_axil_wready,
  input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input logic o_s_axil_bvalid,
  input logic i_s_axil_bready,
  input logic i_s_axil_arvalid,
  input logic o_s_axil_arready,
  input logic o_s_axil_rvalid,
  input logic i_s_axil_rready,
  input logic o_m_axi_host_awvalid,
  input logic i_m_axi_host_awready,
  input logic [AXI_ID_W-1:0] o_m_axi_host_awid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_host_awaddr,
  input logic o_m_axi_host_wvalid,
  input logic i_m_axi_host_wready,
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
  input logic [AXI_ADDR_W-1:0] o_m_axi_harq_awaddr,
  input logic [AXI_LEN_W-1:0] o_m_axi_harq_awlen,
  input logic o_m_axi_harq_wvalid,
  input logic i_m_axi_harq_wready,
  input logic i_m_axi_harq_bvalid,
  input logic o_m_axi_harq_bready,
  input logic [1:0] i_m_axi_harq_bresp,
  input logic o_m_axi_harq_arvalid,
  input logic i_m_axi_harq_arready,
  input logic [AXI_ADDR_W-1:0] o_m_axi_harq_araddr,
  input logic [AXI_LEN_W-1:0] o_m_axi_harq_arlen,
  input logic i_m_axi_harq_rvalid,
  input logic o_m_axi_harq_rready,
  input logic [1:0] i_m_axi_harq_rresp,
  input logic i_m_axi_harq_rlast,
  input logic i_s_axis_llr_tvalid,
  input logic o_s_axis_llr_tready,
  input logic [TAG_W-1:0] i_s_axis_llr_tuser,
  input logic i_s_axis_llr_tlast
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned BG2_EXT_ROWS = BG2_ROWS - CORE_ROWS;
  localparam int unsigned MANY_CYCLES = 4;
  localparam int unsigned INTAKE_WINDOW = 32;
  localparam int BG2_KEY = 512;

  // Event codes of the event covergroups
  localparam int RR_K0_IN_FILLER = 0;
  localparam int RR_WRAP = 1;

  localparam int END_FIRST = 0;
  localparam int END_MIDDLE = 1;
  localparam int END_NEVER = 2;

  localparam int ACT_NONE = 0;
  localparam int ACT_SOME = 1;
  localparam int ACT_ALL = 2;

  localparam int HZ_RAW_STALL = 0;
  localparam int HZ_BYPASS = 1;
  localparam int HZ_BOTH_LANES = 2;
  localparam int HZ_PAIR = 3;

  localparam int CB_BOTH_SIDES = 0;
  localparam int CB_LOADER_WAIT = 1;
  localparam int CB_EARLY_START = 2;
  localparam int CB_OFFER_LOADING = 3;
  localparam int CB_RELEASE_LOADING = 4;

  localparam int FL_NOT_VALID = 0;
  localparam int FL_NDI = 1;
  localparam int FL_FLUSH_BIT = 2;
  localparam int FL_A = 3;
  localparam int FL_GRAPH = 4;
  localparam int FL_COMPAND = 5;
  localparam int FL_C = 6;
  localparam int FL_ZC = 7;
  localparam int FL_RESERVED = 8;
  localparam int FL_READ_ERR = 9;

  localparam int HB_READS_8 = 0;
  localparam int HB_WRITES_8 = 1;
  localparam int HB_READ_1 = 2;
  localparam int HB_READ_16 = 3;
  localparam int HB_WRITE_1 = 4;
  localparam int HB_WRITE_16 = 5;
  localparam int HB_READ_4K = 6;
  localparam int HB_WRITE_4K = 7;
  localparam int HB_BUSY_WAIT = 8;

  localparam int RG_DESC_WRAP = 0;
  localparam int RG_CMPL_WRAP = 1;
  localparam int RG_CMPL_FULL = 2;
  localparam int RG_DOORBELL_FETCH = 3;

  localparam int SR_FETCH = 0;
  localparam int SR_INTAKE = 1;
  localparam int SR_HARQ_READ = 2;
  localparam int SR_WRITE_BACK = 3;
  localparam int SR_OUTPUT = 4;
  localparam int SR_COMPLETION = 5;
  localparam int SR_MID_PACKET = 6;

  localparam int ER_DESC = 0;
  localparam int ER_TAG = 1;
  localparam int ER_SHORT = 2;
  localparam int ER_LONG = 3;
  localparam int ER_DESC_READ = 4;
  localparam int ER_HARQ_READ = 5;
  localparam int ER_HARQ_WRITE = 6;
  localparam int ER_OUT_WRITE = 7;
  localparam int ER_CMPL_WRITE = 8;
  localparam int ER_BLOCK_CRC = 9;

  localparam int RE_W1C_SET = 0;
  localparam int RE_COUNTER_STEP = 1;
  localparam int RE_READ_WRITE = 2;

  localparam int CH_HOST_AW = 0;
  localparam int CH_HOST_W = 1;
  localparam int CH_HOST_B = 2;
  localparam int CH_HOST_AR = 3;
  localparam int CH_HOST_R = 4;
  localparam int CH_HARQ_AW = 5;
  localparam int CH_HARQ_W = 6;
  localparam int CH_HARQ_B = 7;
  localparam int CH_HARQ_AR = 8;
  localparam int CH_HARQ_R = 9;
  localparam int CH_REG_AW = 10;
  localparam int CH_REG_W = 11;
  localparam int CH_REG_B = 12;
  localparam int CH_REG_AR = 13;
  localparam int CH_REG_R = 14;
  localparam int CH_LLR = 15;
  localparam int NUM_CHANNELS = 16;

  // Keep one bin a line in the covergroups
  // verilog_format: off
  // Covergroups
  covergroup cg_lifting with function sample(int zc, bit graph);
    option.per_instance = 1;
    cp_zc: coverpoint zc {
      bins zc_2 = {2};
      bins zc_3 = {3};
      bins zc_4 = {4};
      bins zc_5 = {5};
      bins zc_6 = {6};
      bins zc_7 = {7};
      bins zc_8 = {8};
      bins zc_9 = {9};
      bins zc_10 = {10};
      bins zc_11 = {11};
      bins zc_12 = {12};
      bins zc_13 = {13};
      bins zc_14 = {14};
      bins zc_15 = {15};
      bins zc_16 = {16};
      bins zc_18 = {18};
      bins zc_20 = {20};
      bins zc_22 = {22};
      bins zc_24 = {24};
      bins zc_26 = {26};
      bins zc_28 = {28};
      bins zc_30 = {30};
      bins zc_32 = {32};
      bins zc_36 = {36};
      bins zc_40 = {40};
      bins zc_44 = {44};
      bins zc_48 = {48};
      bins zc_52 = {52};
      bins zc_56 = {56};
      bins zc_60 = {60};
      bins zc_64 = {64};
      bins zc_72 = {72};
      bins zc_80 = {80};
      bins zc_88 = {88};
      bins zc_96 = {96};
      bins zc_104 = {104};
      bins zc_112 = {112};
      bins zc_120 = {120};
      bins zc_128 = {128};
      bins zc_144 = {144};
      bins zc_160 = {160};
      bins zc_176 = {176};
      bins zc_192 = {192};
      bins zc_208 = {208};
      bins zc_224 = {224};
      bins zc_240 = {240};
      bins zc_256 = {256};
      bins zc_288 = {288};
      bins zc_320 = {320};
      bins zc_352 = {352};
      bins zc_384 = {384};
    }
    cp_graph: coverpoint graph {
      bins bg1 = {0};
      bins bg2 = {1};
    }
    // No legal descriptor selects Zc 2, 3, 5, 9 or 13 in BG2
    zc_by_graph: coverpoint int'(graph) * BG2_KEY + zc {
      bins zc_2_x_bg1 = {2};
      bins zc_3_x_bg1 = {3};
      bins zc_4_x_bg1 = {4};
      bins zc_5_x_bg1 = {5};
      bins zc_6_x_bg1 = {6};
      bins zc_7_x_bg1 = {7};
      bins zc_8_x_bg1 = {8};
      bins zc_9_x_bg1 = {9};
      bins zc_10_x_bg1 = {10};
      bins zc_11_x_bg1 = {11};
      bins zc_12_x_bg1 = {12};
      bins zc_13_x_bg1 = {13};
      bins zc_14_x_bg1 = {14};
      bins zc_15_x_bg1 = {15};
      bins zc_16_x_bg1 = {16};
      bins zc_18_x_bg1 = {18};
      bins zc_20_x_bg1 = {20};
      bins zc_22_x_bg1 = {22};
      bins zc_24_x_bg1 = {24};
      bins zc_26_x_bg1 = {26};
      bins zc_28_x_bg1 = {28};
      bins zc_30_x_bg1 = {30};
      bins zc_32_x_bg1 = {32};
      bins zc_36_x_bg1 = {36};
      bins zc_40_x_bg1 = {40};
      bins zc_44_x_bg1 = {44};
      bins zc_48_x_bg1 = {48};
      bins zc_52_x_bg1 = {52};
      bins zc_56_x_bg1 = {56};
      bins zc_60_x_bg1 = {60};
      bins zc_64_x_bg1 = {64};
      bins zc_72_x_bg1 = {72};
      bins zc_80_x_bg1 = {80};
      bins zc_88_x_bg1 = {88};
      bins zc_96_x_bg1 = {96};
      bins zc_104_x_bg1 = {104};
      bins zc_112_x_bg1 = {112};
      bins zc_120_x_bg1 = {120};
      bins zc_128_x_bg1 = {128};
      bins zc_144_x_bg1 = {144};
      bins zc_160_x_bg1 = {160};
      bins zc_176_x_bg1 = {176};
      bins zc_192_x_bg1 = {192};
      bins zc_208_x_bg1 = {208};
      bins zc_224_x_bg1 = {224};
      bins zc_240_x_bg1 = {240};
      bins zc_256_x_bg1 = {256};
      bins zc_288_x_bg1 = {288};
      bins zc_320_x_bg1 = {320};
      bins zc_352_x_bg1 = {352};
      bins zc_384_x_bg1 = {384};
      ignore_bins zc_2_x_bg2 = {BG2_KEY + 2};
      ignore_bins zc_3_x_bg2 = {BG2_KEY + 3};
      bins zc_4_x_bg2 = {BG2_KEY + 4};
      ignore_bins zc_5_x_bg2 = {BG2_KEY + 5};
      bins zc_6_x_bg2 = {BG2_KEY + 6};
      bins zc_7_x_bg2 = {BG2_KEY + 7};
      bins zc_8_x_bg2 = {BG2_KEY + 8};
      ignore_bins zc_9_x_bg2 = {BG2_KEY + 9};
      bins zc_10_x_bg2 = {BG2_KEY + 10};
      bins zc_11_x_bg2 = {BG2_KEY + 11};
      bins zc_12_x_bg2 = {BG2_KEY + 12};
      ignore_bins zc_13_x_bg2 = {BG2_KEY + 13};
      bins zc_14_x_bg2 = {BG2_KEY + 14};
      bins zc_15_x_bg2 = {BG2_KEY + 15};
      bins zc_16_x_bg2 = {BG2_KEY + 16};
      bins zc_18_x_bg2 = {BG2_KEY + 18};
      bins zc_20_x_bg2 = {BG2_KEY + 20};
      bins zc_22_x_bg2 = {BG2_KEY + 22};
      bins zc_24_x_bg2 = {BG2_KEY + 24};
      bins zc_26_x_bg2 = {BG2_KEY + 26};
      bins zc_28_x_bg2 = {BG2_KEY + 28};
      bins zc_30_x_bg2 = {BG2_KEY + 30};
      bins zc_32_x_bg2 = {BG2_KEY + 32};
      bins zc_36_x_bg2 = {BG2_KEY + 36};
      bins zc_40_x_bg2 = {BG2_KEY + 40};
      bins zc_44_x_bg2 = {BG2_KEY + 44};
      bins zc_48_x_bg2 = {BG2_KEY + 48};
      bins zc_52_x_bg2 = {BG2_KEY + 52};
      bins zc_56_x_bg2 = {BG2_KEY + 56};
      bins zc_60_x_bg2 = {BG2_KEY + 60};
      bins zc_64_x_bg2 = {BG2_KEY + 64};
      bins zc_72_x_bg2 = {BG2_KEY + 72};
      bins zc_80_x_bg2 = {BG2_KEY + 80};
      bins zc_88_x_bg2 = {BG2_KEY + 88};
      bins zc_96_x_bg2 = {BG2_KEY + 96};
      bins zc_104_x_bg2 = {BG2_KEY + 104};
      bins zc_112_x_bg2 = {BG2_KEY + 112};
      bins zc_120_x_bg2 = {BG2_KEY + 120};
      bins zc_128_x_bg2 = {BG2_KEY + 128};
      bins zc_144_x_bg2 = {BG2_KEY + 144};
      bins zc_160_x_bg2 = {BG2_KEY + 160};
      bins zc_176_x_bg2 = {BG2_KEY + 176};
      bins zc_192_x_bg2 = {BG2_KEY + 192};
      bins zc_208_x_bg2 = {BG2_KEY + 208};
      bins zc_224_x_bg2 = {BG2_KEY + 224};
      bins zc_240_x_bg2 = {BG2_KEY + 240};
      bins zc_256_x_bg2 = {BG2_KEY + 256};
      bins zc_288_x_bg2 = {BG2_KEY + 288};
      bins zc_320_x_bg2 = {BG2_KEY + 320};
      bins zc_352_x_bg2 = {BG2_KEY + 352};
      bins zc_384_x_bg2 = {BG2_KEY + 384};
    }
  endgroup

  covergroup cg_modulation with function sample(int qm, int nl);
    option.per_instance = 1;
    cp_qm: coverpoint qm {
      bins qm_1 = {1};
      bins qm_2 = {2};
      bins qm_4 = {4};
      bins qm_6 = {6};
      bins qm_8 = {8};
    }
    cp_nl: coverpoint nl {
      bins nl_1 = {1};
      bins nl_2 = {2};
      bins nl_3 = {3};
      bins nl_4 = {4};
    }
    qm_by_nl: cross cp_qm, cp_nl;
  endgroup

  covergroup cg_redundancy with function sample(int rv, bit lbrm);
    option.per_instance = 1;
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

  covergroup cg_rate_recovery with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins k0_in_filler = {RR_K0_IN_FILLER};
      bins e_wraps_ncb = {RR_WRAP};
    }
  endgroup

  covergroup cg_pre_iteration with function sample(int pre_iter, bit kernel_final,
                                                   bit pre_pass);
    option.per_instance = 1;
    cp_pre_iter: coverpoint pre_iter {
      bins pre_0 = {0};
      bins pre_1 = {1};
      bins pre_2 = {2};
    }
    cp_kernel_final: coverpoint kernel_final {
      bins not_final = {0};
      bins kernel_final = {1};
    }
    cp_pre_pass: coverpoint pre_pass {
      bins pass = {1};
    }
    pre_by_final: cross cp_pre_iter, cp_kernel_final;
  endgroup

  covergroup cg_termination with function sample(int outcome);
    option.per_instance = 1;
    cp_outcome: coverpoint outcome {
      bins first = {END_FIRST};
      bins middle = {END_MIDDLE};
      bins never = {END_NEVER};
    }
  endgroup

  covergroup cg_active_rows with function sample(int active, bit graph);
    option.per_instance = 1;
    cp_active: coverpoint active {
      bins none = {ACT_NONE};
      bins some = {ACT_SOME};
      bins all = {ACT_ALL};
    }
    cp_graph: coverpoint graph {
      bins bg1 = {0};
      bins bg2 = {1};
    }
    active_by_graph: cross cp_active, cp_graph;
  endgroup

  covergroup cg_decoder with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins raw_stall = {HZ_RAW_STALL};
      bins bypass = {HZ_BYPASS};
      bins both_write_lanes = {HZ_BOTH_LANES};
      bins dual_pair = {HZ_PAIR};
    }
  endgroup

  covergroup cg_channel_buffer with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins both_sides = {CB_BOTH_SIDES};
      bins loader_waits = {CB_LOADER_WAIT};
      bins early_start = {CB_EARLY_START};
      bins offered_loading = {CB_OFFER_LOADING};
      bins released_loading = {CB_RELEASE_LOADING};
    }
  endgroup

  covergroup cg_harq_flush with function sample(int reason);
    option.per_instance = 1;
    cp_reason: coverpoint reason {
      bins not_valid = {FL_NOT_VALID};
      bins ndi_change = {FL_NDI};
      bins harq_flush = {FL_FLUSH_BIT};
      bins a_differs = {FL_A};
      bins graph_differs = {FL_GRAPH};
      bins compand_differs = {FL_COMPAND};
      bins c_differs = {FL_C};
      bins zc_differs = {FL_ZC};
      bins reserved_bits = {FL_RESERVED};
      bins header_read_error = {FL_READ_ERR};
    }
  endgroup

  covergroup cg_harq_bursts with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins reads_8_open = {HB_READS_8};
      bins writes_8_open = {HB_WRITES_8};
      bins read_1_beat = {HB_READ_1};
      bins read_16_beats = {HB_READ_16};
      bins write_1_beat = {HB_WRITE_1};
      bins write_16_beats = {HB_WRITE_16};
      bins read_4k_split = {HB_READ_4K};
      bins write_4k_split = {HB_WRITE_4K};
      bins busy_wait = {HB_BUSY_WAIT};
    }
  endgroup

  covergroup cg_rings with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins desc_wrap = {RG_DESC_WRAP};
      bins cmpl_wrap = {RG_CMPL_WRAP};
      bins cmpl_full = {RG_CMPL_FULL};
      bins doorbell_in_fetch = {RG_DOORBELL_FETCH};
    }
  endgroup

  covergroup cg_soft_reset with function sample(int phase);
    option.per_instance = 1;
    cp_phase: coverpoint phase {
      bins fetch = {SR_FETCH};
      bins intake = {SR_INTAKE};
      bins harq_read = {SR_HARQ_READ};
      bins write_back = {SR_WRITE_BACK};
      bins output_write = {SR_OUTPUT};
      bins completion = {SR_COMPLETION};
      bins mid_packet = {SR_MID_PACKET};
    }
  endgroup

  covergroup cg_errors with function sample(int error_class);
    option.per_instance = 1;
    cp_class: coverpoint error_class {
      bins illegal_desc = {ER_DESC};
      bins tag_mismatch = {ER_TAG};
      bins short_packet = {ER_SHORT};
      bins long_packet = {ER_LONG};
      bins desc_read_error = {ER_DESC_READ};
      bins harq_read_error = {ER_HARQ_READ};
      bins harq_write_error = {ER_HARQ_WRITE};
      bins output_write_error = {ER_OUT_WRITE};
      bins cmpl_write_error = {ER_CMPL_WRITE};
      bins block_crc_fail = {ER_BLOCK_CRC};
    }
  endgroup

  covergroup cg_registers with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins w1c_meets_set = {RE_W1C_SET};
      bins counter_write_meets_step = {RE_COUNTER_STEP};
      bins read_meets_write = {RE_READ_WRITE};
    }
  endgroup

  covergroup cg_backpressure with function sample(int channel, int cycles);
    option.per_instance = 1;
    cp_channel: coverpoint channel {
      bins host_aw = {CH_HOST_AW};
      bins host_w = {CH_HOST_W};
      bins host_ar = {CH_HOST_AR};
      bins harq_aw = {CH_HARQ_AW};
      bins harq_w = {CH_HARQ_W};
      bins harq_ar = {CH_HARQ_AR};
      // Never lowered by the masters while a response is offered
      ignore_bins host_b = {CH_HOST_B};
      ignore_bins host_r = {CH_HOST_R};
      ignore_bins harq_b = {CH_HARQ_B};
      ignore_bins harq_r = {CH_HARQ_R};
      bins reg_aw = {CH_REG_AW};
      bins reg_w = {CH_REG_W};
      bins reg_b = {CH_REG_B};
      bins reg_ar = {CH_REG_AR};
      bins reg_r = {CH_REG_R};
      bins llr = {CH_LLR};
    }
    cp_cycles: coverpoint cycles {
      bins one = {1};
      bins many = {[MANY_CYCLES:$]};
    }
    channel_by_cycles: cross cp_channel, cp_cycles;
  endgroup
  // verilog_format: on

  cg_lifting lifting = new();
  cg_modulation modulation = new();
  cg_redundancy redundancy = new();
  cg_rate_recovery rate_recovery = new();
  cg_pre_iteration pre_iteration = new();
  cg_termination termination = new();
  cg_active_rows active_rows = new();
  cg_decoder decoder = new();
  cg_channel_buffer channel_buffer = new();
  cg_harq_flush harq_flush = new();
  cg_harq_bursts harq_bursts = new();
  cg_rings rings = new();
  cg_soft_reset soft_reset = new();
  cg_errors errors = new();
  cg_registers registers = new();
  cg_backpressure backpressure = new();

  // Internal signals. These are the only references into the design; the rest is sampled at
  // the ports of ym_top.

  localparam int unsigned SIDES = DEC_CORES + 1;

  // Blocks handed from the channel buffer to each core, each core's result and its APP
  // issue stage (hazard stall, write-stage bypass, write lanes, second slot)
  logic [DEC_CORES-1:0] core_take;
  ym_dec_blk_t core_blk [DEC_CORES];
  logic [DEC_CORES-1:0] core_res_take;
  ym_cb_result_t core_res [DEC_CORES];
  logic [DEC_CORES-1:0] core_raw_stall;
  logic [DEC_CORES-1:0] core_bypass;
  logic [DEC_CORES-1:0] core_both_lanes;
  logic [DEC_CORES-1:0] core_pair;
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    assign core_take[c] = ym_tb.u_dut.dec_blk_valid[c] && ym_tb.u_dut.dec_blk_ready[c];
    assign core_blk[c] = ym_tb.u_dut.dec_blk[c];
    assign core_res_take[c] = ym_tb.u_dut.dec_res_valid[c] && ym_tb.u_dut.dec_res_ready[c];
    assign core_res[c] = ym_tb.u_dut.dec_res[c];
    assign core_raw_stall[c] = ym_tb.u_dut.g_core[c].u_dec.u_app.i_iss_valid &&
        (ym_tb.u_dut.g_core[c].u_dec.u_app.iss_hazard || ym_tb.u_dut.g_core[c].u_dec.u_app.iss2_hazard);
    assign core_bypass[c] = ym_tb.u_dut.g_core[c].u_dec.u_app.iss_fire &&
        !ym_tb.u_dut.g_core[c].u_dec.u_app.i_iss_ext && (|ym_tb.u_dut.g_core[c].u_dec.u_app.iss_bypass);
    assign core_both_lanes[c] = &ym_tb.u_dut.g_core[c].u_dec.u_app.wr_valid;
    assign core_pair[c] = ym_tb.u_dut.g_core[c].u_dec.u_app.iss2_fire;
  end

  // Dispatch and output take one block at a time, so the lowest core that moves names it
  logic dec_take;
  ym_dec_blk_t dec_blk;
  logic res_take;
  ym_cb_result_t dec_res;
  always_comb begin
    dec_take = |core_take;
    dec_blk = core_blk[0];
    res_take = |core_res_take;
    dec_res = core_res[0];
    for (int c = DEC_CORES - 1; c >= 0; c--) begin
      if (core_take[c]) dec_blk = core_blk[c];
      if (core_res_take[c]) dec_res = core_res[c];
    end
  end

  wire app_raw_stall = |core_raw_stall;
  wire app_bypass = |core_bypass;
  wire app_both_lanes = |core_both_lanes;
  wire app_pair = |core_pair;

  // Channel-buffer side states, the loader and the side at the head of the load order. The
  // states are matched by name, because Verilator stops with an internal error on a hierarchical
  // reference to an enumeration constant of the one-core channel buffer.
  logic [SIDES-1:0] chbuf_free;
  logic [SIDES-1:0] chbuf_kernel;
  logic [SIDES-1:0] chbuf_dec_load;
  logic [SIDES-1:0] chbuf_done_load;
  for (genvar s = 0; s < SIDES; s++) begin : g_side
    assign chbuf_free[s] = ym_tb.u_dut.u_chbuf.side_state_r[s].name() == "SIDE_FREE";
    assign chbuf_kernel[s] = ym_tb.u_dut.u_chbuf.side_state_r[s].name() == "SIDE_KERNEL";
    assign chbuf_dec_load[s] = ym_tb.u_dut.u_chbuf.side_state_r[s].name() == "SIDE_DEC_LOAD";
    assign chbuf_done_load[s] = ym_tb.u_dut.u_chbuf.side_state_r[s].name() == "SIDE_DONE_LOAD";
  end
  wire chbuf_blk_wait = ym_tb.u_dut.u_chbuf.i_ch_blk_valid && !ym_tb.u_dut.u_chbuf.o_ch_blk_ready;
  wire chbuf_offer_kernel = |ym_tb.u_dut.u_chbuf.o_dec_blk_valid &&
                            chbuf_kernel[ym_tb.u_dut.u_chbuf.head_side];

  // Flush decision of the HARQ unit at the last header beat
  wire harq_decide = ym_tb.u_dut.u_harq.u_hdr_rd.hdr_beat &&
                     ym_tb.u_dut.u_harq.u_hdr_rd.hdr_last_beat;
  wire harq_slot = ym_tb.u_dut.u_harq.u_hdr_rd.i_r_slot;
  wire harq_read_slot = ym_tb.u_dut.u_harq.u_hdr_rd.h;
  wire harq_busy_wait = ym_tb.u_dut.u_harq.u_hdr_rd.busy &&
                        ym_tb.u_dut.u_harq.valid_r[harq_read_slot] &&
                        ym_tb.u_dut.u_harq.harq_en_r[harq_read_slot] &&
                        !ym_tb.u_dut.u_harq.u_hdr_rd.hdr_done_r[harq_read_slot];

  // Stored header of the decided slot, and the job fields it must match
  wire harq_hdr_err = ym_tb.u_dut.u_harq.u_hdr_rd.hdr_err_r[harq_slot] ||
                      ym_tb.u_dut.u_harq.u_hdr_rd.hdr_beat_err;
  wire [1:0] harq_hdr_state = ym_tb.u_dut.u_harq.u_hdr_rd.hdr_state_r[harq_slot];
  wire [7:0] harq_hdr_flags = ym_tb.u_dut.u_harq.u_hdr_rd.hdr_flags_r[harq_slot];
  wire [CB_IDX_W-1:0] harq_hdr_c = ym_tb.u_dut.u_harq.u_hdr_rd.hdr_c_r[harq_slot];
  wire [15:0] harq_hdr_zc = ym_tb.u_dut.u_harq.u_hdr_rd.hdr_zc_r[harq_slot];
  wire [TBS_W-1:0] harq_hdr_a = ym_tb.u_dut.u_harq.u_hdr_rd.hdr_a_r[harq_slot];
  wire harq_job_ndi = ym_tb.u_dut.u_harq.ndi_r[harq_slot];
  wire harq_job_bg2 = ym_tb.u_dut.u_harq.bg2_r[harq_slot];
  wire harq_job_compand = ym_tb.u_dut.u_harq.compand_r[harq_slot];
  wire harq_job_flush = ym_tb.u_dut.u_harq.flush_req_r[harq_slot];
  wire [CB_IDX_W-1:0] harq_job_c = ym_tb.u_dut.u_harq.num_cb_r[harq_slot];
  wire [ZC_W-1:0] harq_job_zc = ym_tb.u_dut.u_harq.zc_r[harq_slot];
  wire [TBS_W-1:0] harq_job_a = ym_tb.u_dut.u_harq.tbs_r[harq_slot];

  // Completion ring full with a completion waiting
  wire cmpl_full = ym_tb.u_dut.u_front.u_cmpl.up_r && ym_tb.u_dut.u_front.u_cmpl.head_ready &&
                   (ym_tb.u_dut.u_front.u_cmpl.iidx_next == ym_tb.u_dut.u_front.u_cmpl.i_cmpl_cons);

  // Register file: a W1C write in the cycle of a set, a counter write in the cycle of a step
  wire reg_write = ym_tb.u_dut.u_front.u_regs.do_write;
  wire [AXIL_ADDR_W-1:0] reg_waddr = ym_tb.u_dut.u_front.u_regs.waddr;
  wire [IRQ_W-1:0] reg_irq_set = ym_tb.u_dut.u_front.u_regs.irq_set;
  wire [IRQ_W-1:0] reg_irq_clear = ym_tb.u_dut.u_front.u_regs.irq_clear;
  wire [1:0] reg_count_step [8];
  for (genvar c = 0; c < 8; c++) begin : g_step
    assign reg_count_step[c] = ym_tb.u_dut.u_front.u_regs.count_step[c];
  end

  // Illegal descriptor and dropped packet, as counted by the register file
  wire desc_err_event = ym_tb.u_dut.u_front.u_regs.i_desc_err_event;
  wire tag_drop_event = ym_tb.u_dut.u_front.u_regs.i_tag_drop;

  // Per-block facts kept from the hand-off to the result
  bit block_final [bit [TAG_W+CB_IDX_W-1:0]];

  function automatic int ext_rows_of(bit bg2);
    return bg2 ? int'(BG2_EXT_ROWS) : int'(EXT_ROWS);
  endfunction

  // Sample a block at the decoder hand-off
  always @(posedge i_clk) begin
    if (i_rst_n && dec_take) begin
      int zc;
      int kprime;
      int k0;
      int ncb;
      int e;
      int filler_start;
      int filler_end;
      int fillers_after;
      int active;
      zc = int'(dec_blk.ctx.zc);
      kprime = int'(dec_blk.ctx.kprime);
      k0 = int'(dec_blk.ctx.k0);
      ncb = int'(dec_blk.ctx.ncb);
      e = int'(dec_blk.ctx.e);
      lifting.sample(zc, dec_blk.ctx.bg2);

      // Rate recovery: the filler range of the circular buffer, and a wrap past Ncb
      filler_start = kprime - 2 * zc;
      filler_end = (dec_blk.ctx.bg2 ? int'(BG2_INFO_COLS) : int'(BG1_INFO_COLS)) * zc - 2 * zc;
      if (k0 >= filler_start && k0 < filler_end) rate_recovery.sample(RR_K0_IN_FILLER);
      fillers_after = k0 < filler_end ? filler_end - (k0 > filler_start ? k0 : filler_start) : 0;
      if (e > ncb - k0 - fillers_after) rate_recovery.sample(RR_WRAP);

      // Active extension rows
      active = $countones(dec_blk.active_ext);
      if (active == 0) active_rows.sample(ACT_NONE, dec_blk.ctx.bg2);
      else if (active >= ext_rows_of(dec_blk.ctx.bg2)) active_rows.sample(ACT_ALL, dec_blk.ctx.bg2);
      else active_rows.sample(ACT_SOME, dec_blk.ctx.bg2);

      block_final[{dec_blk.ctx.tag, dec_blk.ctx.cb_idx}] = dec_blk.kernel_final;
    end
  end

  // Sample a block at its result
  always @(posedge i_clk) begin
    if (i_rst_n && res_take) begin
      bit kernel_final;
      int iters;
      int pre_run;
      int limit;
      kernel_final = 0;
      if (block_final.exists({dec_res.ctx.tag, dec_res.ctx.cb_idx}))
        kernel_final = block_final[{dec_res.ctx.tag, dec_res.ctx.cb_idx}];
      iters = int'(dec_res.iters);
      pre_run = kernel_final ? int'(dec_res.ctx.pre_iter) : 0;
      limit = pre_run + int'(dec_res.ctx.max_iter);
      pre_iteration.sample(int'(dec_res.ctx.pre_iter), kernel_final,
                           dec_res.crc_ok && dec_res.ctx.early_term && iters >= 1 && iters <= pre_run);

      // Termination outcome
      if (!dec_res.crc_ok) begin
        termination.sample(END_NEVER);
        errors.sample(ER_BLOCK_CRC);
      end else if (dec_res.ctx.early_term && iters == 1) begin
        termination.sample(END_FIRST);
      end else if (dec_res.ctx.early_term && iters > 1 && iters < limit) begin
        termination.sample(END_MIDDLE);
      end
    end
  end

  // Side states one cycle back
  logic [SIDES-1:0] chbuf_dec_load_r;
  logic [SIDES-1:0] chbuf_done_load_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      chbuf_dec_load_r <= '0;
      chbuf_done_load_r <= '0;
    end else begin
      chbuf_dec_load_r <= chbuf_dec_load;
      chbuf_done_load_r <= chbuf_done_load;
    end
  end

  // Sample decoder hazards and channel-buffer states every cycle
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (app_raw_stall) decoder.sample(HZ_RAW_STALL);
      if (app_bypass) decoder.sample(HZ_BYPASS);
      if (app_both_lanes) decoder.sample(HZ_BOTH_LANES);
      if (app_pair) decoder.sample(HZ_PAIR);

      // Count the entry into SIDE_DEC_LOAD and SIDE_DONE_LOAD once, not every cycle spent there
      if (chbuf_free == '0) channel_buffer.sample(CB_BOTH_SIDES);
      if (chbuf_blk_wait) channel_buffer.sample(CB_LOADER_WAIT);
      if (chbuf_offer_kernel) channel_buffer.sample(CB_OFFER_LOADING);
      if (|(chbuf_dec_load & ~chbuf_dec_load_r)) channel_buffer.sample(CB_EARLY_START);
      if (|(chbuf_done_load & ~chbuf_done_load_r)) channel_buffer.sample(CB_RELEASE_LOADING);
    end
  end

  // Sample the flush reasons and the busy rule of the HARQ unit
  always @(posedge i_clk) begin
    if (i_rst_n && harq_decide) begin
      if (harq_hdr_err) harq_flush.sample(FL_READ_ERR);
      if (harq_hdr_state != HARQ_VALID) begin
        harq_flush.sample(FL_NOT_VALID);
      end else begin
        if (harq_hdr_flags[2] != harq_job_ndi) harq_flush.sample(FL_NDI);
        if (harq_hdr_flags[3] != harq_job_bg2) harq_flush.sample(FL_GRAPH);
        if (harq_hdr_flags[4] != harq_job_compand) harq_flush.sample(FL_COMPAND);
        if (harq_hdr_flags[7:5] != 3'b000) harq_flush.sample(FL_RESERVED);
        if (harq_hdr_c != harq_job_c) harq_flush.sample(FL_C);
        if (harq_hdr_zc != 16'(harq_job_zc)) harq_flush.sample(FL_ZC);
        if (harq_hdr_a != harq_job_a) harq_flush.sample(FL_A);
      end
      if (harq_job_flush) harq_flush.sample(FL_FLUSH_BIT);
    end
    if (i_rst_n && harq_busy_wait) harq_bursts.sample(HB_BUSY_WAIT);
  end

  // Port state: bursts open per channel and ID, register writes, rings and packets
  int unsigned host_reads_open;
  int unsigned host_writes_open [2**AXI_ID_W];
  int unsigned harq_reads_open;
  int unsigned harq_writes_open;
  logic [63:0] desc_base;
  logic [63:0] cmpl_base;
  int unsigned desc_reads;
  int unsigned cmpl_writes;
  bit reg_aw_held;
  bit reg_w_held;
  logic [AXIL_ADDR_W-1:0] reg_aw_addr;
  logic [AXIL_DATA_W-1:0] reg_w_data;
  int unsigned packet_beats;
  longint unsigned last_llr_cycle;
  bit llr_seen;
  longint unsigned cycle;
  int unsigned packet_llrs [bit [TAG_W-1:0]];

  function automatic bit is_4k_split(logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len);
    logic [AXI_ADDR_W-1:0] last_end;
    last_end = addr + ((AXI_ADDR_W'(len) + 1) << 6);
    return (last_end[11:0] == 12'h000) && (len != AXI_LEN_W'(AXI_MAX_BURST - 1));
  endfunction

  // Decode the fields of a descriptor beat that cover points use
  function automatic void sample_descriptor(logic [AXI_DATA_W-1:0] beat);
    logic [3:0] qm;
    logic [2:0] nl;
    logic [31:0] g;
    logic [23:0] tbs;
    qm = beat[27:24];
    nl = beat[30:28];
    tbs = beat[87:64];
    g = beat[127:96];
    modulation.sample(int'(qm), int'(nl));
    redundancy.sample(int'(beat[33:32]), beat[23]);

    // Keep the LLR count of legal-looking jobs for the packet-length bins
    if (qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8} && nl inside {[3'd1 : 3'd4]} && tbs != 0 &&
        g != 0 && beat[45:40] != 0 && beat[37:36] != 2'd3)
      packet_llrs[beat[15:0]] = g;
    else if (packet_llrs.exists(beat[15:0])) packet_llrs.delete(beat[15:0]);
  endfunction

  // Sample the phases a soft reset meets
  function automatic void sample_soft_reset();
    if (host_reads_open != 0) soft_reset.sample(SR_FETCH);
    if (packet_beats != 0 || (llr_seen && cycle - last_llr_cycle < longint'(INTAKE_WINDOW)))
      soft_reset.sample(SR_INTAKE);
    if (harq_reads_open != 0) soft_reset.sample(SR_HARQ_READ);
    if (harq_writes_open != 0) soft_reset.sample(SR_WRITE_BACK);
    if (host_writes_open[HOST_ID_OUT] != 0) soft_reset.sample(SR_OUTPUT);
    if (host_writes_open[HOST_ID_CMPL] != 0) soft_reset.sample(SR_COMPLETION);
    if (packet_beats != 0) soft_reset.sample(SR_MID_PACKET);
  endfunction

  // Take one register write seen at the ports
  function automatic void register_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    case ({
      addr[AXIL_ADDR_W-1:2], 2'b00
    })
      REG_DESC_BASE_LO: desc_base[31:0] = {data[31:6], 6'b0};
      REG_DESC_BASE_HI: desc_base[63:32] = data;
      REG_CMPL_BASE_LO: cmpl_base[31:0] = {data[31:8], 8'b0};
      REG_CMPL_BASE_HI: cmpl_base[63:32] = data;
      REG_DESC_PROD: if (host_reads_open != 0) rings.sample(RG_DOORBELL_FETCH);
      REG_CONTROL: begin
        if (data[1]) begin
          sample_soft_reset();
          desc_reads = 0;
          cmpl_writes = 0;
        end
      end
      default: ;
    endcase
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      host_reads_open = 0;
      foreach (host_writes_open[i]) host_writes_open[i] = 0;
      harq_reads_open = 0;
      harq_writes_open = 0;
      desc_reads = 0;
      cmpl_writes = 0;
      reg_aw_held = 0;
      reg_w_held = 0;
      packet_beats = 0;
    end else begin

      // Descriptor reads and ring wrap; the encode direction has cover points of its own
      if (o_m_axi_host_arvalid && i_m_axi_host_arready && o_m_axi_host_arid == HOST_ID_DESC) begin
        if (desc_reads != 0 && o_m_axi_host_araddr == desc_base) rings.sample(RG_DESC_WRAP);
        desc_reads++;
        host_reads_open++;
      end
      if (i_m_axi_host_rvalid && o_m_axi_host_rready && i_m_axi_host_rid == HOST_ID_DESC) begin
        if (i_m_axi_host_rresp == AXI_RESP_OKAY) sample_descriptor(i_m_axi_host_rdata);
        else errors.sample(ER_DESC_READ);
        if (i_m_axi_host_rlast && host_reads_open != 0) host_reads_open--;
      end

      // Host writes, completion ring wrap and write errors
      if (o_m_axi_host_awvalid && i_m_axi_host_awready) begin
        if (o_m_axi_host_awid == HOST_ID_CMPL) begin
          if (cmpl_writes != 0 && o_m_axi_host_awaddr == cmpl_base) rings.sample(RG_CMPL_WRAP);
          cmpl_writes++;
        end
        host_writes_open[o_m_axi_host_awid]++;
      end
      if (i_m_axi_host_bvalid && o_m_axi_host_bready) begin
        if (host_writes_open[i_m_axi_host_bid] != 0) host_writes_open[i_m_axi_host_bid]--;
        if (i_m_axi_host_bresp != AXI_RESP_OKAY && i_m_axi_host_bid inside {HOST_ID_OUT, HOST_ID_CMPL, HOST_ID_SOFT})
          errors.sample(i_m_axi_host_bid == HOST_ID_CMPL ? ER_CMPL_WRITE : ER_OUT_WRITE);
      end

      // HARQ bursts
      if (o_m_axi_harq_arvalid && i_m_axi_harq_arready) begin
        harq_reads_open++;
        if (harq_reads_open == 8) harq_bursts.sample(HB_READS_8);
        if (o_m_axi_harq_arlen == 0) harq_bursts.sample(HB_READ_1);
        if (o_m_axi_harq_arlen == AXI_LEN_W'(AXI_MAX_BURST - 1)) harq_bursts.sample(HB_READ_16);
        if (is_4k_split(o_m_axi_harq_araddr, o_m_axi_harq_arlen)) harq_bursts.sample(HB_READ_4K);
      end
      if (i_m_axi_harq_rvalid && o_m_axi_harq_rready) begin
        if (i_m_axi_harq_rresp != AXI_RESP_OKAY) errors.sample(ER_HARQ_READ);
        if (i_m_axi_harq_rlast && harq_reads_open != 0) harq_reads_open--;
      end
      if (o_m_axi_harq_awvalid && i_m_axi_harq_awready) begin
        harq_writes_open++;
        if (harq_writes_open == 8) harq_bursts.sample(HB_WRITES_8);
        if (o_m_axi_harq_awlen == 0) harq_bursts.sample(HB_WRITE_1);
        if (o_m_axi_harq_awlen == AXI_LEN_W'(AXI_MAX_BURST - 1)) harq_bursts.sample(HB_WRITE_16);
        if (is_4k_split(o_m_axi_harq_awaddr, o_m_axi_harq_awlen)) harq_bursts.sample(HB_WRITE_4K);
      end
      if (i_m_axi_harq_bvalid && o_m_axi_harq_bready) begin
        if (i_m_axi_harq_bresp != AXI_RESP_OKAY) errors.sample(ER_HARQ_WRITE);
        if (harq_writes_open != 0) harq_writes_open--;
      end

      // Register writes pair one address with one data beat
      if (i_s_axil_arvalid && o_s_axil_arready &&
          ((i_s_axil_awvalid && o_s_axil_awready) || (i_s_axil_wvalid && o_s_axil_wready)))
        registers.sample(RE_READ_WRITE);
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

      // Packets against the LLR count of their descriptor
      if (i_s_axis_llr_tvalid && o_s_axis_llr_tready) begin
        packet_beats++;
        last_llr_cycle = cycle;
        llr_seen = 1;
        if (i_s_axis_llr_tlast) begin
          if (packet_llrs.exists(i_s_axis_llr_tuser)) begin
            if (packet_beats < (packet_llrs[i_s_axis_llr_tuser] + WORD_POS - 1) / WORD_POS)
              errors.sample(ER_SHORT);
            if (packet_beats > (packet_llrs[i_s_axis_llr_tuser] + WORD_POS - 1) / WORD_POS)
              errors.sample(ER_LONG);
          end
          packet_beats = 0;
        end
      end

      // Events inside the front end
      if (cmpl_full) rings.sample(RG_CMPL_FULL);
      if (desc_err_event) errors.sample(ER_DESC);
      if (tag_drop_event) errors.sample(ER_TAG);
      if (reg_write && reg_waddr == REG_IRQ_STATUS && |(reg_irq_set & reg_irq_clear))
        registers.sample(RE_W1C_SET);
      for (int c = 0; c < 8; c++) begin
        if (reg_write && reg_waddr == counter_address(c) && reg_count_step[c] != 0)
          registers.sample(RE_COUNTER_STEP);
      end
    end
  end

  function automatic logic [AXIL_ADDR_W-1:0] counter_address(int index);
    case (index)
      0: return REG_ERR_TAG;
      1: return REG_ERR_DESC;
      2: return REG_ERR_LENGTH;
      3: return REG_ERR_HARQ;
      4: return REG_ERR_WRITE;
      5: return REG_PERF_BLOCKS;
      6: return REG_PERF_ITERS;
      default: return REG_PERF_BUSY;
    endcase
  endfunction

  // Measure how long each channel waits with valid high and ready low
  logic [NUM_CHANNELS-1:0] chan_valid;
  logic [NUM_CHANNELS-1:0] chan_ready;
  int unsigned stall_cycles [NUM_CHANNELS];

  assign chan_valid = {i_s_axis_llr_tvalid, o_s_axil_rvalid, i_s_axil_arvalid, o_s_axil_bvalid,
                       i_s_axil_wvalid, i_s_axil_awvalid, i_m_axi_harq_rvalid,
                       o_m_axi_harq_arvalid, i_m_axi_harq_bvalid, o_m_axi_harq_wvalid,
                       o_m_axi_harq_awvalid, i_m_axi_host_rvalid, o_m_axi_host_arvalid,
                       i_m_axi_host_bvalid, o_m_axi_host_wvalid, o_m_axi_host_awvalid};
  assign chan_ready = {o_s_axis_llr_tready, i_s_axil_rready, o_s_axil_arready, i_s_axil_bready,
                       o_s_axil_wready, o_s_axil_awready, o_m_axi_harq_rready,
                       i_m_axi_harq_arready, o_m_axi_harq_bready, i_m_axi_harq_wready,
                       i_m_axi_harq_awready, o_m_axi_host_rready, i_m_axi_host_arready,
                       o_m_axi_host_bready, i_m_axi_host_wready, i_m_axi_host_awready};

  always @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!i_rst_n || !chan_valid[ch]) begin
        stall_cycles[ch] <= 0;
      end else if (chan_ready[ch]) begin
        if (stall_cycles[ch] != 0) backpressure.sample(ch, int'(stall_cycles[ch]));
        stall_cycles[ch] <= 0;
      end else begin
        stall_cycles[ch] <= stall_cycles[ch] + 1;
      end
    end
  end

endmodule
