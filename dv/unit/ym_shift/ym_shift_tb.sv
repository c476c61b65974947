// Shift network testbench

module ym_shift_tb;

  localparam int unsigned WIDTH = 8;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic done_full;
  logic done_small;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Run both sizes side by side
  ym_shift_env #(
    .Z_MAX(384),
    .WIDTH(WIDTH),
    .VECTORS_PER_ZC(24),
    .SEED(11)
  ) u_full (
    .i_clk(clk),
    .o_done(done_full)
  );

  ym_shift_env #(
    .Z_MAX(16),
    .WIDTH(WIDTH),
    .VECTORS_PER_ZC(400),
    .SEED(23)
  ) u_small (
    .i_clk(clk),
    .o_done(done_small)
  );

  initial begin
    cycle = 0;
    wait (done_full && done_small);
    $display("PASS ym_shift");
    $finish;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

endmodule

module ym_shift_env #(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned WIDTH = 8,
  parameter int unsigned VECTORS_PER_ZC = 16,
  parameter int unsigned SEED = 1
) (
  input  logic i_clk,
  output logic o_done
);

  import ym_pkg::*;

  localparam int unsigned DATA_W = Z_MAX * WIDTH;
  localparam int unsigned LATENCY = 2;

  typedef logic [DATA_W-1:0] data_t;

  logic              rst_n;
  logic              in_valid;
  data_t             in_data;
  logic [ZC_W-1:0]   in_zc;
  logic [ZC_W-1:0]   in_shift;
  logic              out_valid;
  data_t             out_data;

  data_t             expected[$];
  logic [LATENCY-1:0] valid_history;
  int unsigned       checked;
  int unsigned       errors;

  ym_shift #(
    .Z_MAX(Z_MAX),
    .WIDTH(WIDTH)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_valid(in_valid),
    .i_data(in_data),
    .i_zc(in_zc),
    .i_shift(in_shift),
    .i_up_shift(in_zc - in_shift),
    .o_valid(out_valid),
    .o_data(out_data)
  );

  // Behavioral rotation
  function automatic data_t rotate(data_t data, int unsigned zc, int unsigned shift);
    data_t value = '0;
    for (int unsigned lane = 0; lane < zc; lane++) begin
      value[lane*WIDTH+:WIDTH] = data[((lane+shift)%zc)*WIDTH+:WIDTH];
    end
    return value;
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index += 32) begin
      value[bit_index+:32] = $urandom();
    end
    return value;
  endfunction

  typedef struct {
    int unsigned zc;
    int unsigned shift;
    bit          idle_before;
  } request_t;

  request_t requests[$];

  task automatic add(int unsigned zc, int unsigned shift);
    request_t request;
    request.zc = zc;
    request.shift = shift;
    request.idle_before = ($urandom_range(7) == 0);
    requests.push_back(request);
  endtask

  task automatic drain();
    while (requests.size() != 0) @(posedge i_clk);
  endtask

  // Issue one request per cycle, with an idle cycle one time in eight
  always @(posedge i_clk) begin
    in_data <= random_data();
    if (!rst_n || requests.size() == 0) begin
      in_valid <= 1'b0;
    end else if (requests[0].idle_before) begin
      in_valid <= 1'b0;
      requests[0].idle_before = 1'b0;
    end else begin
      in_valid <= 1'b1;
      in_zc    <= ZC_W'(requests[0].zc);
      in_shift <= ZC_W'(requests[0].shift);
      void'(requests.pop_front());
    end
  end

  // Queue each expected value as its request is sampled, and compare every result
  always @(posedge i_clk) begin
    if (!rst_n) begin
      expected.delete();
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[LATENCY-2:0], in_valid};
      if (out_valid !== valid_history[LATENCY-1]) begin
        $error("Z_MAX %0d: o_valid %b, expected %b", Z_MAX, out_valid, valid_history[LATENCY-1]);
        errors++;
      end
      if (out_valid === 1'b1) begin
        if (expected.size() == 0) begin
          $error("Z_MAX %0d: result with nothing expected", Z_MAX);
          errors++;
        end else begin
          if (out_data !== expected[0]) begin
            $error("Z_MAX %0d: result %0d differs", Z_MAX, checked);
            errors++;
          end
          void'(expected.pop_front());
          checked++;
        end
      end
      if (in_valid) expected.push_back(rotate(in_data, int'(in_zc), int'(in_shift)));
    end
  end

  initial begin
    int unsigned sizes;
    process::self().srandom(SEED);
    o_done   = 1'b0;
    rst_n    = 1'b0;
    checked  = 0;
    errors   = 0;
    repeat (3) @(posedge i_clk);
    rst_n <= 1'b1;
    @(posedge i_clk);

    // Every legal Zc with both end shifts and random ones
    sizes = 0;
    for (int unsigned index = 0; index < NUM_LIFT_SIZES; index++) begin
      int unsigned zc;
      zc = int'(ym_bg_pkg::LIFT_ZC[index]);
      if (zc > Z_MAX) continue;
      sizes++;
      add(zc, 0);
      add(zc, zc - 1);
      for (int unsigned n = 0; n < VECTORS_PER_ZC; n++) add(zc, $urandom_range(zc - 1));
    end
    $display("Z_MAX %0d: queued %0d requests over %0d lifting sizes", Z_MAX, requests.size(), sizes);
    drain();

    // Reset in mid-traffic, then traffic in the first cycle after it
    add(Z_MAX, 1);
    add(Z_MAX, 2);
    requests[0].idle_before = 1'b0;
    requests[1].idle_before = 1'b0;
    drain();
    rst_n <= 1'b0;
    @(posedge i_clk);
    @(posedge i_clk);
    if (out_valid !== 1'b0) begin
      $error("Z_MAX %0d: o_valid high in reset", Z_MAX);
      errors++;
    end
    add(Z_MAX, Z_MAX - 1);
    add(2, 1);
    requests[0].idle_before = 1'b0;
    requests[1].idle_before = 1'b0;
    rst_n <= 1'b1;
    drain();
    repeat (LATENCY + 2) @(posedge i_clk);

    if (expected.size() != 0) begin
      $error("Z_MAX %0d: %0d results missing", Z_MAX, expected.size());
      errors++;
    end
    $display("Z_MAX %0d: checked %0d results, %0d errors", Z_MAX, checked, errors);
    if (errors != 0) $fatal(1, "Z_MAX %0d: ym_shift failed", Z_MAX);
    o_done = 1'b1;
  end

endmodule
