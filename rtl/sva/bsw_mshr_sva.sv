// MSHR checker
module bsw_mshr_sva #(
    parameter MSHR_ENTRIES = 16,
    parameter IDX_W = (MSHR_ENTRIES > 1) ? $clog2(MSHR_ENTRIES) : 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        walk_req_valid,
    input logic                        walk_req_ready,
    input logic [      BSW_WREQ_W-1:0] walk_req_msg,
    input logic                        walk_rsp_valid,
    input logic                        walk_rsp_ready,
    input logic [      BSW_WRSP_W-1:0] walk_rsp_msg,
    input logic                        mshr_fill_valid,
    input logic                        mshr_fill_ready,
    input logic [      BSW_FILL_W-1:0] mshr_fill_msg,
    input logic [      BSW_MISS_W-1:0] mshr_fill_miss,
    input logic                        mshr_alloc_valid,
    input logic                        mshr_alloc_ready,
    input logic                        sf_finish_valid,
    input logic [      BSW_FMSG_W-1:0] sf_msg,
    input logic [    MSHR_ENTRIES-1:0] free_ptr,
    input logic [    MSHR_ENTRIES-1:0] is_free,
    input logic [BSW_MSHR_COUNT_W-1:0] free_count,
    input logic [                 2:0] ent_state       [MSHR_ENTRIES],
    input logic [      BSW_MISS_W-1:0] ent_miss        [MSHR_ENTRIES],
    input logic [           IDX_W-1:0] ent_leader      [MSHR_ENTRIES],
    input logic [    MSHR_ENTRIES-1:0] rsp_waiters
);

  `include "bsw_defs.vh"

  // The checker samples reset as data, beside the design's asynchronous use of it
  /* verilator lint_off SYNCASYNCNET */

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

  // Fill register holds until the L2 takes it
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_fill_valid && !mshr_fill_ready |=> mshr_fill_valid && $stable(
      mshr_fill_msg
  ) && $stable(
      mshr_fill_miss
  ))
  else $error("bsw_mshr: fill changed before the L2 took it");

  // Show each installable result in the cycle after its take, with the leader's miss
  logic                  take_q;
  logic [BSW_FILL_W-1:0] take_fill_q;
  logic [BSW_MISS_W-1:0] take_miss_q;
  wire  [BSW_FILL_W-1:0] take_fill = walk_rsp_msg[BSW_WRSP_FILL_LSB+:BSW_FILL_W];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= walk_rsp_valid && walk_rsp_ready &&
          (take_fill[BSW_FILL_KIND_LSB+:2] == BSW_FILL_ENTRY) && !take_fill[BSW_FILL_NOCACHE_BIT];
    end
  end
  always_ff @(posedge clk) begin
    take_fill_q <= take_fill;
    take_miss_q <= ent_miss[walk_rsp_msg[BSW_WRSP_MSHR_LSB+:IDX_W]];
  end
  a_fill_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_fill_valid == take_q && (!take_q || (mshr_fill_msg == take_fill_q &&
      mshr_fill_miss == take_miss_q)))
  else $error("bsw_mshr: fill register does not show the result taken in the cycle before");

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

  // Context of a miss that a fence of any form can cover, whatever its address
  function automatic logic context_fenced(logic [BSW_FMSG_W-1:0] fence,
                                          logic [BSW_MISS_W-1:0] miss);
    logic virt;
    logic vmid_match;
    logic asid_match;
    virt = miss[BSW_MISS_VIRT_BIT];
    vmid_match = fence[BSW_FMSG_ALL_VMID_BIT] ||
        (fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == miss[BSW_MISS_VMID_LSB+:BSW_VMID_W]);
    asid_match = fence[BSW_FMSG_GSTAGE_BIT] || !fence[BSW_FMSG_USE_ASID_BIT] ||
        (fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == miss[BSW_MISS_ASID_LSB+:BSW_ASID_W]);
    return !fence[BSW_FMSG_NOP_BIT] && (fence[BSW_FMSG_VIRT_BIT] == virt) && (!virt || vmid_match) &&
        asid_match;
  endfunction

  // Track leaders whose shown result waited through a fence of their context, with the first such fence
  wire [BSW_SEQ_W-1:0] fence_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
  logic [MSHR_ENTRIES-1:0] held_fenced;
  logic [MSHR_ENTRIES-1:0] held_set;
  logic [MSHR_ENTRIES-1:0] held_fenced_q;
  logic [MSHR_ENTRIES-1:0] decided_fenced_q;
  logic [BSW_SEQ_W-1:0] held_seq[MSHR_ENTRIES];
  logic [BSW_SEQ_W-1:0] decided_seq_q[MSHR_ENTRIES];
  logic [2:0] state_q[MSHR_ENTRIES];

  always_comb begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      held_set[i] = sf_finish_valid && walk_rsp_valid && int'(rsp_index) == i && walking[i] &&
          !held_fenced[i] && context_fenced(sf_msg, ent_miss[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_fenced <= '0;
    end else begin
      for (int i = 0; i < MSHR_ENTRIES; i++) begin
        if (held_set[i]) held_fenced[i] <= 1'b1;
        else if (!walking[i]) held_fenced[i] <= 1'b0;
      end
    end
  end

  // Keep what was known in the cycle of each allocation decision, the finish cycle included
  always_ff @(posedge clk) begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (held_set[i]) held_seq[i] <= fence_seq;
      decided_seq_q[i] <= held_fenced[i] ? held_seq[i] : fence_seq;
    end
    decided_fenced_q <= held_fenced | held_set;
    held_fenced_q <= held_fenced;
    state_q <= ent_state;
  end

  // The leader is no longer joinable from the second cycle after the finish, and no miss stamped
  // at or after the fence joins it
  localparam logic [2:0] STATE_JOIN = 3'd3;
  for (genvar i = 0; i < MSHR_ENTRIES; i++) begin : g_held_fenced
    wire [IDX_W-1:0] leader = ent_leader[i];
    wire [BSW_SEQ_W-1:0] joiner_lead = ent_miss[i][BSW_MISS_SEQ_LSB+:BSW_SEQ_W] - decided_seq_q[leader];
    a_held_fenced_mark :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_fenced_q[i] && held_fenced[i] |-> ent_state[i] != STATE_WALK)
    else
      $error(
          "bsw_mshr: entry %0d still joinable two cycles after a fence of its context finished", i
      );
    a_held_fenced_join :
    assert property (@(posedge clk) disable iff (!rst_n)
        ent_state[i] == STATE_JOIN && state_q[i] != STATE_JOIN && decided_fenced_q[leader] |->
        joiner_lead[BSW_SEQ_W-1])
    else
      $error(
          "bsw_mshr: entry %0d, stamped %0d, joined entry %0d after fence %0d finished while its result waited",
          i,
          ent_miss[i][BSW_MISS_SEQ_LSB+:BSW_SEQ_W],
          leader,
          decided_seq_q[leader]
      );
  end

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
  c_held_fenced :
  cover property (@(posedge clk) disable iff (!rst_n) held_fenced != '0);
  c_waiters_woken :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid && walk_rsp_ready && $countones(
      rsp_waiters
  ) > 1);

  /* verilator lint_on SYNCASYNCNET */

endmodule
