// L1 fence queue, count, history and acknowledgment
`default_nettype none

module bsw_l1_fence #(
    parameter HART_INDEX = 0
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    fence_valid,
    input  wire [                  BSW_FMSG_W-1:0] fence_msg,
    output wire                                    fence_ack,
    output wire                                    fq_valid,
    output wire [                  BSW_FMSG_W-1:0] fq_msg,
    output wire                                    fq_applied,
    input  wire                                    fq_take,
    input  wire [          BSW_L1_RSP_COUNT_W-1:0] fq_target,
    input  wire [          BSW_L1_RSP_COUNT_W-1:0] rsp_pop_count,
    output wire [                   BSW_SEQ_W-1:0] fc_count,
    output wire [           BSW_L1_SEQ_HIGH_W-1:0] fc_high_prev,
    output wire [           BSW_L1_SEQ_HIGH_W-1:0] fc_high_next,
    output wire [BSW_FENCE_HIST*BSW_L1_HIST_W-1:0] fc_hist
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  integer i;

  // Queue every broadcast fence
  wire fq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // The full flags and counts are read only by the bound checker.
  wire fq_full;
  wire [2:0] fq_count;
  wire aq_full;
  wire [2:0] aq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bsw_fifo #(
      .WIDTH(BSW_FMSG_W),
      .DEPTH(BSW_L1_FENCE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fence_valid),
      .push_data(fence_msg),
      .full     (fq_full),
      .pop      (fq_take),
      .pop_data (fq_msg),
      .empty    (fq_empty),
      .count    (fq_count)
  );

  assign fq_valid = !fq_empty;

  // Decide the scope at this L1
  wire fq_scope = fq_msg[BSW_FMSG_BCAST_BIT] ||
      (fq_msg[BSW_FMSG_HART_LSB+:BSW_HART_W] == HART_INDEX[BSW_HART_W-1:0]);

  assign fq_applied = fq_scope && !fq_msg[BSW_FMSG_NOP_BIT];

  // Keep the count and the filter history
  // The high part of the count is also kept minus one and plus one, so that the fill judgement
  // needs no carry chain behind fill_msg.
  reg [BSW_SEQ_W-1:0] fc_count_q;
  reg [BSW_L1_SEQ_HIGH_W-1:0] fc_high_prev_q;
  reg [BSW_L1_SEQ_HIGH_W-1:0] fc_high_next_q;
  reg [BSW_L1_HIST_W-1:0] fc_hist_q[0:BSW_FENCE_HIST-1];

  wire [BSW_L1_SEQ_HIGH_W-1:0] fq_high =
      fq_msg[BSW_FMSG_SEQ_LSB+BSW_L1_SEQ_LOW_W+:BSW_L1_SEQ_HIGH_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_count_q     <= {BSW_SEQ_W{1'b0}};
      fc_high_prev_q <= {BSW_L1_SEQ_HIGH_W{1'b1}};
      fc_high_next_q <= {{(BSW_L1_SEQ_HIGH_W - 1) {1'b0}}, 1'b1};
      for (i = 0; i < BSW_FENCE_HIST; i = i + 1) begin
        fc_hist_q[i] <= {BSW_L1_HIST_W{1'b0}};
      end
    end else if (fq_take) begin
      fc_count_q     <= fq_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      fc_high_prev_q <= fq_high - 1'b1;
      fc_high_next_q <= fq_high + 1'b1;
      fc_hist_q[0]   <= {fq_applied, fq_msg};
      for (i = 1; i < BSW_FENCE_HIST; i = i + 1) begin
        fc_hist_q[i] <= fc_hist_q[i-1];
      end
    end
  end

  assign fc_count     = fc_count_q;
  assign fc_high_prev = fc_high_prev_q;
  assign fc_high_next = fc_high_next_q;

  genvar g;
  generate
    for (g = 0; g < BSW_FENCE_HIST; g = g + 1) begin : g_hist
      assign fc_hist[g*BSW_L1_HIST_W+:BSW_L1_HIST_W] = fc_hist_q[g];
    end
  endgenerate

  // Hold each applied fence until the responses computed before it have been taken
  wire                          aq_empty;
  wire [BSW_L1_RSP_COUNT_W-1:0] aq_target;
  wire [BSW_L1_RSP_COUNT_W-1:0] aq_distance = rsp_pop_count - aq_target;
  wire                          aq_done = !aq_empty && !aq_distance[BSW_L1_RSP_COUNT_W-1];

  bsw_fifo #(
      .WIDTH(BSW_L1_RSP_COUNT_W),
      .DEPTH(BSW_L1_FENCE_DEPTH)
  ) u_ackq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fq_take),
      .push_data(fq_target),
      .full     (aq_full),
      .pop      (aq_done),
      .pop_data (aq_target),
      .empty    (aq_empty),
      .count    (aq_count)
  );

  // Pulse the acknowledgment
  reg fc_ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_ack_q <= 1'b0;
    end else begin
      fc_ack_q <= aq_done;
    end
  end

  assign fence_ack = fc_ack_q;

endmodule

`default_nettype wire
