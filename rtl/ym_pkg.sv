// Yuma-LDPC shared definitions

package ym_pkg;

  // Code structure
  localparam int unsigned ZC_LIMIT = 384;
  localparam int unsigned NUM_LIFT_SIZES = 51;
  localparam int unsigned BG1_ROWS = 46;
  localparam int unsigned BG1_COLS = 68;
  localparam int unsigned BG2_ROWS = 42;
  localparam int unsigned BG2_COLS = 52;
  localparam int unsigned CORE_ROWS = 4;
  localparam int unsigned KERNEL_COLS = 26;
  localparam int unsigned BG1_INFO_COLS = 22;
  localparam int unsigned BG2_INFO_COLS = 10;
  localparam int unsigned EXT_ROWS = BG1_ROWS - CORE_ROWS;
  localparam int unsigned CB_COLS = BG1_COLS - 2;
  localparam int unsigned MAX_CB = 152;
  localparam int unsigned MAX_ITER_W = 6;
  localparam int unsigned ITER_CNT_W = 7;

  // Widths of the numeric formats
  localparam int unsigned LLR_W = 8;
  localparam int unsigned CH_W = 6;
  localparam int unsigned APP_W = 8;
  localparam int unsigned C2V_W = 6;
  localparam int unsigned CMP_W = 5;
  localparam int signed LLR_MAX = 127;
  localparam int signed CH_MAX = 31;
  localparam int signed C2V_MAX = 31;

  // Bus geometry
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BURST = 16;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned WORD_POS = 64;
  localparam int unsigned WORD_W = WORD_POS * LLR_W;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_64B = 3'd6;

  // Host-port transaction IDs
  localparam logic [AXI_ID_W-1:0] HOST_ID_DESC = 4'd0;
  localparam logic [AXI_ID_W-1:0] HOST_ID_OUT = 4'd1;
  localparam logic [AXI_ID_W-1:0] HOST_ID_CMPL = 4'd2;
  localparam logic [AXI_ID_W-1:0] HOST_ID_SOFT = 4'd3;
  localparam logic [AXI_ID_W-1:0] HOST_ID_ENC_DESC = 4'd4;
  localparam logic [AXI_ID_W-1:0] HOST_ID_PAYLOAD = 4'd5;
  localparam logic [AXI_ID_W-1:0] HOST_ID_ENC_OUT = 4'd6;
  localparam logic [AXI_ID_W-1:0] HOST_ID_ENC_CMPL = 4'd7;

  // Field widths of derived parameters
  localparam int unsigned TBS_W = 24;
  localparam int unsigned G_W = 32;
  localparam int unsigned E_W = 24;
  localparam int unsigned CB_IDX_W = 8;
  localparam int unsigned ZC_W = 9;
  localparam int unsigned ILS_W = 3;
  localparam int unsigned KP_W = 14;
  localparam int unsigned NCB_W = 15;
  localparam int unsigned COL_W = 7;
  localparam int unsigned WSEL_W = 3;
  localparam int unsigned ROW_W = 6;

  // Deadline-aware iteration budget
  localparam int unsigned TIME_W = 32;
  localparam int unsigned SLOT_IDX_W = 4;
  localparam int unsigned BUDGET_SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned SLOT_AFTER_W = 12;
  localparam int unsigned BLK_AFTER_W = 13;
  localparam int unsigned RESV_UNIT_W = 16;
  localparam int unsigned RESV_W = BLK_AFTER_W + RESV_UNIT_W;
  localparam int unsigned T_ITER_W = 11;
  localparam int unsigned T_TAIL = 160;

  // Soft-output export
  localparam int unsigned SOFT_NCB_WORDS = CB_COLS * ZC_LIMIT / WORD_POS;
  localparam int unsigned SOFT_BANKS = 8;
  localparam int unsigned SOFT_STAGE_BEATS = 16;

  // Drain of a soft_en block and its iteration budget. The drain takes at most its columns
  // plus T_DRAIN_FIXED cycles from the grant to the last column, and an iteration of a soft_en
  // block with early termination at most T_SOFT_WAIT cycles more than T_iter.
  localparam int unsigned SOFT_DRAIN_COLS = CB_COLS;
  localparam int unsigned T_DRAIN_FIXED = 9;
  localparam int unsigned T_SOFT_WAIT = 51;
  localparam int unsigned T_TAIL_SOFT = T_TAIL + SOFT_DRAIN_COLS + T_DRAIN_FIXED;

  // Per-cell HARQ partitioning
  localparam int unsigned HARQ_CELL_W = 4;
  localparam int unsigned HARQ_PAGE_W = 52;
  localparam int unsigned HARQ_COUNT_W = 8;
  localparam int unsigned HARQ_PAGE_LSB = 12;
  localparam int unsigned HARQ_CELLS_MAX = 1 << HARQ_CELL_W;

  // Window register of a write decided by the partition unit
  typedef enum logic [2:0] {
    WIN_BASE_LO,
    WIN_BASE_HI,
    WIN_LIMIT_LO,
    WIN_LIMIT_HI,
    WIN_CTRL
  } ym_win_reg_t;

  // Descriptor and completion sizes
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned CMPL_BYTES = 256;
  localparam int unsigned CMPL_BEATS = CMPL_BYTES / AXI_STRB_W;
  localparam int unsigned CMPL_CB_STATUS_BYTE = 64;

  // HARQ buffer layout
  localparam int unsigned HARQ_MAP_BYTES = 16;
  localparam int unsigned HARQ_HDR_BYTES = 2560;
  localparam logic [1:0] HARQ_EMPTY = 2'd0;
  localparam logic [1:0] HARQ_VALID = 2'd1;
  localparam logic [1:0] HARQ_UPDATING = 2'd2;

  // Register map
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONTROL = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE_LO = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE_HI = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_SIZE = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_PROD = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_CONS = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMPL_BASE_LO = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMPL_BASE_HI = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMPL_SIZE = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMPL_PROD = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMPL_CONS = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_TAG = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_DESC = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_LENGTH = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_HARQ = 12'h07C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_WRITE = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_HARQ_ACC = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_BLOCKS = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_ITERS = 12'h094;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_BUSY = 12'h098;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_CORE_BLOCKS = 12'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME = 12'h0B0;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUDGET_RESERVE = 12'h0B4;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_BUDGET_STOPS = 12'h0B8;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_DEADLINE = 12'h0BC;
  localparam logic [AXIL_ADDR_W-1:0] REG_ITER_CYCLES = 12'h0C0;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_SOFT_BLOCKS = 12'h0C8;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_CONTROL = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_DESC_BASE_LO = 12'h120;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_DESC_BASE_HI = 12'h124;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_DESC_SIZE = 12'h128;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_DESC_PROD = 12'h12C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_DESC_CONS = 12'h130;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_CMPL_BASE_LO = 12'h140;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_CMPL_BASE_HI = 12'h144;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_CMPL_SIZE = 12'h148;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_CMPL_PROD = 12'h14C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_CMPL_CONS = 12'h150;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_ERR_DESC = 12'h174;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_ERR_READ = 12'h178;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_ERR_WRITE = 12'h180;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_PERF_BLOCKS = 12'h190;
  localparam logic [AXIL_ADDR_W-1:0] REG_HARQ_WIN = 12'h200;
  localparam logic [AXIL_ADDR_W-1:0] REG_HARQ_CTRL = 12'h300;
  localparam int unsigned HARQ_WIN_STRIDE = 16;
  localparam int unsigned HARQ_CTRL_ENABLE = 0;
  localparam int unsigned HARQ_CTRL_COUNT_LSB = 8;
  localparam logic [31:0] ID_VALUE = 32'h594D_4C44;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0005;

  // Fields of STATUS for the encode direction, and of ENC_CONTROL
  localparam int unsigned STATUS_ENC_BUSY = 4;
  localparam int unsigned STATUS_ENC_SRST = 5;
  localparam int unsigned STATUS_ENC_RING_HALTED = 6;
  localparam int unsigned STATUS_ENC_CMPL_WRITE_ERR = 7;
  localparam int unsigned ENC_CONTROL_ENABLE = 0;
  localparam int unsigned ENC_CONTROL_SOFT_RESET = 1;

  // Interrupt causes
  localparam int unsigned IRQ_CMPL = 0;
  localparam int unsigned IRQ_TAG_DROP = 1;
  localparam int unsigned IRQ_RING_HALT = 2;
  localparam int unsigned IRQ_CMPL_WRITE_ERR = 3;
  localparam int unsigned IRQ_DEADLINE = 4;
  localparam int unsigned IRQ_ENC_CMPL = 5;
  localparam int unsigned IRQ_ENC_RING_HALT = 6;
  localparam int unsigned IRQ_ENC_CMPL_WRITE_ERR = 7;
  localparam int unsigned IRQ_HARQ_ACC = 8;
  localparam int unsigned IRQ_W = 9;

  // Job parameters as read from a descriptor
  typedef struct packed {
    logic soft_en;
    logic soft_mode;
    logic [63:0] soft_addr;
    logic budget_en;
    logic [SLOT_IDX_W-1:0] slot;
    logic [MAX_ITER_W-1:0] min_iter;
    logic [TIME_W-1:0] deadline;
    logic [SLOT_AFTER_W-1:0] slot_blocks_after;
    logic [63:0] cookie;
    logic [HARQ_CELL_W-1:0] harq_cell;
    logic [63:0] harq_addr;
    logic [63:0] out_addr;
    logic [31:0] tbs_lbrm;
    logic [G_W-1:0] g;
    logic [TBS_W-1:0] tbs;
    logic [7:0] llr_scale;
    logic [3:0] ms_offset;
    logic [MAX_ITER_W-1:0] max_iter;
    logic [1:0] pre_iter;
    logic [1:0] rv;
    logic [2:0] nl;
    logic [3:0] qm;
    logic lbrm;
    logic offset_ms;
    logic early_term;
    logic compand;
    logic harq_en;
    logic harq_flush;
    logic ndi;
    logic bg2;
    logic [TAG_W-1:0] tag;
  } ym_job_t;

  // Transport-block record from the derivation
  typedef struct packed {
    ym_job_t job;
    logic desc_err;
    logic harq_acc_err;
    logic [CB_IDX_W-1:0] num_cb;
    logic [KP_W-1:0] kprime;
    logic [ZC_W-1:0] zc;
    logic [ILS_W-1:0] ils;
    logic [NCB_W-1:0] ncb;
    logic [NCB_W-1:0] k0;
    logic [E_W-1:0] e_lo;
    logic [E_W-1:0] e_hi;
    logic [CB_IDX_W-1:0] num_lo;
    logic tb_crc24;
  } ym_tb_ctx_t;

  // Code-block record, one per block in descriptor order
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CB_IDX_W-1:0] cb_idx;
    logic [CB_IDX_W-1:0] num_cb;
    logic cb_last;
    logic bg2;
    logic [ZC_W-1:0] zc;
    logic [ILS_W-1:0] ils;
    logic [KP_W-1:0] kprime;
    logic [NCB_W-1:0] ncb;
    logic [NCB_W-1:0] k0;
    logic [E_W-1:0] e;
    logic tb_crc24;
    logic early_term;
    logic offset_ms;
    logic [3:0] ms_offset;
    logic [1:0] pre_iter;
    logic [MAX_ITER_W-1:0] max_iter;
    logic harq_en;
    logic compand;
    logic budget_en;
    logic [SLOT_IDX_W-1:0] slot;
    logic [MAX_ITER_W-1:0] min_iter;
    logic [TIME_W-1:0] deadline;
    logic [BLK_AFTER_W-1:0] blocks_after;
    logic soft_en;
    logic soft_mode;
  } ym_cb_ctx_t;

  // De-interleaved row segment, ingress to rate recovery
  typedef struct packed {
    logic [WORD_W-1:0] llr;
    logic [6:0] count;
    logic [E_W-1:0] e_index;
    logic cb_last_seg;
    logic [CB_IDX_W-1:0] cb_idx;
  } ym_seg_t;

  // Block header of the drain, rate recovery to HARQ
  typedef struct packed {
    ym_cb_ctx_t ctx;
    logic [CB_COLS-1:0] rx_map;
    logic kernel_final;
  } ym_blk_t;

  // Stored-column map after the flush decision, HARQ to rate recovery
  typedef struct packed {
    logic [CB_IDX_W-1:0] cb_idx;
    logic [CB_COLS-1:0] stored_map;
  } ym_map_t;

  // One 64-position word of a circular-buffer column
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic [COL_W-1:0] col;
    logic [WSEL_W-1:0] word;
    logic col_last;
    logic blk_last;
  } ym_word_t;

  // Block handed to the decoder with its channel-buffer side
  typedef struct packed {
    ym_cb_ctx_t ctx;
    logic side;
    logic [EXT_ROWS-1:0] active_ext;
    logic kernel_final;
  } ym_dec_blk_t;

  // Per-block result, decoder to output
  typedef struct packed {
    ym_cb_ctx_t ctx;
    logic crc_ok;
    logic [ITER_CNT_W-1:0] iters;
    logic budget_stop;
  } ym_cb_result_t;

  // Per-block status entry of a completion
  typedef struct packed {
    logic [CB_IDX_W-1:0] cb_idx;
    logic cb_last;
    logic crc_ok;
    logic [ITER_CNT_W-1:0] iters;
    logic budget_stop;
    logic late;
    logic [TIME_W-1:0] end_time;
  } ym_cb_status_t;

  // Transport-block outcome reported by a unit to the completion logic
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic err;
    logic tb_crc_ok;
  } ym_tb_done_t;

  // Completion status flags
  localparam int unsigned CST_DESC_ERR = 0;
  localparam int unsigned CST_LEN_ERR = 1;
  localparam int unsigned CST_HARQ_ERR = 2;
  localparam int unsigned CST_OUT_ERR = 3;
  localparam int unsigned CST_TB_CRC_OK = 4;
  localparam int unsigned CST_ALL_CB_OK = 5;
  localparam int unsigned CST_DEADLINE_MISS = 6;
  localparam int unsigned CST_SOFT_ERR = 7;
  localparam int unsigned CST_HARQ_ACC_ERR = 8;
  localparam int unsigned CMPL_HARQ_ACC_BYTE = 6;
  localparam int unsigned CMPL_END_TIME_BYTE = 16;
  localparam int unsigned CMPL_STOP_BYTE = 224;

  // Encode direction
  localparam int unsigned ENC_CMPL_BYTES = 64;
  localparam int unsigned ENC_CMPL_STATUS_BYTE = 2;
  localparam int unsigned ENC_CMPL_NUM_CB_BYTE = 4;
  localparam int unsigned ENC_CMPL_COOKIE_BYTE = 8;
  localparam int unsigned ECST_DESC_ERR = 0;
  localparam int unsigned ECST_READ_ERR = 1;
  localparam int unsigned ECST_OUT_ERR = 3;
  localparam int unsigned ENC_SEG_BITS = 128;
  localparam int unsigned ENC_CW_BANKS = 4;
  localparam int unsigned ENC_CW_RD_LAT = 2;
  localparam int unsigned ENC_PAYLOAD_BURSTS = 4;

  // Code-block record of the encode pipeline, one per block in descriptor order
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CB_IDX_W-1:0] cb_idx;
    logic [CB_IDX_W-1:0] num_cb;
    logic cb_last;
    logic bg2;
    logic [ZC_W-1:0] zc;
    logic [ILS_W-1:0] ils;
    logic [KP_W-1:0] kprime;
    logic [NCB_W-1:0] ncb;
    logic [NCB_W-1:0] k0;
    logic [E_W-1:0] e;
    logic [3:0] qm;
    logic tb_crc24;
  } ym_enc_cb_t;

  // Symmetric saturation to [-127, 127]
  function automatic logic signed [LLR_W-1:0] sat_llr(input logic signed [15:0] value);
    if (value > 16'sd127) return 8'sd127;
    if (value < -16'sd127) return -8'sd127;
    return value[LLR_W-1:0];
  endfunction

  // Saturation to the channel range [-31, 31]
  function automatic logic signed [CH_W-1:0] sat_ch(input logic signed [LLR_W-1:0] value);
    if (value > 8'sd31) return 6'sd31;
    if (value < -8'sd31) return -6'sd31;
    return value[CH_W-1:0];
  endfunction

  // Companding levels of the 5-bit HARQ format
  function automatic logic [LLR_W-2:0] cmp_level(input logic [3:0] index);
    case (index)
      4'd0: return 7'd0;
      4'd1: return 7'd1;
      4'd2: return 7'd2;
      4'd3: return 7'd3;
      4'd4: return 7'd4;
      4'd5: return 7'd5;
      4'd6: return 7'd6;
      4'd7: return 7'd7;
      4'd8: return 7'd8;
      4'd9: return 7'd10;
      4'd10: return 7'd12;
      4'd11: return 7'd15;
      4'd12: return 7'd19;
      4'd13: return 7'd24;
      4'd14: return 7'd31;
      default: return 7'd40;
    endcase
  endfunction

  // Compress to the largest level not above the magnitude
  function automatic logic [CMP_W-1:0] cmp_encode(input logic signed [LLR_W-1:0] value);
    logic [LLR_W-1:0] mag;
    logic [3:0] index;
    mag = value[LLR_W-1] ? LLR_W'(-value) : LLR_W'(value);
    index = '0;
    for (int i = 1; i < 16; i++) begin
      if (mag >= {1'b0, cmp_level(4'(i))}) index = 4'(i);
    end
    return {value[LLR_W-1] && (index != 0), index};
  endfunction

  function automatic logic signed [LLR_W-1:0] cmp_decode(input logic [CMP_W-1:0] code);
    logic [LLR_W-1:0] mag;
    mag = {1'b0, cmp_level(code[3:0])};
    return code[4] ? LLR_W'(-mag) : LLR_W'(mag);
  endfunction

  // Lifting sizes: Zc = a * 2^j with a from the set index
  function automatic logic [ZC_W-1:0] set_base(input logic [ILS_W-1:0] ils);
    case (ils)
      3'd0: return 9'd2;
      3'd1: return 9'd3;
      3'd2: return 9'd5;
      3'd3: return 9'd7;
      3'd4: return 9'd9;
      3'd5: return 9'd11;
      3'd6: return 9'd13;
      default: return 9'd15;
    endcase
  endfunction

  // Words of 64 positions per column
  function automatic logic [WSEL_W:0] words_per_col(input logic [ZC_W-1:0] zc);
    logic [ZC_W:0] rounded;
    rounded = {1'b0, zc} + (ZC_W + 1)'(63);
    return (WSEL_W + 1)'(rounded >> 6);
  endfunction

endpackage
