// Soft-reset sequencing

module ym_srst
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_request,
  input  logic i_own_idle,
  input  logic i_axi_idle,
  output logic o_srst_quiesce,
  output logic o_srst_clear,
  output logic o_active
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETTLE,
    ST_DRAIN,
    ST_CLEAR
  } state_t;

  state_t state_r;
  logic quiesce_r;
  logic clear_r;

  // Step through quiesce, drain and clear
  // The settle cycle lets every unit see the quiesce before its idle flag is trusted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      quiesce_r <= 1'b0;
      clear_r <= 1'b0;
    end else begin
      clear_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_request) begin
            state_r <= ST_SETTLE;
            quiesce_r <= 1'b1;
          end
        end
        ST_SETTLE: state_r <= ST_DRAIN;
        ST_DRAIN: begin
          if (i_own_idle && i_axi_idle) begin
            state_r <= ST_CLEAR;
            clear_r <= 1'b1;
          end
        end
        ST_CLEAR: begin
          state_r <= ST_IDLE;
          quiesce_r <= 1'b0;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_srst_quiesce = quiesce_r;
  assign o_srst_clear = clear_r;
  assign o_active = (state_r != ST_IDLE);

`ifndef SYNTHESIS
  a_clear_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_srst_clear |=> !o_srst_clear);
  a_clear_quiesced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_srst_clear |-> o_srst_quiesce);
  a_request_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request |-> state_r == ST_IDLE);
`endif

endmodule
