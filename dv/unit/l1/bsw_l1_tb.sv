// L1 unit testbench top
`default_nettype none

// One L1 with its inputs held in variables that the test writes
module bsw_l1_tb_port #(
    parameter ENTRIES = 8,
    parameter L1_INDEX = 5,
    parameter HART_INDEX = 2,
    parameter NUM_SLICES = 4
) (
    input wire clk
);

  `include "bsw_defs.vh"

  logic                     rst_n;
  logic                     req_valid;
  wire                      req_ready;
  logic [ BSW_REQ_ID_W-1:0] req_id;
  logic [     BSW_VA_W-1:0] req_va;
  logic [   BSW_PRIV_W-1:0] req_priv;
  logic [    BSW_ACC_W-1:0] req_acc;
  logic                     req_virt;
  logic                     req_sum;
  logic                     req_mxr;
  logic                     req_vsum;
  logic                     req_vmxr;
  logic                     req_hlv;
  logic                     req_hlvx;
  wire                      rsp_valid;
  logic                     rsp_ready;
  wire  [ BSW_REQ_ID_W-1:0] rsp_id;
  wire  [     BSW_PA_W-1:0] rsp_pa;
  wire  [   BSW_PBMT_W-1:0] rsp_pbmt;
  wire                      rsp_fault;
  wire  [  BSW_CAUSE_W-1:0] rsp_cause;
  wire  [    BSW_GPA_W-1:0] rsp_gpa;
  wire                      rsp_implicit;
  wire                      rsp_implicit_write;
  logic                     ctx_valid;
  wire                      ctx_ready;
  logic [BSW_CTX_SEL_W-1:0] ctx_sel;
  logic [     BSW_XLEN-1:0] ctx_data;
  logic [  BSW_SPACE_W-1:0] space;
  wire                      miss_valid;
  logic                     miss_ready;
  wire  [   BSW_MISS_W-1:0] miss_msg;
  logic                     fill_valid;
  logic [   BSW_FILL_W-1:0] fill_msg;
  logic                     fence_valid;
  logic [   BSW_FMSG_W-1:0] fence_msg;
  wire                      fence_ack;
  wire                      starve;

  // Hold the clock of the L1 low until reset has been asserted
  // The simulator starts clk from a random value and can take it as a rising edge at time 0, before
  // any reset, so the bound checkers would sample random state.
  logic                     clk_run = 1'b0;
  wire                      dut_clk = clk && clk_run;

  always @(negedge clk) begin
    if (!rst_n) clk_run <= 1'b1;
  end

  bsw_l1 #(
      .ENTRIES   (ENTRIES),
      .L1_INDEX  (L1_INDEX),
      .HART_INDEX(HART_INDEX),
      .NUM_SLICES(NUM_SLICES)
  ) u_l1 (
      .clk               (dut_clk),
      .rst_n             (rst_n),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_id            (req_id),
      .req_va            (req_va),
      .req_priv          (req_priv),
      .req_acc           (req_acc),
      .req_virt          (req_virt),
      .req_sum           (req_sum),
      .req_mxr           (req_mxr),
      .req_vsum          (req_vsum),
      .req_vmxr          (req_vmxr),
      .req_hlv           (req_hlv),
      .req_hlvx          (req_hlvx),
      .rsp_valid         (rsp_valid),
      .rsp_ready         (rsp_ready),
      .rsp_id            (rsp_id),
      .rsp_pa            (rsp_pa),
      .rsp_pbmt          (rsp_pbmt),
      .rsp_fault         (rsp_fault),
      .rsp_cause         (rsp_cause),
      .rsp_gpa           (rsp_gpa),
      .rsp_implicit      (rsp_implicit),
      .rsp_implicit_write(rsp_implicit_write),
      .ctx_valid         (ctx_valid),
      .ctx_ready         (ctx_ready),
      .ctx_sel           (ctx_sel),
      .ctx_data          (ctx_data),
      .space             (space),
      .miss_valid        (miss_valid),
      .miss_ready        (miss_ready),
      .miss_msg          (miss_msg),
      .fill_valid        (fill_valid),
      .fill_msg          (fill_msg),
      .fence_valid       (fence_valid),
      .fence_msg         (fence_msg),
      .fence_ack         (fence_ack),
      .starve            (starve)
  );

