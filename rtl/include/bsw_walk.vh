// Walk unit definitions

// Walk cache key, LSB first
localparam BSW_PWC_VPN_LSB = 0;
localparam BSW_PWC_VIRT_BIT = BSW_PWC_VPN_LSB + BSW_VPN_W;
localparam BSW_PWC_VMID_LSB = BSW_PWC_VIRT_BIT + 1;
localparam BSW_PWC_ASID_LSB = BSW_PWC_VMID_LSB + BSW_VMID_W;
localparam BSW_PWC_S1_MODE_LSB = BSW_PWC_ASID_LSB + BSW_ASID_W;
localparam BSW_PWC_S2_MODE_LSB = BSW_PWC_S1_MODE_LSB + BSW_MODE_W;
localparam BSW_PWC_SPACE_LSB = BSW_PWC_S2_MODE_LSB + BSW_MODE_W;
localparam BSW_PWC_KEY_W = BSW_PWC_SPACE_LSB + BSW_SPACE_W;

// Page-table level
localparam BSW_LEVEL_W = 2;

// Walk cache install kinds
localparam BSW_PWC_KIND_W = 2;
localparam [1:0] BSW_PWC_KIND_VS_NODE = 2'd0;
localparam [1:0] BSW_PWC_KIND_G_NODE = 2'd1;
localparam [1:0] BSW_PWC_KIND_G_LEAF = 2'd2;

// Two extra G-stage root index bits of Sv39x4 and Sv48x4, in the guest-physical page number
localparam BSW_G_ROOT_HIGH_W = 2;
localparam BSW_G_ROOT_HIGH_SV39_LSB = 27;
localparam BSW_G_ROOT_HIGH_SV48_LSB = 36;
localparam BSW_G_PAGE_SV39_W = BSW_G_ROOT_HIGH_SV39_LSB + BSW_G_ROOT_HIGH_W;
localparam BSW_G_PAGE_SV48_W = BSW_G_ROOT_HIGH_SV48_LSB + BSW_G_ROOT_HIGH_W;

// PTE fields
localparam BSW_PTE_V_BIT = 0;
localparam BSW_PTE_R_BIT = 1;
localparam BSW_PTE_W_BIT = 2;
localparam BSW_PTE_X_BIT = 3;
localparam BSW_PTE_U_BIT = 4;
localparam BSW_PTE_G_BIT = 5;
localparam BSW_PTE_A_BIT = 6;
localparam BSW_PTE_D_BIT = 7;
localparam BSW_PTE_PPN_LSB = 10;
localparam BSW_PTE_RSVD_LSB = 54;
localparam BSW_PTE_RSVD_W = 7;
localparam BSW_PTE_PBMT_LSB = 61;
localparam BSW_PTE_N_BIT = 63;

// AXI encodings
localparam [7:0] BSW_AXI_LEN_SINGLE = 8'd0;
localparam [2:0] BSW_AXI_SIZE_8B = 3'd3;
localparam [1:0] BSW_AXI_BURST_INCR = 2'b01;
localparam [3:0] BSW_AXI_CACHE_PTE = 4'b0010;
localparam [2:0] BSW_AXI_PROT_PTE = 3'b011;
localparam [1:0] BSW_AXI_RESP_OKAY = 2'b00;

// AtomicCompare of one PTE
localparam [7:0] BSW_AXI_LEN_PAIR = 8'd1;
localparam [1:0] BSW_AXI_BURST_WRAP = 2'b10;
localparam [5:0] BSW_AXI_ATOP_NONE = 6'b000000;
localparam [5:0] BSW_AXI_ATOP_COMPARE = 6'b110001;
