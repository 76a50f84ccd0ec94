// Slice fence sequencer formal checks
`default_nettype none

module bsw_formal_l2_fence (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  fence_valid,
    input wire [BSW_FMSG_W-1:0] fence_msg,
    input wire                  fence_ack,
    input wire                  sf_start_valid,
    input wire                  sf_finish_valid,
    input wire [BSW_FMSG_W-1:0] sf_msg,
    input wire [ BSW_SEQ_W-1:0] sf_seq,
    input wire                  fence_busy,
    input wire [ BSW_SEQ_W-1:0] fence_started,
    input wire [BSW_FMSG_W-1:0] fence_cur,
    input wire                  queue_full,
    input wire [           2:0] queue_count,
    input wire [           1:0] queue_read,
    input wire [           1:0] queue_write,
    input wire [BSW_FMSG_W-1:0] queue_entry_0,
    input wire [BSW_FMSG_W-1:0] queue_entry_1,
    input wire [BSW_FMSG_W-1:0] queue_entry_2,
    input wire [BSW_FMSG_W-1:0] queue_entry_3
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Count broadcast and acknowledged fences
  reg  [ BSW_SEQ_W-1:0] sent_seq_q;
  reg  [ BSW_SEQ_W-1:0] acked_seq_q;
  reg                   start_q;
  reg  [BSW_FMSG_W-1:0] start_msg_q;

  wire [ BSW_SEQ_W-1:0] fence_seq = fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
  wire [ BSW_SEQ_W-1:0] open_count = sent_seq_q - acked_seq_q;
  wire [ BSW_SEQ_W-1:0] sf_msg_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_seq_q  <= {BSW_SEQ_W{1'b0}};
      acked_seq_q <= {BSW_SEQ_W{1'b0}};
      start_q     <= 1'b0;
      start_msg_q <= {BSW_FMSG_W{1'b0}};
    end else begin
      if (fence_valid) sent_seq_q <= fence_seq;
      if (fence_ack) acked_seq_q <= acked_seq_q + 1'b1;
      start_q <= sf_start_valid;
      if (sf_start_valid) start_msg_q <= sf_msg;
    end
  end

  // Constrain the shootdown unit
  // Fences arrive in sequence order from 1, and at most four are broadcast and not acknowledged.
  always @(*) begin
    if (rst_n && fence_valid) begin
      assume (fence_seq == sent_seq_q + 1'b1);
      assume (open_count < BSW_L2_FENCE_DEPTH);
    end
  end

  // Check the fence counts
  always @(*) begin
    if (rst_n) begin
      p_no_overflow : assert (!fence_valid || !queue_full);
      p_ack_open : assert (!fence_ack || (open_count != 0));
      p_finished_count : assert (sf_seq == acked_seq_q + fence_ack);
      p_started_count : assert (fence_started == sf_seq + fence_busy);
      p_start_next : assert (!sf_start_valid || (sf_msg_seq == sf_seq + 1'b1));
      p_start_finish_apart : assert (!(sf_start_valid && sf_finish_valid));
      p_finish_busy : assert (!sf_finish_valid || (fence_busy && !start_q));
      p_msg_stable : assert (!fence_busy || (sf_msg == start_msg_q));
      p_msg_started : assert (!fence_busy || (sf_msg_seq == fence_started));
    end
  end

`ifdef BSW_CHECK_LEMMA
  integer k;

  function automatic [BSW_SEQ_W-1:0] queue_seq(input [1:0] slot);
    case (slot)
      2'd0: queue_seq = queue_entry_0[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      2'd1: queue_seq = queue_entry_1[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      2'd2: queue_seq = queue_entry_2[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      default: queue_seq = queue_entry_3[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
    endcase
  endfunction

  // Relate the queue to the fences in flight
  always @(*) begin
    if (rst_n) begin
      assert (open_count == queue_count + fence_busy + fence_ack);
      assert (!fence_busy || (fence_cur == start_msg_q));
      assert (sent_seq_q == fence_started + queue_count);
      assert (open_count <= BSW_L2_FENCE_DEPTH);
      assert (queue_write == queue_read + queue_count[1:0]);
      for (k = 0; k < BSW_L2_FENCE_DEPTH; k = k + 1) begin
        if (k < queue_count) begin
          assert (queue_seq(queue_read + k[1:0]) == fence_started + 1'b1 + k[BSW_SEQ_W-1:0]);
        end
      end
    end
  end
`endif

endmodule

`default_nettype wire
