// Demapper LLR stream model

module ym_tb_stream_src
  import ym_pkg::*;
  import ym_tb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_tvalid,
  input  logic i_tready,
  output logic [AXI_DATA_W-1:0] o_tdata,
  output logic [TAG_W-1:0] o_tuser,
  output logic o_tlast
);

  // Settings
  int unsigned gap = 0;
  int unsigned rng = 32'h3C6E_F372;
  longint pause_at = -1;
  bit offer_first = 0;

  // Beats still to send and beats accepted
  logic [TAG_W-1:0] queue_user[$];
  logic queue_last[$];
  logic [AXI_DATA_W-1:0] queue_data[$];
  longint unsigned sent = 0;
  int unsigned packets = 0;

  function automatic int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void clear();
    queue_user.delete();
    queue_last.delete();
    queue_data.delete();
    sent = 0;
    packets = 0;
  endfunction

  function automatic void load(ym_tb_beat_file stream);
    for (int i = 0; i < stream.size(); i++) begin
      queue_user.push_back(stream.user[i]);
      queue_last.push_back(stream.last[i]);
      queue_data.push_back(stream.data[i]);
    end
  endfunction

  // Place a beat ahead of the beats still to send; it must not be called while a beat is offered
  function automatic void put_front(logic [TAG_W-1:0] user, logic last, logic [AXI_DATA_W-1:0] data);
    queue_user.push_front(user);
    queue_last.push_front(last);
    queue_data.push_front(data);
  endfunction

  function automatic int unsigned pending();
    return queue_data.size();
  endfunction

  function automatic bit paused();
    return pause_at >= 0 && longint'(sent) >= pause_at;
  endfunction

  always @(posedge i_clk) begin
    bit accepted;
    if (!i_rst_n) begin
      o_tvalid <= 1'b0;
      o_tlast <= 1'b0;
      o_tuser <= '0;
      o_tdata <= '0;
    end else begin
      accepted = o_tvalid && i_tready;
      if (accepted) begin
        void'(queue_user.pop_front());
        void'(queue_last.pop_front());
        void'(queue_data.pop_front());
        sent++;
        if (o_tlast) packets++;
      end

      // Hold an offered beat until it is taken
      if (o_tvalid && !accepted) begin
        o_tvalid <= 1'b1;
      end else if (queue_data.size() > 0 && !paused() &&
                   (offer_first || gap == 0 || (next_rand() % 100) >= gap)) begin
        offer_first = 0;
        o_tvalid <= 1'b1;
        o_tdata <= queue_data[0];
        o_tuser <= queue_user[0];
        o_tlast <= queue_last[0];
      end else begin
        o_tvalid <= 1'b0;
      end
    end
  end

endmodule
