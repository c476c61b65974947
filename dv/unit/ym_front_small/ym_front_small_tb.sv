// ym_front at the reduced sizes

module ym_front_small_tb;

  ym_front_tb #(
    .Z_MAX(96),
    .NUM_DESC(300),
    .NAME("ym_front_small"),
    .STANDALONE(1'b0)
  ) u_z96 ();

  ym_front_tb #(
    .Z_MAX(16),
    .HARQ_COMPAND(1'b0),
    .DEC_CORES(1),
    .NUM_DESC(300),
    .NAME("ym_front_small"),
    .STANDALONE(1'b0)
  ) u_z16 ();

  // Run both builds side by side and end when both are done
  initial begin
    wait (u_z96.done && u_z16.done);
    if (u_z96.errors == 0 && u_z16.errors == 0) $display("PASS ym_front_small");
    else $error("ym_front_small: %0d and %0d errors", u_z96.errors, u_z16.errors);
    $finish;
  end

endmodule
