// Slice pipeline testbench top
`default_nettype none

module bsw_slice_unit_tb #(
    parameter L2_ROWS = 16,
    parameter L2_WAYS = 4,
    parameter L2_CAM = 8,
    parameter MSHR_ENTRIES = 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  miss_valid,
    output wire                  miss_ready,
    input  wire [BSW_MISS_W-1:0] miss_msg,
    output wire                  fill_valid,
    input  wire                  fill_ready,
    output wire [BSW_FILL_W-1:0] fill_msg,
    input  wire                  fence_valid,
    input  wire [BSW_FMSG_W-1:0] fence_msg,
    output wire                  fence_ack,
    output wire                  sf_start_valid,
    output wire                  sf_finish_valid,
    output wire [BSW_FMSG_W-1:0] sf_msg,
    output wire [ BSW_SEQ_W-1:0] sf_seq,
    output wire                  walk_req_valid,
    input  wire                  walk_req_ready,
    output wire [BSW_WREQ_W-1:0] walk_req_msg,
    input  wire                  walk_rsp_valid,
    output wire                  walk_rsp_ready,
    input  wire [BSW_WRSP_W-1:0] walk_rsp_msg,
    output wire                  cnt_l2_hit,
    output wire                  cnt_l2_miss,
    output wire                  aged
);

  `include "bsw_defs.vh"

  wire                        mshr_look_valid;
  wire [      BSW_MISS_W-1:0] mshr_look_msg;
  wire                        mshr_alloc_valid;
  wire                        mshr_alloc_ready;
  wire [BSW_MSHR_COUNT_W-1:0] mshr_free_count;
  wire                        mshr_fill_valid;
  wire                        mshr_fill_ready;
  wire [      BSW_FILL_W-1:0] mshr_fill_msg;
  wire [      BSW_MISS_W-1:0] mshr_fill_miss;
  wire                        mshr_rsp_valid;
  wire                        mshr_rsp_ready;
  wire [      BSW_FILL_W-1:0] mshr_rsp_msg;
  wire                        l2_aged;
  wire                        mshr_aged;

  // Hold the clock of the slice low until reset has been asserted
  // The simulator starts clk from a random value and can take it as a rising edge at time 0, before
  // any reset, so the bound checkers would sample random state.
  reg                         clk_run = 1'b0;
  wire                        dut_clk = clk && clk_run;

  always @(negedge clk) begin
    if (!rst_n) clk_run <= 1'b1;
  end

  bsw_l2 #(
      .L2_ROWS(L2_ROWS),
      .L2_WAYS(L2_WAYS),
      .L2_CAM (L2_CAM)
  ) u_l2 (
      .clk             (dut_clk),
      .rst_n           (rst_n),
      .miss_valid      (miss_valid),
      .miss_ready      (miss_ready),
      .miss_msg        (miss_msg),
      .fill_valid      (fill_valid),
      .fill_ready      (fill_ready),
      .fill_msg        (fill_msg),
      .fence_valid     (fence_valid),
      .fence_msg       (fence_msg),
      .fence_ack       (fence_ack),
      .sf_start_valid  (sf_start_valid),
      .sf_finish_valid (sf_finish_valid),
      .sf_msg          (sf_msg),
      .sf_seq          (sf_seq),
      .mshr_look_valid (mshr_look_valid),
      .mshr_look_msg   (mshr_look_msg),
      .mshr_alloc_valid(mshr_alloc_valid),
      .mshr_alloc_ready(mshr_alloc_ready),
      .mshr_free_count (mshr_free_count),
      .mshr_fill_valid (mshr_fill_valid),
      .mshr_fill_ready (mshr_fill_ready),
      .mshr_fill_msg   (mshr_fill_msg),
      .mshr_fill_miss  (mshr_fill_miss),
      .mshr_rsp_valid  (mshr_rsp_valid),
      .mshr_rsp_ready  (mshr_rsp_ready),
      .mshr_rsp_msg    (mshr_rsp_msg),
      .cnt_l2_hit      (cnt_l2_hit),
      .cnt_l2_miss     (cnt_l2_miss),
      .l2_aged         (l2_aged)
  );

  bsw_mshr #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_mshr (
      .clk             (dut_clk),
      .rst_n           (rst_n),
      .mshr_look_valid (mshr_look_valid),
      .mshr_look_msg   (mshr_look_msg),
      .mshr_alloc_valid(mshr_alloc_valid),
      .mshr_alloc_ready(mshr_alloc_ready),
      .mshr_free_count (mshr_free_count),
      .mshr_fill_valid (mshr_fill_valid),
      .mshr_fill_ready (mshr_fill_ready),
      .mshr_fill_msg   (mshr_fill_msg),
      .mshr_fill_miss  (mshr_fill_miss),
      .mshr_rsp_valid  (mshr_rsp_valid),
      .mshr_rsp_ready  (mshr_rsp_ready),
      .mshr_rsp_msg    (mshr_rsp_msg),
      .walk_req_valid  (walk_req_valid),
      .walk_req_ready  (walk_req_ready),
      .walk_req_msg    (walk_req_msg),
      .walk_rsp_valid  (walk_rsp_valid),
      .walk_rsp_ready  (walk_rsp_ready),
      .walk_rsp_msg    (walk_rsp_msg),
      .sf_finish_valid (sf_finish_valid),
      .sf_msg          (sf_msg),
      .sf_seq          (sf_seq),
      .mshr_aged       (mshr_aged)
  );

  // Report aged stamps as bsw_slice does, without the walk unit, which the testbench models
  assign aged = l2_aged || mshr_aged;

endmodule

`default_nettype wire
