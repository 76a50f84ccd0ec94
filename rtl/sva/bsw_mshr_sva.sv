// MSHR checker
module bsw_mshr_sva #(
    parameter MSHR_ENTRIES = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        walk_req_valid,
    input logic                        walk_req_ready,
    input logic [      BSW_WREQ_W-1:0] walk_req_msg,
    input logic                        walk_rsp_valid,
    input logic                        walk_rsp_ready,
    input logic [      BSW_WRSP_W-1:0] walk_rsp_msg,
    input logic                        mshr_alloc_valid,
    input logic                        mshr_alloc_ready,
    input logic                        sf_finish_valid,
    input logic [    MSHR_ENTRIES-1:0] free_ptr,
    input logic [    MSHR_ENTRIES-1:0] is_free,
    input logic [BSW_MSHR_COUNT_W-1:0] free_count,
    input logic [                 2:0] ent_state       [MSHR_ENTRIES],
    input logic [    MSHR_ENTRIES-1:0] rsp_waiters
);

  `include "bsw_defs.vh"

  // The checker samples reset as data, beside the design's asynchronous use of it
  /* verilator lint_off SYNCASYNCNET */

  localparam IDX_W = (MSHR_ENTRIES > 1) ? $clog2(MSHR_ENTRIES) : 1;

  // Walk requests hold until accepted; a fence finish may withdraw one it abandons
  a_walk_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && !walk_req_ready && !sf_finish_valid |=> walk_req_valid && $stable(
      walk_req_msg
  ))
  else $error("bsw_mshr: walk request changed before it was accepted");
  a_walk_req_fence :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_req_valid && walk_req_ready && sf_finish_valid))
  else $error("bsw_mshr: walk request accepted in a fence finish cycle");

  // bsw_walk judges a presented result in a finish cycle, so it may change then
  logic [BSW_WRSP_W-1:0] rsp_msg_q;
  logic                  finish_q;
  always_ff @(posedge clk) begin
    rsp_msg_q <= walk_rsp_msg;
    finish_q  <= sf_finish_valid;
  end
  wire rsp_held = (walk_rsp_msg == rsp_msg_q) || sf_finish_valid || finish_q;
  a_walk_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid && !walk_rsp_ready |=> walk_rsp_valid && rsp_held)
  else $error("bsw_mshr: walk result changed before it was accepted");

  // Results come back only for walks in flight
  localparam logic [2:0] STATE_WALK = 3'd2;
  localparam logic [2:0] STATE_DOOM = 3'd6;
  logic [MSHR_ENTRIES-1:0] walking;
  always_comb begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      walking[i] = (ent_state[i] == STATE_WALK) || (ent_state[i] == STATE_DOOM);
    end
  end

  wire [BSW_WREQ_MSHR_W-1:0] rsp_index = walk_rsp_msg[BSW_WRSP_MSHR_LSB+:BSW_WREQ_MSHR_W];
  a_walk_rsp_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid && walk_rsp_ready |-> int'(rsp_index) < MSHR_ENTRIES && walking[rsp_index[IDX_W-1:0]])
  else $error("bsw_mshr: walk result for entry %0d, which has no walk", rsp_index);

  // Allocation takes a free entry
  a_free_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      free_ptr
  ) && ((free_ptr & ~is_free) == '0))
  else $error("bsw_mshr: free pointer %h does not name one free entry", free_ptr);
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) == $countones(is_free))
  else $error("bsw_mshr: free count %0d, %0d entries free", free_count, $countones(is_free));
  a_alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc_valid |-> mshr_alloc_ready)
  else $error("bsw_mshr: allocation without a free entry");

  // Corner cases
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) is_free == '0);
  c_waiters_woken :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid && walk_rsp_ready && $countones(rsp_waiters) > 1);

  /* verilator lint_on SYNCASYNCNET */

endmodule
