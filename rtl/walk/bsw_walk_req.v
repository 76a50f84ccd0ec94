// Walk request register
`default_nettype none

module bsw_walk_req (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       req_load,
    input  wire [     BSW_WREQ_W-1:0] req_msg,
    input  wire [      BSW_VPN_W-1:0] req_target_vpn,
    output reg  [BSW_WREQ_MSHR_W-1:0] req_mshr,
    output reg  [      BSW_VPN_W-1:0] req_vpn,
    output reg  [      BSW_ACC_W-1:0] req_acc,
    output reg  [     BSW_PRIV_W-1:0] req_priv,
    output reg                        req_virt,
    output reg                        req_sum,
    output reg                        req_mxr,
    output reg                        req_vsum,
    output reg                        req_vmxr,
    output reg                        req_hlvx,
    output reg  [     BSW_MODE_W-1:0] req_s1_mode,
    output reg  [      BSW_PPN_W-1:0] req_s1_root,
    output reg  [     BSW_ASID_W-1:0] req_asid,
    output reg  [     BSW_MODE_W-1:0] req_s2_mode,
    output reg  [      BSW_PPN_W-1:0] req_s2_root,
    output reg  [     BSW_VMID_W-1:0] req_vmid,
    output reg                        req_s1_pbmte,
    output reg                        req_s2_pbmte,
    output reg                        req_s1_adue,
    output reg                        req_s2_adue,
    output wire [  BSW_PWC_KEY_W-1:0] req_key,
    output wire [  BSW_PWC_KEY_W-1:0] req_gkey,
    output reg  [    BSW_CAUSE_W-1:0] req_cause_page,
    output reg  [    BSW_CAUSE_W-1:0] req_cause_guest,
    output reg  [    BSW_CAUSE_W-1:0] req_cause_access
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  reg  [BSW_SPACE_W-1:0] req_space;
  wire [ BSW_MISS_W-1:0] miss = req_msg[BSW_WREQ_MISS_LSB+:BSW_MISS_W];

  // Take the request at dispatch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_mshr <= {BSW_WREQ_MSHR_W{1'b0}};
      req_vpn <= {BSW_VPN_W{1'b0}};
      req_acc <= BSW_ACC_READ;
      req_priv <= BSW_PRIV_U;
      req_virt <= 1'b0;
      req_sum <= 1'b0;
      req_mxr <= 1'b0;
      req_vsum <= 1'b0;
      req_vmxr <= 1'b0;
      req_hlvx <= 1'b0;
      req_s1_mode <= BSW_MODE_BARE;
      req_s1_root <= {BSW_PPN_W{1'b0}};
      req_asid <= {BSW_ASID_W{1'b0}};
      req_s2_mode <= BSW_MODE_BARE;
      req_s2_root <= {BSW_PPN_W{1'b0}};
      req_vmid <= {BSW_VMID_W{1'b0}};
      req_s1_pbmte <= 1'b0;
      req_s2_pbmte <= 1'b0;
      req_s1_adue <= 1'b0;
      req_s2_adue <= 1'b0;
      req_space <= {BSW_SPACE_W{1'b0}};
    end else if (req_load) begin
      req_mshr <= req_msg[BSW_WREQ_MSHR_LSB+:BSW_WREQ_MSHR_W];
      req_vpn <= miss[BSW_MISS_VPN_LSB+:BSW_VPN_W];
      req_acc <= miss[BSW_MISS_ACC_LSB+:BSW_ACC_W];
      req_priv <= miss[BSW_MISS_PRIV_LSB+:BSW_PRIV_W];
      req_virt <= miss[BSW_MISS_VIRT_BIT];
      req_sum <= miss[BSW_MISS_SUM_BIT];
      req_mxr <= miss[BSW_MISS_MXR_BIT];
      req_vsum <= miss[BSW_MISS_VSUM_BIT];
      req_vmxr <= miss[BSW_MISS_VMXR_BIT];
      req_hlvx <= miss[BSW_MISS_HLVX_BIT];
      req_s1_mode <= miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W];
      req_s1_root <= miss[BSW_MISS_S1_PPN_LSB+:BSW_PPN_W];
      req_asid <= miss[BSW_MISS_ASID_LSB+:BSW_ASID_W];
      req_s2_mode <= miss[BSW_MISS_S2_MODE_LSB+:BSW_MODE_W];
      // The G-stage root is 16 KiB aligned, so hgatp.PPN bits 1:0 are ignored
      req_s2_root <= {miss[BSW_MISS_S2_PPN_LSB+2+:BSW_PPN_W-2], 2'b00};
      req_vmid <= miss[BSW_MISS_VMID_LSB+:BSW_VMID_W];
      req_s1_pbmte <= miss[BSW_MISS_S1_PBMTE_BIT];
      req_s2_pbmte <= miss[BSW_MISS_S2_PBMTE_BIT];
      req_s1_adue <= miss[BSW_MISS_S1_ADUE_BIT];
      req_s2_adue <= miss[BSW_MISS_S2_ADUE_BIT];
      req_space <= miss[BSW_MISS_SPACE_LSB+:BSW_SPACE_W];
    end
  end

  // Walk cache key of the request
  assign req_key[BSW_PWC_VPN_LSB+:BSW_VPN_W] = req_vpn;
  assign req_key[BSW_PWC_VIRT_BIT] = req_virt;
  assign req_key[BSW_PWC_VMID_LSB+:BSW_VMID_W] = req_virt ? req_vmid : {BSW_VMID_W{1'b0}};
  assign req_key[BSW_PWC_ASID_LSB+:BSW_ASID_W] = req_asid;
  assign req_key[BSW_PWC_S1_MODE_LSB+:BSW_MODE_W] = req_s1_mode;
  assign req_key[BSW_PWC_S2_MODE_LSB+:BSW_MODE_W] = req_virt ? req_s2_mode : BSW_MODE_BARE;
  assign req_key[BSW_PWC_SPACE_LSB+:BSW_SPACE_W] = req_space;

  // G-stage cache key of the current target
  assign req_gkey[BSW_PWC_VPN_LSB+:BSW_VPN_W] = req_target_vpn;
  assign req_gkey[BSW_PWC_VIRT_BIT] = 1'b1;
  assign req_gkey[BSW_PWC_VMID_LSB+:BSW_VMID_W] = req_vmid;
  assign req_gkey[BSW_PWC_ASID_LSB+:BSW_ASID_W] = {BSW_ASID_W{1'b0}};
  assign req_gkey[BSW_PWC_S1_MODE_LSB+:BSW_MODE_W] = BSW_MODE_BARE;
  assign req_gkey[BSW_PWC_S2_MODE_LSB+:BSW_MODE_W] = req_s2_mode;
  assign req_gkey[BSW_PWC_SPACE_LSB+:BSW_SPACE_W] = req_space;

  // Select the fault causes of the original access type
  always @(*) begin
    case (req_acc)
      BSW_ACC_WRITE: begin
        req_cause_page   = BSW_CAUSE_STORE_PAGE;
        req_cause_guest  = BSW_CAUSE_STORE_GUEST;
        req_cause_access = BSW_CAUSE_STORE_ACCESS;
      end
      BSW_ACC_EXEC: begin
        req_cause_page   = BSW_CAUSE_INST_PAGE;
        req_cause_guest  = BSW_CAUSE_INST_GUEST;
        req_cause_access = BSW_CAUSE_INST_ACCESS;
      end
      default: begin
        req_cause_page   = BSW_CAUSE_LOAD_PAGE;
        req_cause_guest  = BSW_CAUSE_LOAD_GUEST;
        req_cause_access = BSW_CAUSE_LOAD_ACCESS;
      end
    endcase
  end

endmodule

`default_nettype wire