endmodule

// The permission check with its inputs held in variables
module bsw_chk_tb_port;

  logic [1:0] chk_acc;
  logic [1:0] chk_priv;
  logic       chk_virt;
  logic       chk_sum;
  logic       chk_mxr;
  logic       chk_vsum;
  logic       chk_vmxr;
  logic       chk_hlvx;
  logic       chk_s1_on;
  logic       chk_s2_on;
  logic       chk_s1_adue;
  logic       chk_s2_adue;
  logic       chk_s1_r;
  logic       chk_s1_w;
  logic       chk_s1_x;
  logic       chk_s1_u;
  logic       chk_s1_a;
  logic       chk_s1_d;
  logic       chk_s2_r;
  logic       chk_s2_w;
  logic       chk_s2_x;
  logic       chk_s2_u;
  logic       chk_s2_a;
  logic       chk_s2_d;
  wire        chk_s1_deny;
  wire        chk_s2_deny;
  wire        chk_s1_update;
  wire        chk_s2_update;
  wire        chk_qualify;
  wire  [4:0] chk_cause_page;
  wire  [4:0] chk_cause_guest;
  wire  [4:0] chk_cause_access;

  bsw_chk u_chk (
      .chk_acc         (chk_acc),
      .chk_priv        (chk_priv),
      .chk_virt        (chk_virt),
      .chk_sum         (chk_sum),
      .chk_mxr         (chk_mxr),
      .chk_vsum        (chk_vsum),
      .chk_vmxr        (chk_vmxr),
      .chk_hlvx        (chk_hlvx),
      .chk_s1_on       (chk_s1_on),
      .chk_s2_on       (chk_s2_on),
      .chk_s1_adue     (chk_s1_adue),
      .chk_s2_adue     (chk_s2_adue),
      .chk_s1_r        (chk_s1_r),
      .chk_s1_w        (chk_s1_w),
      .chk_s1_x        (chk_s1_x),
      .chk_s1_u        (chk_s1_u),
      .chk_s1_a        (chk_s1_a),
      .chk_s1_d        (chk_s1_d),
      .chk_s2_r        (chk_s2_r),
      .chk_s2_w        (chk_s2_w),
      .chk_s2_x        (chk_s2_x),
      .chk_s2_u        (chk_s2_u),
      .chk_s2_a        (chk_s2_a),
      .chk_s2_d        (chk_s2_d),
      .chk_s1_deny     (chk_s1_deny),
      .chk_s2_deny     (chk_s2_deny),
      .chk_s1_update   (chk_s1_update),
      .chk_s2_update   (chk_s2_update),
      .chk_qualify     (chk_qualify),
      .chk_cause_page  (chk_cause_page),
      .chk_cause_guest (chk_cause_guest),
      .chk_cause_access(chk_cause_access)
  );

endmodule

// A reduced L1, a DTLB-size L1 and the permission check in one build
module bsw_l1_tb #(
    parameter SMALL_ENTRIES = 8,
    parameter LARGE_ENTRIES = 48
) (
    input wire clk
);

  // Fold the reduced L1's home slice for two slices and the DTLB's for four
  bsw_l1_tb_port #(
      .ENTRIES   (SMALL_ENTRIES),
      .NUM_SLICES(2)
  ) u_small (
      .clk(clk)
  );

  bsw_l1_tb_port #(
      .ENTRIES   (LARGE_ENTRIES),
      .NUM_SLICES(4)
  ) u_large (
      .clk(clk)
  );

  bsw_chk_tb_port u_chk_port ();

endmodule

`default_nettype wire
