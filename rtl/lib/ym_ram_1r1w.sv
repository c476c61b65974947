// One-read one-write RAM wrapper

module ym_ram_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64
) (
  input  logic i_clk,
  input  logic i_we,
  input  logic [$clog2(DEPTH)-1:0] i_waddr,
  input  logic [WIDTH-1:0] i_wdata,
  input  logic i_re,
  input  logic [$clog2(DEPTH)-1:0] i_raddr,
  output logic [WIDTH-1:0] o_rdata
);

  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COL_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned PAD_WIDTH = COL_TILES * MACRO_WIDTH;
  localparam int unsigned BANK_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) mem_r[i_waddr] <= i_wdata;
      if (i_re) rdata_r <= mem_r[i_raddr];
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] rdata_bank [2**BANK_W];
    logic [BANK_W-1:0] rbank_r;
    logic [BANK_W-1:0] wbank;
    logic [BANK_W-1:0] rbank;
    logic [MACRO_ADDR_W-1:0] raddr_tile;
    logic [MACRO_ADDR_W-1:0] waddr_tile;

    // Widen or cut addresses to the macro's depth
    assign raddr_tile = MACRO_ADDR_W'(i_raddr);
    assign waddr_tile = MACRO_ADDR_W'(i_waddr);

    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // Select the depth bank of each port
    if (ROW_TILES > 1) begin : g_banks
      assign wbank = BANK_W'(i_waddr >> MACRO_ADDR_W);
      assign rbank = BANK_W'(i_raddr >> MACRO_ADDR_W);
    end else begin : g_one_bank
      assign wbank = '0;
      assign rbank = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) rbank_r <= rbank;
    end

    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      for (genvar col = 0; col < COL_TILES; col++) begin : g_col
        logic wen;
        logic ren;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign wen = i_we && (wbank == BANK_W'(row));
        assign ren = i_re && (rbank == BANK_W'(row));

        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk(i_clk),
            .wclk(i_clk),
            .ren_in(ren),
            .wen_in(wen),
            .raddr_in(raddr_tile),
            .waddr_in(waddr_tile),
            .wdata_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}}),
            .rdata_out(tile_rdata)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk(i_clk),
            .wclk(i_clk),
            .ren_in(ren),
            .wen_in(wen),
            .raddr_in(raddr_tile),
            .waddr_in(waddr_tile),
            .wdata_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}}),
            .rdata_out(tile_rdata)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk(i_clk),
            .wclk(i_clk),
            .ren_in(ren),
            .wen_in(wen),
            .raddr_in(raddr_tile),
            .waddr_in(waddr_tile),
            .wdata_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}}),
            .rdata_out(tile_rdata)
          );
        end

        assign rdata_bank[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
      end
    end

    // Tie the unused banks of the power-of-two table to zero
    for (genvar row = ROW_TILES; row < 2 ** BANK_W; row++) begin : g_pad
      assign rdata_bank[row] = '0;
    end

    assign o_rdata = rdata_bank[rbank_r][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
`endif

endmodule
