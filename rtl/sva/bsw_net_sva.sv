// Network checker
module bsw_net_sva #(
    parameter NUM_L1 = 16,
    parameter NUM_SLICES = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [               NUM_L1-1:0] l1_miss_valid,
    input logic [               NUM_L1-1:0] l1_miss_ready,
    input logic [    NUM_L1*BSW_MISS_W-1:0] l1_miss_msg,
    input logic [           NUM_SLICES-1:0] sl_miss_valid,
    input logic [           NUM_SLICES-1:0] sl_miss_ready,
    input logic [NUM_SLICES*BSW_MISS_W-1:0] sl_miss_msg,
    input logic [           NUM_SLICES-1:0] sl_fill_valid,
    input logic [           NUM_SLICES-1:0] sl_fill_ready,
    input logic [NUM_SLICES*BSW_FILL_W-1:0] sl_fill_msg,
    input logic [               NUM_L1-1:0] l1_fill_valid,
    input logic [    NUM_L1*BSW_FILL_W-1:0] l1_fill_msg,
    input logic [            BSW_SEQ_W-1:0] fence_next_seq,
    input logic [           NUM_SLICES-1:0] fill_pop
);

  `include "bsw_defs.vh"

  localparam SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  // Reference fold of VPN[37:9]
  function automatic [SLICE_W-1:0] home_of(input [BSW_VPN_W-1:0] vpn);
    home_of = '0;
    if (NUM_SLICES > 1) begin
      for (int b = 9; b < BSW_VPN_W; b++) begin
        home_of[(b-9)%SLICE_W] ^= vpn[b];
      end
    end
  endfunction

  // Check reset values from the second cycle of reset. The flops model the asynchronous
  // reset on its edge, and a reset held from time zero has none before the first clock.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) reset_seen <= !rst_n;

  // Nothing moves in reset
  // The checker samples reset as data, beside the design's asynchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_reset_miss :
  assert property (@(posedge clk) !rst_n && reset_seen |-> l1_miss_ready == '0)
  else $error("bsw_net: miss accepted in reset");

  a_reset_fill :
  assert property (@(posedge clk) !rst_n && reset_seen |-> sl_fill_ready == '0)
  else $error("bsw_net: fill accepted in reset");

  /* verilator lint_on SYNCASYNCNET */

  // Check the channels of each L1. Verilator samples $stable of a wire declared in a
  // generate block wrongly, so every $stable below takes the port slice itself.
  for (genvar i = 0; i < NUM_L1; i++) begin : g_l1
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ID and VPN fields are checked here
    wire [BSW_MISS_W-1:0] miss = l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W];
    wire [BSW_FILL_W-1:0] fill = l1_fill_msg[i*BSW_FILL_W+:BSW_FILL_W];
    /* verilator lint_on UNUSEDSIGNAL */

    a_miss_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        l1_miss_valid[i] && !l1_miss_ready[i] |=> l1_miss_valid[i] && $stable(l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W]))
    else $error("bsw_net: L1 %0d dropped or changed a waiting miss", i);

    a_miss_id :
    assert property (@(posedge clk) disable iff (!rst_n)
        l1_miss_valid[i] |-> miss[BSW_MISS_ID_LSB+BSW_SLOT_W+:BSW_L1_IDX_W] == i)
    else $error("bsw_net: L1 %0d sent a miss ID naming another L1", i);

    a_fill_dest :
    assert property (@(posedge clk) disable iff (!rst_n)
        l1_fill_valid[i] |-> fill[BSW_FILL_ID_LSB+BSW_SLOT_W+:BSW_L1_IDX_W] == i)
    else $error("bsw_net: fill delivered to the wrong L1 %0d", i);
  end

  // Check the channels of each slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ID and VPN fields are checked here
    wire [BSW_MISS_W-1:0] miss = sl_miss_msg[s*BSW_MISS_W+:BSW_MISS_W];
    wire [BSW_FILL_W-1:0] fill = sl_fill_msg[s*BSW_FILL_W+:BSW_FILL_W];
    /* verilator lint_on UNUSEDSIGNAL */

    a_miss_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        sl_miss_valid[s] && !sl_miss_ready[s] |=> sl_miss_valid[s] && $stable(sl_miss_msg[s*BSW_MISS_W+:BSW_MISS_W]))
    else $error("bsw_net: miss to slice %0d dropped or changed while waiting", s);

    a_miss_home :
    assert property (@(posedge clk) disable iff (!rst_n)
        sl_miss_valid[s] |-> home_of(miss[BSW_MISS_VPN_LSB+:BSW_VPN_W]) == s)
    else $error("bsw_net: miss sent to slice %0d is not homed there", s);

    a_fill_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        sl_fill_valid[s] && !sl_fill_ready[s] |=> sl_fill_valid[s] && $stable(sl_fill_msg[s*BSW_FILL_W+:BSW_FILL_W]))
    else $error("bsw_net: slice %0d dropped or changed a waiting fill", s);

    // The slice compares the stamp with its fence count in half the sequence space
    a_miss_age :
    assert property (@(posedge clk) disable iff (!rst_n)
        sl_miss_valid[s] && sl_miss_ready[s] |->
        BSW_SEQ_W'(fence_next_seq - 1'b1 - miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W]) < (1 << (BSW_SEQ_W - 1)))
    else $error("bsw_net: miss to slice %0d stamped %0d, fences up to %0d broadcast", s,
                miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W], BSW_SEQ_W'(fence_next_seq - 1'b1));

    a_fill_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        sl_fill_valid[s] |-> int'(fill[BSW_FILL_ID_LSB+BSW_SLOT_W+:BSW_L1_IDX_W]) < NUM_L1)
    else $error("bsw_net: slice %0d sent a fill to a missing L1", s);
  end

  // Check each slice's fill buffer
  // The buffers are generate blocks of the network, reached from the bound checker by name.
  logic fill_started_q;
  logic [2*NUM_SLICES-1:0] fill_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_started_q <= 1'b0;
    else fill_started_q <= 1'b1;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_buffer
    wire [1:0] held = g_fill_buf[s].net_fill_buf_valid_q;
    int unsigned wait_q;

    assign fill_held[2*s+:2] = held;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_q <= 0;
      else if (!(|held) || fill_pop[s]) wait_q <= 0;
      else wait_q <= wait_q + 1;
    end

    a_fill_ready_reset :
    assert property (@(posedge clk) disable iff (!rst_n) !fill_started_q |-> !sl_fill_ready[s])
    else $error("bsw_net: slice %0d fill ready high in the first cycle after reset", s);

    a_fill_ready_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_started_q |-> sl_fill_ready[s] == !(&held))
    else $error("bsw_net: slice %0d fill ready %0d, buffer %b", s, sl_fill_ready[s], held);

    // A head loses its L1's round robin at most once to each other slice
    a_fill_head_wait :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q < NUM_SLICES)
    else $error("bsw_net: slice %0d fill buffer head waited %0d cycles", s, wait_q);
  end

  // Count misses and fills through the network
  int unsigned miss_in;
  int unsigned miss_out;
  int unsigned fill_in;
  int unsigned fill_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_in  <= 0;
      miss_out <= 0;
      fill_in  <= 0;
      fill_out <= 0;
    end else begin
      miss_in  <= miss_in + $countones(l1_miss_valid & l1_miss_ready);
      miss_out <= miss_out + $countones(sl_miss_valid & sl_miss_ready);
      fill_in  <= fill_in + $countones(sl_fill_valid & sl_fill_ready);
      fill_out <= fill_out + $countones(l1_fill_valid);
    end
  end

  // Each slice buffer holds two misses and each skid register one. A fill waits in its slice's
  // fill buffer and then spends one cycle in a fill register.
  a_miss_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_in - miss_out <= 2 * NUM_SLICES + NUM_L1)
  else $error("bsw_net: misses lost or invented");

  a_fill_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_out + $countones(l1_fill_valid) + $countones(fill_held) == fill_in)
  else $error("bsw_net: fills lost or invented");

endmodule
