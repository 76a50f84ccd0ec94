// Slice fence sequencer twin checks
`default_nettype none

module bsw_formal_twin_l2_fence (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fence_valid,
    input logic                  fence_ack,
    input logic                  sf_start_valid,
    input logic                  sf_finish_valid,
    input logic [BSW_FMSG_W-1:0] sf_msg,
    input logic [ BSW_SEQ_W-1:0] sf_seq,
    input logic                  fence_busy,
    input logic [ BSW_SEQ_W-1:0] fence_started,
    input logic                  queue_full
);

  `include "bsw_defs.vh"

  // Count the acknowledgments and keep the message of the fence in progress
  logic [ BSW_SEQ_W-1:0] acked_q;
  logic                  start_q;
  logic [BSW_FMSG_W-1:0] start_msg_q;

  wire  [ BSW_SEQ_W-1:0] sf_msg_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q     <= '0;
      start_q     <= 1'b0;
      start_msg_q <= '0;
    end else begin
      acked_q <= acked_q + BSW_SEQ_W'(fence_ack);
      start_q <= sf_start_valid;
      if (sf_start_valid) start_msg_q <= sf_msg;
    end
  end

  a_twin_seq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_valid || !queue_full)
  else $error("bsw_l2_fence: fence broadcast into a full queue");

  a_twin_seq_finished_count :
  assert property (@(posedge clk) disable iff (!rst_n) sf_seq == acked_q + BSW_SEQ_W'(fence_ack))
  else $error("bsw_l2_fence: finished count %0d after %0d acknowledgments", sf_seq, acked_q);

  a_twin_seq_started_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_started == sf_seq + BSW_SEQ_W'(fence_busy))
  else $error("bsw_l2_fence: started count %0d, finished count %0d", fence_started, sf_seq);

  a_twin_seq_start_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sf_start_valid || (sf_msg_seq == sf_seq + 1'b1))
  else $error("bsw_l2_fence: fence %0d started after finished count %0d", sf_msg_seq, sf_seq);

  a_twin_seq_start_finish_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(sf_start_valid && sf_finish_valid))
  else $error("bsw_l2_fence: fence start and finish in one cycle");

  a_twin_seq_finish_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !sf_finish_valid || (fence_busy && !start_q))
  else $error("bsw_l2_fence: finish without a fence started two cycles or more before");

  a_twin_seq_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_busy || (sf_msg == start_msg_q))
  else $error("bsw_l2_fence: fence message changed before its finish");

  a_twin_seq_msg_started :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_busy || (sf_msg_seq == fence_started))
  else $error("bsw_l2_fence: fence %0d in progress, started count %0d", sf_msg_seq, fence_started);

endmodule

`default_nettype wire
