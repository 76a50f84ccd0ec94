// Walk A/D update sequencer checker
`default_nettype none

module bsw_walk_ad_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       ad_start,
    input logic       ad_cancel,
    input logic [1:0] ad_state,
    input logic       ad_read_valid,
    input logic       ad_read_ready,
    input logic       ad_rsp_valid,
    input logic       ad_check,
    input logic       ad_lost
);

  // A new update starts only when none is in progress
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ad_start && !ad_cancel |-> ad_state == 2'd0)
  else $error("bsw_walk_ad: update started while one is in progress");

  // The AtomicCompare stays presented until it is taken or the walk is abandoned
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_read_valid && !ad_read_ready && !ad_cancel |=> ad_read_valid)
  else $error("bsw_walk_ad: AtomicCompare withdrawn before it was taken");

  // The outcome is shown for one cycle, after a response
  a_check_once :
  assert property (@(posedge clk) disable iff (!rst_n) ad_check |=> !ad_check)
  else $error("bsw_walk_ad: outcome shown for more than one cycle");

  a_check_after_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) ad_check |-> $past(ad_rsp_valid))
  else $error("bsw_walk_ad: outcome without a response");

  a_lost_in_check :
  assert property (@(posedge clk) disable iff (!rst_n) ad_lost |-> ad_check)
  else $error("bsw_walk_ad: lost compare reported outside the outcome cycle");

endmodule

`default_nettype wire
