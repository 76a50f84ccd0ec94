// Network testbench top
`default_nettype none

module bsw_net_unit_tb #(
    parameter NUM_L1 = 16,
    parameter NUM_SLICES = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [               NUM_L1-1:0] l1_miss_valid,
    output wire [               NUM_L1-1:0] l1_miss_ready,
    input  wire [    NUM_L1*BSW_MISS_W-1:0] l1_miss_msg,
    output wire [           NUM_SLICES-1:0] sl_miss_valid,
    input  wire [           NUM_SLICES-1:0] sl_miss_ready,
    output wire [NUM_SLICES*BSW_MISS_W-1:0] sl_miss_msg,
    input  wire [           NUM_SLICES-1:0] sl_fill_valid,
    output wire [           NUM_SLICES-1:0] sl_fill_ready,
    input  wire [NUM_SLICES*BSW_FILL_W-1:0] sl_fill_msg,
    output wire [               NUM_L1-1:0] l1_fill_valid,
    output wire [    NUM_L1*BSW_FILL_W-1:0] l1_fill_msg,
    input  wire                             fence_valid,
    input  wire [           BSW_FMSG_W-1:0] fence_msg,
    input  wire [            BSW_SEQ_W-1:0] fence_next_seq,
    output wire                             miss_aged
);

  `include "bsw_defs.vh"

  // Hold the clock of the network low until reset has been asserted
  // The simulator starts clk from a random value and can take it as a rising edge at time 0, before
  // any reset, so the bound checkers would sample random state.
  reg  clk_run = 1'b0;
  wire dut_clk = clk && clk_run;

  always @(negedge clk) begin
    if (!rst_n) clk_run <= 1'b1;
  end

  bsw_net #(
      .NUM_L1    (NUM_L1),
      .NUM_SLICES(NUM_SLICES)
  ) u_net (
      .clk           (dut_clk),
      .rst_n         (rst_n),
      .l1_miss_valid (l1_miss_valid),
      .l1_miss_ready (l1_miss_ready),
      .l1_miss_msg   (l1_miss_msg),
      .sl_miss_valid (sl_miss_valid),
      .sl_miss_ready (sl_miss_ready),
      .sl_miss_msg   (sl_miss_msg),
      .sl_fill_valid (sl_fill_valid),
      .sl_fill_ready (sl_fill_ready),
      .sl_fill_msg   (sl_fill_msg),
      .l1_fill_valid (l1_fill_valid),
      .l1_fill_msg   (l1_fill_msg),
      .fence_next_seq(fence_next_seq),
      .miss_aged     (miss_aged)
  );

endmodule

`default_nettype wire
