// Library module testbench

module ym_lib_tb;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;

  always #1.5 clk = ~clk;

  // FIFO, skid buffer and RAM wrapper instances
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic [WIDTH-1:0] fifo_in_data;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [WIDTH-1:0] fifo_out_data;
  logic [2:0] fifo_count;
  logic skid_out_valid;
  logic skid_out_ready;
  logic [WIDTH-1:0] skid_out_data;

  ym_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(5)
  ) u_fifo (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_clr(1'b0),
    .i_valid(fifo_in_valid),
    .o_ready(fifo_in_ready),
    .i_data(fifo_in_data),
    .o_valid(fifo_out_valid),
    .i_ready(fifo_out_ready),
    .o_data(fifo_out_data),
    .o_count(fifo_count)
  );

  ym_skid #(
    .WIDTH(WIDTH)
  ) u_skid (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_clr(1'b0),
    .i_valid(fifo_out_valid),
    .o_ready(fifo_out_ready),
    .i_data(fifo_out_data),
    .o_valid(skid_out_valid),
    .i_ready(skid_out_ready),
    .o_data(skid_out_data)
  );

  logic ram_we;
  logic ram_re;
  logic [6:0] ram_waddr;
  logic [6:0] ram_raddr;
  logic [99:0] ram_wdata;
  logic [99:0] ram_rdata;
  logic [99:0] ram_ref [100];
  logic [99:0] ram_expect;
  logic ram_check;
  logic sp_en;
  logic sp_we;
  logic [6:0] sp_addr;
  logic [299:0] sp_wdata;
  logic [299:0] sp_rdata;
  logic [299:0] sp_ref [100];
  logic [299:0] sp_expect;
  logic sp_check;

  ym_ram_1r1w #(
    .WIDTH(100),
    .DEPTH(100)
  ) u_ram (
    .i_clk(clk),
    .i_we(ram_we),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wdata),
    .i_re(ram_re),
    .i_raddr(ram_raddr),
    .o_rdata(ram_rdata)
  );

  ym_ram_1rw #(
    .WIDTH(300),
    .DEPTH(100)
  ) u_sp_ram (
    .i_clk(clk),
    .i_en(sp_en),
    .i_we(sp_we),
    .i_addr(sp_addr),
    .i_wdata(sp_wdata),
    .o_rdata(sp_rdata)
  );

  // Drive a counting stream through FIFO and skid buffer
  logic [WIDTH-1:0] next_out;
  int received;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_in_valid <= 1'b0;
      fifo_in_data <= '0;
      skid_out_ready <= 1'b0;
    end else begin
      if (fifo_in_valid && fifo_in_ready) fifo_in_data <= fifo_in_data + 1'b1;
      if (!fifo_in_valid || fifo_in_ready) fifo_in_valid <= ($urandom_range(0, 3) != 0);
      skid_out_ready <= ($urandom_range(0, 2) != 0);
    end
  end

  // Check order of the data stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_out <= '0;
      received <= 0;
    end else if (skid_out_valid && skid_out_ready) begin
      if (skid_out_data != next_out) begin
        $error("stream out of order: %0d, expected %0d", skid_out_data, next_out);
        errors++;
      end
      next_out <= skid_out_data + 1'b1;
      received <= received + 1;
    end
  end

  // Random RAM traffic against a reference array
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_we <= 1'b0;
      ram_re <= 1'b0;
      ram_check <= 1'b0;
      sp_en <= 1'b0;
      sp_check <= 1'b0;
    end else begin
      ram_we <= ($urandom_range(0, 1) != 0);
      ram_waddr <= 7'($urandom_range(0, 99));
      ram_wdata <= {$urandom(), $urandom(), $urandom(), $urandom()};
      ram_re <= ($urandom_range(0, 1) != 0);
      ram_raddr <= 7'($urandom_range(0, 99));
      if (ram_we) ram_ref[ram_waddr] <= ram_wdata;
      ram_check <= ram_re && !(ram_we && ram_waddr == ram_raddr) && !$isunknown(ram_ref[ram_raddr]);
      ram_expect <= ram_ref[ram_raddr];
      if (ram_check && ram_rdata !== ram_expect) begin
        $error("1r1w read mismatch");
        errors++;
      end
      sp_en <= ($urandom_range(0, 3) != 0);
      sp_we <= ($urandom_range(0, 1) != 0);
      sp_addr <= 7'($urandom_range(0, 99));
      sp_wdata <= {10{$urandom()}};
      if (sp_en && sp_we) sp_ref[sp_addr] <= sp_wdata;
      sp_check <= sp_en && !sp_we && !$isunknown(sp_ref[sp_addr]);
      sp_expect <= sp_ref[sp_addr];
      if (sp_check && sp_rdata !== sp_expect) begin
        $error("1rw read mismatch");
        errors++;
      end
    end
  end

  initial begin
    $display("ym_lib_tb: reset");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("ym_lib_tb: running %0d cycles of random traffic", CYCLES);
    repeat (CYCLES) @(posedge clk);
    if (received < CYCLES / 4) begin
      $error("too few transfers: %0d", received);
      errors++;
    end
    if (errors == 0) $display("PASS ym_lib");
    else $fatal(1, "FAIL ym_lib: %0d errors", errors);
    $finish;
  end

endmodule
