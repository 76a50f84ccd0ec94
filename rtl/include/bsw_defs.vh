// Bandsaw-TLB shared definitions

// Address and tag widths
localparam BSW_VA_W = 64;
localparam BSW_VPN_W = 38;
localparam BSW_PA_W = 56;
localparam BSW_PPN_W = 44;
localparam BSW_GPA_W = 50;
localparam BSW_ASID_W = 16;
localparam BSW_VMID_W = 14;
localparam BSW_PAGE_SHIFT = 12;

// Port widths
localparam BSW_REQ_ID_W = 4;
localparam BSW_PRIV_W = 2;
localparam BSW_ACC_W = 2;
localparam BSW_CAUSE_W = 5;
localparam BSW_PBMT_W = 2;
localparam BSW_CTX_SEL_W = 3;
localparam BSW_XLEN = 64;
localparam BSW_FENCE_TYPE_W = 3;
localparam BSW_APB_ADDR_W = 12;
localparam BSW_APB_DATA_W = 32;

// Internal identifiers
localparam BSW_L1_IDX_W = 4;
localparam BSW_SLOT_W = 2;
localparam BSW_MISS_ID_W = BSW_L1_IDX_W + BSW_SLOT_W;
localparam BSW_HART_W = 3;
localparam BSW_SPACE_W = 3;
localparam BSW_FENCE_HIST = 8;
localparam BSW_RETRY_LIMIT = 4;
localparam BSW_MODE_W = 2;
localparam BSW_SIZE_W = 3;

