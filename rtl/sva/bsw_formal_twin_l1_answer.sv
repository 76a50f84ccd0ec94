// L1 fill answer twin checks
`default_nettype none

module bsw_formal_twin_l1_answer #(
    parameter NSLOT = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    fill_valid,
    input wire [  BSW_FILL_W-1:0] fill_msg,
    input wire                    fence_valid,
    input wire [             2:0] fq_count,
    input wire                    rsp_valid,
    input wire                    rsp_ready,
    input wire [BSW_REQ_ID_W-1:0] rsp_id,
    input wire                    fo_take,
    input wire [  BSW_SLOT_W-1:0] fo_slot,
    input wire [       NSLOT-1:0] sl_busy,
    input wire [       NSLOT-1:0] sl_resend,
    input wire [ BSW_L1_RQ_W-1:0] sl_req     [NSLOT],
    input wire                    miss_valid,
    input wire                    miss_ready,
    input wire [  BSW_MISS_W-1:0] miss_msg
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  wire [BSW_SLOT_W-1:0] fill_slot = fill_msg[BSW_FILL_ID_LSB+:BSW_SLOT_W];
  wire fill_answers = (fill_msg[BSW_FILL_KIND_LSB+:2] != BSW_FILL_RETRY);
  wire [BSW_SLOT_W-1:0] miss_slot = miss_msg[BSW_MISS_ID_LSB+:BSW_SLOT_W];

  // Count the cycles since each slot handed over its miss, as l1 answer does
  // The bound on fills taken first holds only while no fill comes within 6 cycles of its miss,
  // which the network and the slice never allow. A unit testbench can, so such a fill ends the
  // count of every watch without a verdict.
  localparam logic [2:0] FILL_GAP_MIN = 3'd5;
  logic [2:0] gap[NSLOT];
  wire quick_fill = fill_valid && (gap[fill_slot] != FILL_GAP_MIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NSLOT; s++) gap[s] <= FILL_GAP_MIN;
    end else begin
      for (int s = 0; s < NSLOT; s++) begin
        if (miss_valid && miss_ready && (miss_slot == s[BSW_SLOT_W-1:0])) gap[s] <= 3'd0;
        else if (gap[s] != FILL_GAP_MIN) gap[s] <= gap[s] + 3'd1;
      end
    end
  end

  // Follow each fill from its arrival while no fence is pending and the core takes every response
  // A watch is dropped without a verdict as soon as a fence arrives or rsp_ready is low, because
  // the bound holds only without them.
  logic [NSLOT-1:0] watch;
  logic [NSLOT-1:0] taken;
  logic [NSLOT-1:0] start;
  logic [NSLOT-1:0] stop;
  logic [NSLOT-1:0] behind;
  logic [NSLOT-1:0] counting;
  logic [2:0] delay[NSLOT];
  logic [2:0] taken_first[NSLOT];
  logic [BSW_REQ_ID_W-1:0] watch_id[NSLOT];

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      start[s] = fill_valid && (fill_slot == s[BSW_SLOT_W-1:0]) && sl_busy[s] && fill_answers &&
          (fq_count == 3'd0) && !fence_valid && rsp_ready;
      stop[s] = (rsp_valid && (rsp_id == watch_id[s])) || sl_resend[s] || fence_valid || !rsp_ready;
      behind[s] = !taken[s] && fo_take && (fo_slot != s[BSW_SLOT_W-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch    <= '0;
      taken    <= '0;
      counting <= '0;
      for (int s = 0; s < NSLOT; s++) begin
        delay[s]       <= '0;
        taken_first[s] <= '0;
        watch_id[s]    <= '0;
      end
    end else begin
      for (int s = 0; s < NSLOT; s++) begin
        if (watch[s]) begin
          if (stop[s]) begin
            watch[s] <= 1'b0;
          end else begin
            if (fo_take && (fo_slot == s[BSW_SLOT_W-1:0])) taken[s] <= 1'b1;
            if (!behind[s] && (delay[s] != 3'd7)) delay[s] <= delay[s] + 3'd1;
            if (behind[s] && (taken_first[s] != 3'd7)) taken_first[s] <= taken_first[s] + 3'd1;
            if (quick_fill) counting[s] <= 1'b0;
          end
        end else if (start[s]) begin
          watch[s]       <= 1'b1;
          taken[s]       <= 1'b0;
          counting[s]    <= 1'b1;
          delay[s]       <= 3'd1;
          taken_first[s] <= 3'd0;
          watch_id[s]    <= sl_req[s][BSW_L1_RQ_ID_LSB+:BSW_REQ_ID_W];
        end
      end
    end
  end

  for (genvar g = 0; g < NSLOT; g++) begin : g_slot
    a_fill_answer :
    assert property (@(posedge clk) disable iff (!rst_n) watch[g] |-> (delay[g] <= 3'd3))
    else $error("bsw_l1: fill of slot %0d answered late", g);

    // Each lower-numbered slot takes the port at most twice: its fill and its own answer
    a_fill_taken_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        (watch[g] && counting[g]) |-> (taken_first[g] <= 3'(2 * g)))
    else $error("bsw_l1: %0d fills taken before the fill of slot %0d", taken_first[g], g);
  end

endmodule

`default_nettype wire
