// Page-table entry check
`default_nettype none

module bsw_walk_pte (
    input  wire [           63:0] pte_data,
    input  wire [BSW_LEVEL_W-1:0] pte_level,
    input  wire                   pte_gstage,
    input  wire                   pte_implicit,
    input  wire                   pte_implicit_write,
    input  wire                   pte_pbmte,
    input  wire                   pte_s1_adue,
    input  wire                   pte_s2_adue,
    input  wire [  BSW_ACC_W-1:0] pte_acc,
    input  wire [ BSW_PRIV_W-1:0] pte_priv,
    input  wire                   pte_virt,
    input  wire                   pte_sum,
    input  wire                   pte_mxr,
    input  wire                   pte_vsum,
    input  wire                   pte_vmxr,
    input  wire                   pte_hlvx,
    output wire                   pte_fault,
    output wire                   pte_update,
    output wire                   pte_set_d,
    output wire                   pte_leaf,
    output wire [ BSW_SIZE_W-1:0] pte_size,
    output wire [  BSW_PPN_W-1:0] pte_ppn
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  wire                  pte_v = pte_data[BSW_PTE_V_BIT];
  wire                  pte_r = pte_data[BSW_PTE_R_BIT];
  wire                  pte_w = pte_data[BSW_PTE_W_BIT];
  wire                  pte_x = pte_data[BSW_PTE_X_BIT];
  wire                  pte_u = pte_data[BSW_PTE_U_BIT];
  wire                  pte_a = pte_data[BSW_PTE_A_BIT];
  wire                  pte_d = pte_data[BSW_PTE_D_BIT];
  wire                  pte_n = pte_data[BSW_PTE_N_BIT];
  wire [BSW_PBMT_W-1:0] pte_pbmt = pte_data[BSW_PTE_PBMT_LSB+:BSW_PBMT_W];

  assign pte_ppn  = pte_data[BSW_PTE_PPN_LSB+:BSW_PPN_W];
  assign pte_leaf = pte_r || pte_x;

  // Encoding rules
  wire pte_invalid = !pte_v || (!pte_r && pte_w);
  wire pte_reserved = |pte_data[BSW_PTE_RSVD_LSB+:BSW_PTE_RSVD_W];
  wire pte_pbmt_bad = (pte_pbmt == 2'd3) || ((pte_pbmt != BSW_PBMT_PMA) && !pte_pbmte);
  wire pte_pointer_bad = !pte_leaf && (pte_d || pte_a || pte_u || pte_n || (pte_pbmt != BSW_PBMT_PMA));
  wire pte_pointer_last = !pte_leaf && (pte_level == 2'd0);
  wire pte_napot_bad = pte_leaf && pte_n && ((pte_level != 2'd0) || (pte_ppn[3:0] != 4'b1000));

  // Superpage alignment
  reg pte_misaligned;
  always @(*) begin
    case (pte_level)
      2'd0: pte_misaligned = 1'b0;
      2'd1: pte_misaligned = |pte_ppn[8:0];
      2'd2: pte_misaligned = |pte_ppn[17:0];
      default: pte_misaligned = |pte_ppn[26:0];
    endcase
  end

  // Leaf size
  reg [BSW_SIZE_W-1:0] pte_size_level;
  always @(*) begin
    case (pte_level)
      2'd0: pte_size_level = pte_n ? BSW_SIZE_64K : BSW_SIZE_4K;
      2'd1: pte_size_level = BSW_SIZE_2M;
      2'd2: pte_size_level = BSW_SIZE_1G;
      default: pte_size_level = BSW_SIZE_512G;
    endcase
  end
  assign pte_size = pte_size_level;

  // Access as checked here
  wire [BSW_ACC_W-1:0] pte_check_acc = pte_implicit ? (pte_implicit_write ? BSW_ACC_WRITE : BSW_ACC_READ) : pte_acc;

  // Permission check before any A/D decision
  wire pte_s1_deny;
  wire pte_s2_deny;
  wire pte_s1_update;
  wire pte_s2_update;
  // The engine encodes causes from the original access type, since an implicit check here is a load
  /* verilator lint_off UNUSEDSIGNAL */
  wire pte_qualify;
  wire [BSW_CAUSE_W-1:0] pte_cause_page;
  wire [BSW_CAUSE_W-1:0] pte_cause_guest;
  wire [BSW_CAUSE_W-1:0] pte_cause_access;
  /* verilator lint_on UNUSEDSIGNAL */

  // An implicit G-stage access reads a VS-stage PTE, or writes it for an A/D update, as a user access.
  // MXR applies to explicit loads only, so the implicit read of a VS-stage PTE needs R.
  bsw_chk u_chk (
      .chk_acc         (pte_check_acc),
      .chk_priv        (pte_implicit ? BSW_PRIV_U : pte_priv),
      .chk_virt        (pte_virt),
      .chk_sum         (pte_sum),
      .chk_mxr         (pte_mxr && !pte_implicit),
      .chk_vsum        (pte_vsum),
      .chk_vmxr        (pte_vmxr),
      .chk_hlvx        (pte_hlvx && !pte_implicit),
      .chk_s1_on       (!pte_gstage),
      .chk_s2_on       (pte_gstage),
      .chk_s1_adue     (pte_s1_adue),
      .chk_s2_adue     (pte_s2_adue),
      .chk_s1_r        (pte_gstage || pte_r),
      .chk_s1_w        (pte_gstage || pte_w),
      .chk_s1_x        (pte_gstage || pte_x),
      .chk_s1_u        (pte_gstage ? (pte_priv == BSW_PRIV_U) : pte_u),
      .chk_s1_a        (pte_gstage || pte_a),
      .chk_s1_d        (pte_gstage || pte_d),
      .chk_s2_r        (!pte_gstage || pte_r),
      .chk_s2_w        (!pte_gstage || pte_w),
      .chk_s2_x        (!pte_gstage || pte_x),
      .chk_s2_u        (!pte_gstage || pte_u),
      .chk_s2_a        (!pte_gstage || pte_a),
      .chk_s2_d        (!pte_gstage || pte_d),
      .chk_s1_deny     (pte_s1_deny),
      .chk_s2_deny     (pte_s2_deny),
      .chk_s1_update   (pte_s1_update),
      .chk_s2_update   (pte_s2_update),
      .chk_qualify     (pte_qualify),
      .chk_cause_page  (pte_cause_page),
      .chk_cause_guest (pte_cause_guest),
      .chk_cause_access(pte_cause_access)
  );

  // Stage result
  wire pte_deny = pte_gstage ? pte_s2_deny : pte_s1_deny;
  wire pte_stage_update = pte_gstage ? pte_s2_update : pte_s1_update;

  assign pte_fault = pte_invalid || pte_reserved || pte_pbmt_bad || pte_pointer_bad ||
      pte_pointer_last || pte_napot_bad || (pte_leaf && (pte_misaligned || pte_deny));

  // Update only a leaf that passes every check
  assign pte_update = pte_leaf && !pte_fault && pte_stage_update;
  assign pte_set_d = (pte_check_acc == BSW_ACC_WRITE);

endmodule

`default_nettype wire
