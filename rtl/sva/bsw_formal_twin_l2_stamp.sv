// L2 answer stamp twin checks
`default_nettype none

module bsw_formal_twin_l2_stamp (
    input logic                  clk,
    input logic                  rst_n,
    input logic [ BSW_SEQ_W-1:0] sf_seq,
    input logic [ BSW_SEQ_W-1:0] fence_started,
    input logic                  rsp_push,
    input logic [BSW_FILL_W-1:0] rsp_push_msg,
    input logic [BSW_MISS_W-1:0] p3_miss
);

  `include "bsw_defs.vh"

  localparam [BSW_SEQ_W-1:0] HALF = BSW_SEQ_W'(1 << (BSW_SEQ_W - 1));

  wire [          1:0] push_kind = rsp_push_msg[BSW_FILL_KIND_LSB+:2];
  wire [BSW_SEQ_W-1:0] push_seq = rsp_push_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] miss_seq = p3_miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] finish_lag = sf_seq - push_seq;
  wire [BSW_SEQ_W-1:0] start_lag = fence_started - push_seq;
  wire [BSW_SEQ_W-1:0] miss_lead = push_seq - miss_seq;
  wire                 push_retry = rsp_push && (push_kind == BSW_FILL_RETRY);
  wire                 push_answer = rsp_push && (push_kind != BSW_FILL_RETRY);

  // Judge every answer the pipeline queues
  // Counts compare over half the range, so a hit exactly half the range ahead of its miss is taken
  // as behind.
  a_twin_l2_retry_started :
  assert property (@(posedge clk) disable iff (!rst_n) !push_retry || (start_lag <= BSW_SEQ_W'(1)))
  else $error("bsw_l2: RETRY stamped %0d, started count %0d", push_seq, fence_started);

  a_twin_l2_retry_newer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !push_retry || ((miss_lead != '0) && !miss_lead[BSW_SEQ_W-1]))
  else $error("bsw_l2: RETRY stamped %0d for a miss stamped %0d", push_seq, miss_seq);

  a_twin_l2_answer_finished :
  assert property (@(posedge clk) disable iff (!rst_n) !push_answer || (finish_lag <= BSW_SEQ_W'(1)))
  else $error("bsw_l2: answer stamped %0d, finished count %0d", push_seq, sf_seq);

  a_twin_l2_answer_not_older :
  assert property (@(posedge clk) disable iff (!rst_n) !push_answer || (miss_lead <= HALF))
  else $error("bsw_l2: answer stamped %0d for a miss stamped %0d", push_seq, miss_seq);

endmodule

`default_nettype wire
