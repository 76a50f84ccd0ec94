// L1 TLB definitions

// Compare port operations
localparam [1:0] BSW_L1_OP_NONE = 2'd0;
localparam [1:0] BSW_L1_OP_LOOKUP = 2'd1;
localparam [1:0] BSW_L1_OP_FILL = 2'd2;
localparam [1:0] BSW_L1_OP_FENCE = 2'd3;

// Miss slots, replay entries and response buffer
localparam BSW_L1_SLOTS = 4;
localparam BSW_L1_REPLAY = 2;
localparam BSW_L1_RSP_DEPTH = 3;
localparam BSW_L1_FENCE_DEPTH = 4;
localparam BSW_L1_AGE_W = 4;
localparam BSW_L1_RETRY_W = 3;

// Split of a fence number for the fill judgement
// Two to the power of the low width must exceed BSW_FENCE_HIST and be at least the eight fences
// by which a fill can lead the count.
localparam BSW_L1_SEQ_LOW_W = 4;
localparam BSW_L1_SEQ_HIGH_W = BSW_SEQ_W - BSW_L1_SEQ_LOW_W;

// Response counts that time fence acknowledgments, compared modulo 256
localparam BSW_L1_RSP_COUNT_W = 8;

// Page-size ignore mask: one bit per VPN group below the 512 GiB tag
localparam BSW_L1_IGN_W = 4;
localparam [3:0] BSW_L1_IGN_4K = 4'b0000;
localparam [3:0] BSW_L1_IGN_64K = 4'b0001;
localparam [3:0] BSW_L1_IGN_2M = 4'b0011;
localparam [3:0] BSW_L1_IGN_1G = 4'b0111;
localparam [3:0] BSW_L1_IGN_512G = 4'b1111;

// Held request, LSB first
localparam BSW_L1_RQ_ID_LSB = 0;
localparam BSW_L1_RQ_VA_LSB = BSW_L1_RQ_ID_LSB + BSW_REQ_ID_W;
localparam BSW_L1_RQ_VA_W = BSW_GPA_W;
localparam BSW_L1_RQ_ACC_LSB = BSW_L1_RQ_VA_LSB + BSW_L1_RQ_VA_W;
localparam BSW_L1_RQ_PRIV_LSB = BSW_L1_RQ_ACC_LSB + BSW_ACC_W;
localparam BSW_L1_RQ_VIRT_BIT = BSW_L1_RQ_PRIV_LSB + BSW_PRIV_W;
localparam BSW_L1_RQ_SUM_BIT = BSW_L1_RQ_VIRT_BIT + 1;
localparam BSW_L1_RQ_MXR_BIT = BSW_L1_RQ_SUM_BIT + 1;
localparam BSW_L1_RQ_VSUM_BIT = BSW_L1_RQ_MXR_BIT + 1;
localparam BSW_L1_RQ_VMXR_BIT = BSW_L1_RQ_VSUM_BIT + 1;
localparam BSW_L1_RQ_HLVX_BIT = BSW_L1_RQ_VMXR_BIT + 1;
localparam BSW_L1_RQ_HIGH_BIT = BSW_L1_RQ_HLVX_BIT + 1;
localparam BSW_L1_RQ_HOME_LSB = BSW_L1_RQ_HIGH_BIT + 1;
localparam BSW_L1_RQ_W = BSW_L1_RQ_HOME_LSB + BSW_HOME_W;

// Translation context of a request, LSB first
localparam BSW_L1_CX_S1_MODE_LSB = 0;
localparam BSW_L1_CX_S1_PPN_LSB = BSW_L1_CX_S1_MODE_LSB + BSW_MODE_W;
localparam BSW_L1_CX_ASID_LSB = BSW_L1_CX_S1_PPN_LSB + BSW_PPN_W;
localparam BSW_L1_CX_S2_MODE_LSB = BSW_L1_CX_ASID_LSB + BSW_ASID_W;
localparam BSW_L1_CX_S2_PPN_LSB = BSW_L1_CX_S2_MODE_LSB + BSW_MODE_W;
localparam BSW_L1_CX_VMID_LSB = BSW_L1_CX_S2_PPN_LSB + BSW_PPN_W;
localparam BSW_L1_CX_S1_ADUE_BIT = BSW_L1_CX_VMID_LSB + BSW_VMID_W;
localparam BSW_L1_CX_S1_PBMTE_BIT = BSW_L1_CX_S1_ADUE_BIT + 1;
localparam BSW_L1_CX_S2_ADUE_BIT = BSW_L1_CX_S1_PBMTE_BIT + 1;
localparam BSW_L1_CX_S2_PBMTE_BIT = BSW_L1_CX_S2_ADUE_BIT + 1;
localparam BSW_L1_CX_W = BSW_L1_CX_S2_PBMTE_BIT + 1;

// Fence history entry: applied flag above the fence message
localparam BSW_L1_HIST_W = BSW_FMSG_W + 1;

// Response, LSB first
localparam BSW_L1_RSP_ID_LSB = 0;
localparam BSW_L1_RSP_PA_LSB = BSW_L1_RSP_ID_LSB + BSW_REQ_ID_W;
localparam BSW_L1_RSP_PBMT_LSB = BSW_L1_RSP_PA_LSB + BSW_PA_W;
localparam BSW_L1_RSP_FAULT_BIT = BSW_L1_RSP_PBMT_LSB + BSW_PBMT_W;
localparam BSW_L1_RSP_CAUSE_LSB = BSW_L1_RSP_FAULT_BIT + 1;
localparam BSW_L1_RSP_GPA_LSB = BSW_L1_RSP_CAUSE_LSB + BSW_CAUSE_W;
localparam BSW_L1_RSP_IMPL_BIT = BSW_L1_RSP_GPA_LSB + BSW_GPA_W;
localparam BSW_L1_RSP_IMPL_WRITE_BIT = BSW_L1_RSP_IMPL_BIT + 1;
localparam BSW_L1_RSP_W = BSW_L1_RSP_IMPL_WRITE_BIT + 1;
