// Second-level slice
`default_nettype none

module bsw_slice #(
    parameter SLICE_INDEX = 0,
    parameter NUM_HARTS = 8,
    parameter NUM_WALK = 4,
    parameter L2_ROWS = 64,
    parameter L2_WAYS = 8,
    parameter L2_CAM = 64,
    parameter MSHR_ENTRIES = 16,
    parameter PWC_ENTRIES = 32
) (
    input wire clk,
    input wire rst_n,

    // Misses and fills
    input  wire                  miss_valid,
    output wire                  miss_ready,
    input  wire [BSW_MISS_W-1:0] miss_msg,
    output wire                  fill_valid,
    input  wire                  fill_ready,
    output wire [BSW_FILL_W-1:0] fill_msg,

    // Fence broadcast
    input  wire                  fence_valid,
    input  wire [BSW_FMSG_W-1:0] fence_msg,
    output wire                  fence_ack,
    output wire                  aged,

    // AtomicCompare hold for fences
    input  wire ac_hold,
    output wire ac_issued,
    output wire ac_waiting,

    // AXI5 manager
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    output wire [    BSW_AXI_ID_W-1:0] m_axi_arid,
    output wire [  BSW_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                 7:0] m_axi_arlen,
    output wire [                 2:0] m_axi_arsize,
    output wire [                 1:0] m_axi_arburst,
    output wire                        m_axi_arlock,
    output wire [                 3:0] m_axi_arcache,
    output wire [                 2:0] m_axi_arprot,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    input  wire [    BSW_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  BSW_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                 1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [    BSW_AXI_ID_W-1:0] m_axi_awid,
    output wire [  BSW_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                 7:0] m_axi_awlen,
    output wire [                 2:0] m_axi_awsize,
    output wire [                 1:0] m_axi_awburst,
    output wire                        m_axi_awlock,
    output wire [                 3:0] m_axi_awcache,
    output wire [                 2:0] m_axi_awprot,
    output wire [                 5:0] m_axi_awatop,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    output wire [  BSW_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [BSW_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    input  wire [    BSW_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                 1:0] m_axi_bresp,

    // PMA and PMP check
    output wire                pmp_req_valid,
    input  wire                pmp_req_ready,
    output wire [BSW_PA_W-1:0] pmp_req_pa,
    output wire                pmp_req_write,
    input  wire                pmp_rsp_valid,
    input  wire                pmp_rsp_deny,

    // Event counts
    output wire cnt_l2_hit,
    output wire cnt_l2_miss,
    output wire cnt_walk_read,
    output wire cnt_ac_issue,
    output wire cnt_ac_lost
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  // Slice fence events
  wire                               sf_start_valid;
  wire                               sf_finish_valid;
  wire [             BSW_FMSG_W-1:0] sf_msg;
  wire [              BSW_SEQ_W-1:0] sf_seq;

  // L2 to MSHR
  wire                               mshr_look_valid;
  wire [             BSW_MISS_W-1:0] mshr_look_msg;
  wire                               mshr_alloc_valid;
  wire                               mshr_alloc_ready;
  wire [       BSW_MSHR_COUNT_W-1:0] mshr_free_count;
  wire                               mshr_fill_valid;
  wire                               mshr_fill_ready;
  wire [             BSW_FILL_W-1:0] mshr_fill_msg;
  wire [             BSW_MISS_W-1:0] mshr_fill_miss;
  wire                               mshr_rsp_valid;
  wire                               mshr_rsp_ready;
  wire [             BSW_FILL_W-1:0] mshr_rsp_msg;

  // MSHR to walk engines
  wire                               walk_req_valid;
  wire                               walk_req_ready;
  wire [             BSW_WREQ_W-1:0] walk_req_msg;
  wire                               walk_rsp_valid;
  wire                               walk_rsp_ready;
  wire [             BSW_WRSP_W-1:0] walk_rsp_msg;

  // Walk caches
  wire                               pwc_lookup_valid;
  wire [          BSW_PWC_KEY_W-1:0] pwc_lookup_key;
  wire                               pwc_lookup_hit;
  wire [            BSW_LEVEL_W-1:0] pwc_lookup_level;
  wire [              BSW_PPN_W-1:0] pwc_lookup_ppn;
  wire                               pwc_lookup_global;
  wire                               pwc_install_valid;
  wire [          BSW_PWC_KEY_W-1:0] pwc_install_key;
  wire [            BSW_LEVEL_W-1:0] pwc_install_level;
  wire [              BSW_PPN_W-1:0] pwc_install_ppn;
  wire                               pwc_install_global;
  wire                               pwc_glookup_valid;
  wire [          BSW_PWC_KEY_W-1:0] pwc_glookup_key;
  wire                               pwc_gleaf_hit;
  wire [             BSW_SIZE_W-1:0] pwc_gleaf_size;
  wire [              BSW_PPN_W-1:0] pwc_gleaf_ppn;
  wire                               pwc_gnode_hit;
  wire [            BSW_LEVEL_W-1:0] pwc_gnode_level;
  wire [              BSW_PPN_W-1:0] pwc_gnode_ppn;
  wire                               pwc_gleaf_install_valid;
  wire [          BSW_PWC_KEY_W-1:0] pwc_gleaf_install_key;
  wire [             BSW_SIZE_W-1:0] pwc_gleaf_install_size;
  wire [              BSW_PPN_W-1:0] pwc_gleaf_install_ppn;
  wire                               pwc_gnode_install_valid;
  wire [          BSW_PWC_KEY_W-1:0] pwc_gnode_install_key;
  wire [            BSW_LEVEL_W-1:0] pwc_gnode_install_level;
  wire [              BSW_PPN_W-1:0] pwc_gnode_install_ppn;

  // Walk engines to the memory port
  wire [               NUM_WALK-1:0] mem_req_valid;
  wire [               NUM_WALK-1:0] mem_req_ready;
  wire [      NUM_WALK*BSW_PA_W-1:0] mem_req_addr;
  wire [               NUM_WALK-1:0] mem_req_abandon;
  wire [               NUM_WALK-1:0] mem_rsp_valid;
  wire [               NUM_WALK-1:0] mem_rsp_fault;
  wire [         BSW_AXI_DATA_W-1:0] mem_rsp_data;
  wire [               NUM_WALK-1:0] mem_req_atomic;
  wire [               NUM_WALK-1:0] mem_req_set_d;
  wire [NUM_WALK*BSW_AXI_DATA_W-1:0] mem_req_pte;
  wire                               walk_ac_lost;
  wire                               mshr_aged;
  wire                               walk_aged;
  wire                               l2_aged;

  // Second-level TLB and slice fence sequencer
  bsw_l2 #(
      .L2_ROWS  (L2_ROWS),
      .L2_WAYS  (L2_WAYS),
      .L2_CAM   (L2_CAM),
      .NUM_HARTS(NUM_HARTS),
      .NUM_WALK (NUM_WALK)
  ) u_l2 (
      .clk             (clk),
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

  // Miss status registers
  bsw_mshr #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_mshr (
      .clk             (clk),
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

  // Walk engines
  bsw_walk #(
      .NUM_WALK(NUM_WALK)
  ) u_walk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .walk_req_valid         (walk_req_valid),
      .walk_req_ready         (walk_req_ready),
      .walk_req_msg           (walk_req_msg),
      .walk_rsp_valid         (walk_rsp_valid),
      .walk_rsp_ready         (walk_rsp_ready),
      .walk_rsp_msg           (walk_rsp_msg),
      .sf_start_valid         (sf_start_valid),
      .sf_finish_valid        (sf_finish_valid),
      .sf_msg                 (sf_msg),
      .sf_seq                 (sf_seq),
      .pwc_lookup_valid       (pwc_lookup_valid),
      .pwc_lookup_key         (pwc_lookup_key),
      .pwc_lookup_hit         (pwc_lookup_hit),
      .pwc_lookup_level       (pwc_lookup_level),
      .pwc_lookup_ppn         (pwc_lookup_ppn),
      .pwc_lookup_global      (pwc_lookup_global),
      .pwc_install_valid      (pwc_install_valid),
      .pwc_install_key        (pwc_install_key),
      .pwc_install_level      (pwc_install_level),
      .pwc_install_ppn        (pwc_install_ppn),
      .pwc_install_global     (pwc_install_global),
      .pwc_glookup_valid      (pwc_glookup_valid),
      .pwc_glookup_key        (pwc_glookup_key),
      .pwc_gleaf_hit          (pwc_gleaf_hit),
      .pwc_gleaf_size         (pwc_gleaf_size),
      .pwc_gleaf_ppn          (pwc_gleaf_ppn),
      .pwc_gnode_hit          (pwc_gnode_hit),
      .pwc_gnode_level        (pwc_gnode_level),
      .pwc_gnode_ppn          (pwc_gnode_ppn),
      .pwc_gleaf_install_valid(pwc_gleaf_install_valid),
      .pwc_gleaf_install_key  (pwc_gleaf_install_key),
      .pwc_gleaf_install_size (pwc_gleaf_install_size),
      .pwc_gleaf_install_ppn  (pwc_gleaf_install_ppn),
      .pwc_gnode_install_valid(pwc_gnode_install_valid),
      .pwc_gnode_install_key  (pwc_gnode_install_key),
      .pwc_gnode_install_level(pwc_gnode_install_level),
      .pwc_gnode_install_ppn  (pwc_gnode_install_ppn),
      .mem_req_valid          (mem_req_valid),
      .mem_req_ready          (mem_req_ready),
      .mem_req_addr           (mem_req_addr),
      .mem_req_atomic         (mem_req_atomic),
      .mem_req_set_d          (mem_req_set_d),
      .mem_req_pte            (mem_req_pte),
      .mem_req_abandon        (mem_req_abandon),
      .mem_rsp_valid          (mem_rsp_valid),
      .mem_rsp_fault          (mem_rsp_fault),
      .mem_rsp_data           (mem_rsp_data),
      .walk_ac_lost           (walk_ac_lost),
      .walk_aged              (walk_aged)
  );

  // Walk caches
  bsw_pwc #(
      .PWC_ENTRIES(PWC_ENTRIES)
  ) u_pwc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pwc_lookup_valid       (pwc_lookup_valid),
      .pwc_lookup_key         (pwc_lookup_key),
      .pwc_lookup_hit         (pwc_lookup_hit),
      .pwc_lookup_level       (pwc_lookup_level),
      .pwc_lookup_ppn         (pwc_lookup_ppn),
      .pwc_lookup_global      (pwc_lookup_global),
      .pwc_install_valid      (pwc_install_valid),
      .pwc_install_key        (pwc_install_key),
      .pwc_install_level      (pwc_install_level),
      .pwc_install_ppn        (pwc_install_ppn),
      .pwc_install_global     (pwc_install_global),
      .pwc_glookup_valid      (pwc_glookup_valid),
      .pwc_glookup_key        (pwc_glookup_key),
      .pwc_gleaf_hit          (pwc_gleaf_hit),
      .pwc_gleaf_size         (pwc_gleaf_size),
      .pwc_gleaf_ppn          (pwc_gleaf_ppn),
      .pwc_gnode_hit          (pwc_gnode_hit),
      .pwc_gnode_level        (pwc_gnode_level),
      .pwc_gnode_ppn          (pwc_gnode_ppn),
      .pwc_gleaf_install_valid(pwc_gleaf_install_valid),
      .pwc_gleaf_install_key  (pwc_gleaf_install_key),
      .pwc_gleaf_install_size (pwc_gleaf_install_size),
      .pwc_gleaf_install_ppn  (pwc_gleaf_install_ppn),
      .pwc_gnode_install_valid(pwc_gnode_install_valid),
      .pwc_gnode_install_key  (pwc_gnode_install_key),
      .pwc_gnode_install_level(pwc_gnode_install_level),
      .pwc_gnode_install_ppn  (pwc_gnode_install_ppn),
      .sf_start_valid         (sf_start_valid),
      .sf_msg                 (sf_msg)
  );

  // Memory port
  bsw_mem #(
      .NUM_WALK(NUM_WALK)
  ) u_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .mem_req_valid  (mem_req_valid),
      .mem_req_ready  (mem_req_ready),
      .mem_req_addr   (mem_req_addr),
      .mem_req_atomic (mem_req_atomic),
      .mem_req_set_d  (mem_req_set_d),
      .mem_req_pte    (mem_req_pte),
      .mem_req_abandon(mem_req_abandon),
      .mem_rsp_valid  (mem_rsp_valid),
      .mem_rsp_fault  (mem_rsp_fault),
      .mem_rsp_data   (mem_rsp_data),
      .ac_hold        (ac_hold),
      .ac_issued      (ac_issued),
      .ac_waiting     (ac_waiting),
      .pmp_req_valid  (pmp_req_valid),
      .pmp_req_ready  (pmp_req_ready),
      .pmp_req_pa     (pmp_req_pa),
      .pmp_req_write  (pmp_req_write),
      .pmp_rsp_valid  (pmp_rsp_valid),
      .pmp_rsp_deny   (pmp_rsp_deny),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awatop   (m_axi_awatop),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .cnt_walk_read  (cnt_walk_read),
      .cnt_ac_issue   (cnt_ac_issue)
  );

  assign cnt_ac_lost = walk_ac_lost;

  // Report aged stamps, each flag already a flop in its unit
  assign aged = mshr_aged || walk_aged || l2_aged;

endmodule

`default_nettype wire
