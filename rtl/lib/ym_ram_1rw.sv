// Single-port RAM wrapper

module ym_ram_1rw #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64
) (
  input  logic i_clk,
  input  logic i_en,
  input  logic i_we,
  input  logic [$clog2(DEPTH)-1:0] i_addr,
  input  logic [WIDTH-1:0] i_wdata,
  output logic [WIDTH-1:0] o_rdata
);

  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COL_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned PAD_WIDTH = COL_TILES * MACRO_WIDTH;
  localparam int unsigned BANK_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) mem_r[i_addr] <= i_wdata;
      if (i_en && !i_we) rdata_r <= mem_r[i_addr];
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] rdata_bank [2**BANK_W];
    logic [BANK_W-1:0] bank;
    logic [BANK_W-1:0] bank_r;
    logic [MACRO_ADDR_W-1:0] addr_tile;

    // Widen or cut the address to the macro's depth
    assign addr_tile = MACRO_ADDR_W'(i_addr);

    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // Select the depth bank
    if (ROW_TILES > 1) begin : g_banks
      assign bank = BANK_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_bank
      assign bank = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) bank_r <= bank;
    end

    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      for (genvar col = 0; col < COL_TILES; col++) begin : g_col
        logic ce;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign ce = i_en && (bank == BANK_W'(row));

        if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(addr_tile),
            .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(tile_rdata)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(addr_tile),
            .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(tile_rdata)
          );
        end

        assign rdata_bank[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
      end
    end

    // Tie the unused banks of the power-of-two table to zero
    for (genvar row = ROW_TILES; row < 2 ** BANK_W; row++) begin : g_pad
      assign rdata_bank[row] = '0;
    end

    assign o_rdata = rdata_bank[bank_r][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
