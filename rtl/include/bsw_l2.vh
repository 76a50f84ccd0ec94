// L2 slice definitions

// Entry fields shared by the set-associative banks and the CAM, LSB first
localparam BSW_L2E_SIZE_LSB = 0;
localparam BSW_L2E_VS_SIZE_LSB = BSW_L2E_SIZE_LSB + BSW_SIZE_W;
localparam BSW_L2E_VIRT_BIT = BSW_L2E_VS_SIZE_LSB + BSW_SIZE_W;
localparam BSW_L2E_G_BIT = BSW_L2E_VIRT_BIT + 1;
localparam BSW_L2E_VMID_LSB = BSW_L2E_G_BIT + 1;
localparam BSW_L2E_ASID_LSB = BSW_L2E_VMID_LSB + BSW_VMID_W;
localparam BSW_L2E_SPACE_LSB = BSW_L2E_ASID_LSB + BSW_ASID_W;
localparam BSW_L2E_MODE_LSB = BSW_L2E_SPACE_LSB + BSW_SPACE_W;
localparam BSW_L2E_MODE_W = 2 * BSW_MODE_W;
localparam BSW_L2E_PPN_LSB = BSW_L2E_MODE_LSB + BSW_L2E_MODE_W;
localparam BSW_L2E_PBMT_LSB = BSW_L2E_PPN_LSB + BSW_PPN_W;
localparam BSW_L2E_S1_R_BIT = BSW_L2E_PBMT_LSB + BSW_PBMT_W;
localparam BSW_L2E_S1_W_BIT = BSW_L2E_S1_R_BIT + 1;
localparam BSW_L2E_S1_X_BIT = BSW_L2E_S1_W_BIT + 1;
localparam BSW_L2E_S1_U_BIT = BSW_L2E_S1_X_BIT + 1;
localparam BSW_L2E_S1_A_BIT = BSW_L2E_S1_U_BIT + 1;
localparam BSW_L2E_S1_D_BIT = BSW_L2E_S1_A_BIT + 1;
localparam BSW_L2E_S2_R_BIT = BSW_L2E_S1_D_BIT + 1;
localparam BSW_L2E_S2_W_BIT = BSW_L2E_S2_R_BIT + 1;
localparam BSW_L2E_S2_X_BIT = BSW_L2E_S2_W_BIT + 1;
localparam BSW_L2E_S2_D_BIT = BSW_L2E_S2_X_BIT + 1;
localparam BSW_L2E_W = BSW_L2E_S2_D_BIT + 1;

// Short hashes kept in flops for fence clears and NAPOT range clears
localparam BSW_L2_HASH_W = 4;
localparam BSW_L2_TAG_HASH_W = 6;

// Pipeline operations
localparam [2:0] BSW_L2_OP_LOOK = 3'd0;
localparam [2:0] BSW_L2_OP_FILL = 3'd1;
localparam [2:0] BSW_L2_OP_INSTALL = 3'd2;
localparam [2:0] BSW_L2_OP_CAMFILL = 3'd3;
localparam [2:0] BSW_L2_OP_PROBE = 3'd4;

// Width of one RAM macro word; a bank row spans several
localparam BSW_L2_RAM_W = 256;

// Queue depths
localparam BSW_L2_FENCE_DEPTH = 4;
localparam BSW_L2_FILL_DEPTH = 2;
localparam BSW_L2_PARK_DEPTH = 4;
localparam BSW_L2_INTAKE_DEPTH = 2;
localparam BSW_L2_RSP_DEPTH = 6;
localparam BSW_L2_HIST = 8;

// Short forms of started fences kept beyond the history
localparam BSW_L2_OLD_W = 7;
localparam BSW_L2_OLD = 1 << BSW_L2_OLD_W;

// Last rs1=x0 fence of each hashed context, for lookups older than the short forms. A bucket
// counts laps of BSW_L2_FAR_LAP fences since its last write.
localparam BSW_L2_FAR_V0_ASID = 0;
localparam BSW_L2_FAR_V0_ALL = BSW_L2_FAR_V0_ASID + (1 << BSW_L2_HASH_W);
localparam BSW_L2_FAR_V1_VMID = BSW_L2_FAR_V0_ALL + 1;
localparam BSW_L2_FAR_V1_ALL_VMID = BSW_L2_FAR_V1_VMID + (1 << BSW_L2_HASH_W);
localparam BSW_L2_FAR_V1_ASID = BSW_L2_FAR_V1_ALL_VMID + 1;
localparam BSW_L2_FAR_V1_ALL_ASID = BSW_L2_FAR_V1_ASID + (1 << BSW_L2_HASH_W);
localparam BSW_L2_FAR = BSW_L2_FAR_V1_ALL_ASID + 1;
localparam BSW_L2_FAR_IDX_W = 6;
localparam BSW_L2_FAR_LAP_W = 2;
localparam BSW_L2_FAR_TICK_W = BSW_SEQ_W - 3;
localparam BSW_L2_FAR_LAP = 1 << BSW_L2_FAR_TICK_W;

// Fills issued in a row before a waiting lookup gets the slot
localparam BSW_L2_FILL_RUN = 2;

// Cycles a fill can wait at the head of the fill queue
localparam BSW_L2_FILL_WAIT = 8;
