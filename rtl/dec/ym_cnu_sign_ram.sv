// Sign store bank of the CNU

module ym_cnu_sign_ram #(
  parameter int unsigned WIDTH = 384,
  parameter int unsigned DEPTH = 274
) (
  input  logic i_clk,
  input  logic i_we,
  input  logic [$clog2(DEPTH)-1:0] i_waddr,
  input  logic [WIDTH-1:0] i_wdata,
  input  logic i_re,
  input  logic [$clog2(DEPTH)-1:0] i_raddr,
  output logic [WIDTH-1:0] o_rdata
);

  // Build the bank from parts of 64 words, so that it maps to the 64-word register file. The
  // 128-word register file of the PDK has M4 power rails that end 24 nm from a quarter of its
  // pins, and the router cannot reach those pins without a spacing fault.
  localparam int unsigned PART_DEPTH = 64;
  localparam int unsigned PART_AW = $clog2(PART_DEPTH);
  localparam int unsigned NUM_PARTS = (DEPTH + PART_DEPTH - 1) / PART_DEPTH;
  localparam int unsigned PART_W = (NUM_PARTS > 1) ? $clog2(NUM_PARTS) : 1;

  logic [PART_W-1:0] wpart;
  logic [PART_W-1:0] rpart;
  logic [PART_W-1:0] rpart_r;
  logic [WIDTH-1:0] part_rdata [NUM_PARTS];

  // Split each address into part and word
  assign wpart = PART_W'(i_waddr >> PART_AW);
  assign rpart = PART_W'(i_raddr >> PART_AW);

  always_ff @(posedge i_clk) begin
    if (i_re) rpart_r <= rpart;
  end

  for (genvar p = 0; p < int'(NUM_PARTS); p++) begin : g_part
    ym_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(PART_DEPTH)
    ) u_part (
      .i_clk(i_clk),
      .i_we(i_we && (wpart == PART_W'(p))),
      .i_waddr(PART_AW'(i_waddr)),
      .i_wdata(i_wdata),
      .i_re(i_re && (rpart == PART_W'(p))),
      .i_raddr(PART_AW'(i_raddr)),
      .o_rdata(part_rdata[p])
    );
  end

  // Select the part of the last read
  assign o_rdata = (32'(rpart_r) < NUM_PARTS) ? part_rdata[rpart_r] : '0;

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
`endif

endmodule
