// Host read arbiter testbench

module ym_host_rd_arb_tb;
  import ym_pkg::*;

  localparam longint WATCHDOG = 200_000;
  localparam int unsigned WIDE_SOURCES = 4;
  localparam logic [AXI_ID_W-1:0] WIDE_IDS[WIDE_SOURCES] = '{4'd9, 4'd3, 4'd15, 4'd6};
  localparam int unsigned WIDE_BEATS[WIDE_SOURCES] = '{16, 4, 16, 1};

  logic clk = 1'b0;
  longint cycle = 0;
  logic default_done;
  logic wide_done;
  int default_errors;
  int wide_errors;

  always #1.5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "FAIL ym_host_rd_arb: watchdog expired after %0d cycles", cycle);
  end

  // Default parameters: decode and encode descriptor fetches and payload reads
  ym_host_rd_arb_tb_env #(
    .NAME("three sources")
  ) u_default (
    .i_clk(clk),
    .o_done(default_done),
    .o_errors(default_errors)
  );

  // Four sources with other IDs
  ym_host_rd_arb_tb_env #(
    .NAME("four sources"),
    .DEFAULT_BUILD(1'b0),
    .SOURCES(WIDE_SOURCES),
    .SOURCE_IDS(WIDE_IDS),
    .MAX_BEATS(WIDE_BEATS)
  ) u_wide (
    .i_clk(clk),
    .o_done(wide_done),
    .o_errors(wide_errors)
  );

  initial begin
    wait (default_done === 1'b1 && wide_done === 1'b1);
    if (default_errors + wide_errors != 0) begin
      $fatal(1, "FAIL ym_host_rd_arb: %0d errors", default_errors + wide_errors);
    end
    $display("PASS ym_host_rd_arb");
    $finish;
  end

endmodule