// Fence numbers and the aged limit. The age tests alone build with BSW_SEQ_NARROW, because the
// product limit takes tens of millions of cycles of fences to reach. The product width stays the
// last definition, because the Python models take the last value of a name.
`ifdef BSW_SEQ_NARROW
localparam BSW_SEQ_W = 8;
`else
localparam BSW_SEQ_W = 25;
`endif
localparam BSW_AGE_LIMIT = 1 << (BSW_SEQ_W - 2);

// Fence distances that the bound checkers hold numbers to
localparam BSW_AGE_WAIT = BSW_AGE_LIMIT + 6;
localparam BSW_AGE_PASS = BSW_AGE_LIMIT + 7;
localparam BSW_AGE_FILL = BSW_AGE_LIMIT + 13;
localparam BSW_AGE_WINDOW = BSW_AGE_LIMIT + (BSW_AGE_LIMIT >> 1);
localparam BSW_AGE_AHEAD = 8;
localparam BSW_AGE_MISS_LIMIT = (BSW_AGE_LIMIT << 1) - 4;

// Home slice of a miss: the fold of VPN bits 37:9 (VA bits 49:21), in a field wide enough for eight
// slices
localparam BSW_HOME_W = 3;
localparam BSW_HOME_FOLD_LSB = 9;

// AXI manager
localparam BSW_AXI_ID_W = 3;
localparam BSW_AXI_DATA_W = 64;
localparam BSW_AXI_ADDR_W = 56;

// Access type
localparam [1:0] BSW_ACC_READ = 2'd0;
localparam [1:0] BSW_ACC_WRITE = 2'd1;
localparam [1:0] BSW_ACC_EXEC = 2'd2;

// Privilege
localparam [1:0] BSW_PRIV_U = 2'd0;
localparam [1:0] BSW_PRIV_S = 2'd1;
localparam [1:0] BSW_PRIV_M = 2'd3;

// Stage mode (Sv39 and Sv48 for VS or single stage, Sv39x4 and Sv48x4 for G-stage)
localparam [1:0] BSW_MODE_BARE = 2'd0;
localparam [1:0] BSW_MODE_SV39 = 2'd1;
localparam [1:0] BSW_MODE_SV48 = 2'd2;

// Architectural satp, vsatp and hgatp MODE values
localparam [3:0] BSW_ATP_BARE = 4'd0;
localparam [3:0] BSW_ATP_SV39 = 4'd8;
localparam [3:0] BSW_ATP_SV48 = 4'd9;

// Page size
localparam [2:0] BSW_SIZE_4K = 3'd0;
localparam [2:0] BSW_SIZE_64K = 3'd1;
localparam [2:0] BSW_SIZE_2M = 3'd2;
localparam [2:0] BSW_SIZE_1G = 3'd3;
localparam [2:0] BSW_SIZE_512G = 3'd4;

// Page-based memory type
localparam [1:0] BSW_PBMT_PMA = 2'd0;
localparam [1:0] BSW_PBMT_NC = 2'd1;
localparam [1:0] BSW_PBMT_IO = 2'd2;

// Exception causes (mcause values)
localparam [4:0] BSW_CAUSE_INST_ACCESS = 5'd1;
localparam [4:0] BSW_CAUSE_LOAD_ACCESS = 5'd5;
localparam [4:0] BSW_CAUSE_STORE_ACCESS = 5'd7;
localparam [4:0] BSW_CAUSE_INST_PAGE = 5'd12;
localparam [4:0] BSW_CAUSE_LOAD_PAGE = 5'd13;
localparam [4:0] BSW_CAUSE_STORE_PAGE = 5'd15;
localparam [4:0] BSW_CAUSE_INST_GUEST = 5'd20;
localparam [4:0] BSW_CAUSE_LOAD_GUEST = 5'd21;
localparam [4:0] BSW_CAUSE_STORE_GUEST = 5'd23;

// Context write select
localparam [2:0] BSW_CTX_SATP = 3'd0;
localparam [2:0] BSW_CTX_VSATP = 3'd1;
localparam [2:0] BSW_CTX_HGATP = 3'd2;
localparam [2:0] BSW_CTX_MENVCFG = 3'd3;
localparam [2:0] BSW_CTX_HENVCFG = 3'd4;

// envcfg bit positions
localparam BSW_ENVCFG_ADUE_BIT = 61;
localparam BSW_ENVCFG_PBMTE_BIT = 62;

// Fence types
localparam [2:0] BSW_FENCE_SFENCE_VMA = 3'd0;
localparam [2:0] BSW_FENCE_HFENCE_VVMA = 3'd1;
localparam [2:0] BSW_FENCE_HFENCE_GVMA = 3'd2;
localparam [2:0] BSW_FENCE_SINVAL_VMA = 3'd3;
localparam [2:0] BSW_FENCE_HINVAL_VVMA = 3'd4;
localparam [2:0] BSW_FENCE_HINVAL_GVMA = 3'd5;
localparam [2:0] BSW_FENCE_W_INVAL = 3'd6;
localparam [2:0] BSW_FENCE_INVAL_IR = 3'd7;

// Fill kinds
localparam [1:0] BSW_FILL_ENTRY = 2'd0;
localparam [1:0] BSW_FILL_FAULT = 2'd1;
localparam [1:0] BSW_FILL_RETRY = 2'd2;

// Miss message fields, LSB first
localparam BSW_MISS_ID_LSB = 0;
localparam BSW_MISS_VPN_LSB = BSW_MISS_ID_LSB + BSW_MISS_ID_W;
localparam BSW_MISS_ACC_LSB = BSW_MISS_VPN_LSB + BSW_VPN_W;
localparam BSW_MISS_PRIV_LSB = BSW_MISS_ACC_LSB + BSW_ACC_W;
localparam BSW_MISS_VIRT_BIT = BSW_MISS_PRIV_LSB + BSW_PRIV_W;
localparam BSW_MISS_SUM_BIT = BSW_MISS_VIRT_BIT + 1;
localparam BSW_MISS_MXR_BIT = BSW_MISS_SUM_BIT + 1;
localparam BSW_MISS_VSUM_BIT = BSW_MISS_MXR_BIT + 1;
localparam BSW_MISS_VMXR_BIT = BSW_MISS_VSUM_BIT + 1;
localparam BSW_MISS_HLVX_BIT = BSW_MISS_VMXR_BIT + 1;
localparam BSW_MISS_S1_MODE_LSB = BSW_MISS_HLVX_BIT + 1;
localparam BSW_MISS_S1_PPN_LSB = BSW_MISS_S1_MODE_LSB + BSW_MODE_W;
localparam BSW_MISS_ASID_LSB = BSW_MISS_S1_PPN_LSB + BSW_PPN_W;
localparam BSW_MISS_S2_MODE_LSB = BSW_MISS_ASID_LSB + BSW_ASID_W;
localparam BSW_MISS_S2_PPN_LSB = BSW_MISS_S2_MODE_LSB + BSW_MODE_W;
localparam BSW_MISS_VMID_LSB = BSW_MISS_S2_PPN_LSB + BSW_PPN_W;
localparam BSW_MISS_S1_ADUE_BIT = BSW_MISS_VMID_LSB + BSW_VMID_W;
localparam BSW_MISS_S1_PBMTE_BIT = BSW_MISS_S1_ADUE_BIT + 1;
localparam BSW_MISS_S2_ADUE_BIT = BSW_MISS_S1_PBMTE_BIT + 1;
localparam BSW_MISS_S2_PBMTE_BIT = BSW_MISS_S2_ADUE_BIT + 1;
localparam BSW_MISS_SPACE_LSB = BSW_MISS_S2_PBMTE_BIT + 1;
localparam BSW_MISS_SEQ_LSB = BSW_MISS_SPACE_LSB + BSW_SPACE_W;
localparam BSW_MISS_HOME_LSB = BSW_MISS_SEQ_LSB + BSW_SEQ_W;
localparam BSW_MISS_W = BSW_MISS_HOME_LSB + BSW_HOME_W;

// Fill message fields, LSB first
localparam BSW_FILL_ID_LSB = 0;
localparam BSW_FILL_KIND_LSB = BSW_FILL_ID_LSB + BSW_MISS_ID_W;
localparam BSW_FILL_SIZE_LSB = BSW_FILL_KIND_LSB + 2;
localparam BSW_FILL_VS_SIZE_LSB = BSW_FILL_SIZE_LSB + BSW_SIZE_W;
localparam BSW_FILL_PPN_LSB = BSW_FILL_VS_SIZE_LSB + BSW_SIZE_W;
localparam BSW_FILL_PBMT_LSB = BSW_FILL_PPN_LSB + BSW_PPN_W;
localparam BSW_FILL_S1_R_BIT = BSW_FILL_PBMT_LSB + BSW_PBMT_W;
localparam BSW_FILL_S1_W_BIT = BSW_FILL_S1_R_BIT + 1;
localparam BSW_FILL_S1_X_BIT = BSW_FILL_S1_W_BIT + 1;
localparam BSW_FILL_S1_U_BIT = BSW_FILL_S1_X_BIT + 1;
localparam BSW_FILL_S1_G_BIT = BSW_FILL_S1_U_BIT + 1;
localparam BSW_FILL_S1_A_BIT = BSW_FILL_S1_G_BIT + 1;
localparam BSW_FILL_S1_D_BIT = BSW_FILL_S1_A_BIT + 1;
localparam BSW_FILL_S2_R_BIT = BSW_FILL_S1_D_BIT + 1;
localparam BSW_FILL_S2_W_BIT = BSW_FILL_S2_R_BIT + 1;
localparam BSW_FILL_S2_X_BIT = BSW_FILL_S2_W_BIT + 1;
localparam BSW_FILL_S2_D_BIT = BSW_FILL_S2_X_BIT + 1;
localparam BSW_FILL_CAUSE_LSB = BSW_FILL_S2_D_BIT + 1;
localparam BSW_FILL_GPA_LSB = BSW_FILL_CAUSE_LSB + BSW_CAUSE_W;
localparam BSW_FILL_IMPL_BIT = BSW_FILL_GPA_LSB + BSW_GPA_W;
localparam BSW_FILL_IMPL_WRITE_BIT = BSW_FILL_IMPL_BIT + 1;
localparam BSW_FILL_NOCACHE_BIT = BSW_FILL_IMPL_WRITE_BIT + 1;
localparam BSW_FILL_SEQ_LSB = BSW_FILL_NOCACHE_BIT + 1;
localparam BSW_FILL_W = BSW_FILL_SEQ_LSB + BSW_SEQ_W;

// Fence broadcast fields, LSB first
localparam BSW_FMSG_SEQ_LSB = 0;
localparam BSW_FMSG_TYPE_LSB = BSW_FMSG_SEQ_LSB + BSW_SEQ_W;
localparam BSW_FMSG_HART_LSB = BSW_FMSG_TYPE_LSB + BSW_FENCE_TYPE_W;
localparam BSW_FMSG_BCAST_BIT = BSW_FMSG_HART_LSB + BSW_HART_W;
localparam BSW_FMSG_NOP_BIT = BSW_FMSG_BCAST_BIT + 1;
localparam BSW_FMSG_VIRT_BIT = BSW_FMSG_NOP_BIT + 1;
localparam BSW_FMSG_GSTAGE_BIT = BSW_FMSG_VIRT_BIT + 1;
localparam BSW_FMSG_USE_ADDR_BIT = BSW_FMSG_GSTAGE_BIT + 1;
localparam BSW_FMSG_VPN_LSB = BSW_FMSG_USE_ADDR_BIT + 1;
localparam BSW_FMSG_USE_ASID_BIT = BSW_FMSG_VPN_LSB + BSW_VPN_W;
localparam BSW_FMSG_ASID_LSB = BSW_FMSG_USE_ASID_BIT + 1;
localparam BSW_FMSG_ALL_VMID_BIT = BSW_FMSG_ASID_LSB + BSW_ASID_W;
localparam BSW_FMSG_VMID_LSB = BSW_FMSG_ALL_VMID_BIT + 1;
localparam BSW_FMSG_W = BSW_FMSG_VMID_LSB + BSW_VMID_W;

// Walk request from the MSHR, LSB first
localparam BSW_WREQ_MSHR_LSB = 0;
localparam BSW_WREQ_MSHR_W = 4;
localparam BSW_WREQ_MISS_LSB = BSW_WREQ_MSHR_LSB + BSW_WREQ_MSHR_W;
localparam BSW_WREQ_W = BSW_WREQ_MISS_LSB + BSW_MISS_W;

// Count of free MSHR entries, up to 16
localparam BSW_MSHR_COUNT_W = BSW_WREQ_MSHR_W + 1;

// Walk result to the MSHR: MSHR index, then a fill message whose ID field is unused
localparam BSW_WRSP_MSHR_LSB = 0;
localparam BSW_WRSP_FILL_LSB = BSW_WRSP_MSHR_LSB + BSW_WREQ_MSHR_W;
localparam BSW_WRSP_W = BSW_WRSP_FILL_LSB + BSW_FILL_W;

// Register map (byte offsets)
localparam [11:0] BSW_REG_ID = 12'h000;
localparam [11:0] BSW_REG_CONFIG = 12'h004;
localparam [11:0] BSW_REG_BCAST_EN = 12'h008;
localparam [11:0] BSW_REG_SPACE = 12'h00C;
localparam [11:0] BSW_REG_SLICE_BASE = 12'h100;
localparam BSW_REG_SLICE_STRIDE = 32;
localparam [4:0] BSW_REG_L2_HITS = 5'h00;
localparam [4:0] BSW_REG_L2_MISSES = 5'h04;
localparam [4:0] BSW_REG_WALK_READS = 5'h08;
localparam [4:0] BSW_REG_SHOOT_LAST = 5'h0C;
localparam [4:0] BSW_REG_SHOOT_MAX = 5'h10;
localparam [31:0] BSW_ID_VALUE = 32'h4253_0100;
