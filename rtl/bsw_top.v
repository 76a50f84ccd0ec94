// Bandsaw-TLB cluster top
`default_nettype none

module bsw_top #(
    parameter NUM_HARTS = 8,
    parameter NUM_SLICES = 4,
    parameter NUM_WALK = 4,
    parameter ITLB_ENTRIES = 32,
    parameter DTLB_ENTRIES = 48,
    parameter L2_ROWS = 64,
    parameter L2_WAYS = 8,
    parameter L2_CAM = 64,
    parameter MSHR_ENTRIES = 16,
    parameter PWC_ENTRIES = 32
) (
    input wire clk,
    input wire rst_n,

    // Translation requests
    input  wire [             NUM_L1-1:0] treq_valid,
    output wire [             NUM_L1-1:0] treq_ready,
    input  wire [NUM_L1*BSW_REQ_ID_W-1:0] treq_id,
    input  wire [    NUM_L1*BSW_VA_W-1:0] treq_va,
    input  wire [  NUM_L1*BSW_PRIV_W-1:0] treq_priv,
    input  wire [   NUM_L1*BSW_ACC_W-1:0] treq_acc,
    input  wire [             NUM_L1-1:0] treq_virt,
    input  wire [             NUM_L1-1:0] treq_sum,
    input  wire [             NUM_L1-1:0] treq_mxr,
    input  wire [             NUM_L1-1:0] treq_vsum,
    input  wire [             NUM_L1-1:0] treq_vmxr,
    input  wire [             NUM_L1-1:0] treq_hlv,
    input  wire [             NUM_L1-1:0] treq_hlvx,

    // Translation responses
    output wire [             NUM_L1-1:0] trsp_valid,
    input  wire [             NUM_L1-1:0] trsp_ready,
    output wire [NUM_L1*BSW_REQ_ID_W-1:0] trsp_id,
    output wire [    NUM_L1*BSW_PA_W-1:0] trsp_pa,
    output wire [  NUM_L1*BSW_PBMT_W-1:0] trsp_pbmt,
    output wire [             NUM_L1-1:0] trsp_fault,
    output wire [ NUM_L1*BSW_CAUSE_W-1:0] trsp_cause,
    output wire [   NUM_L1*BSW_GPA_W-1:0] trsp_gpa,
    output wire [             NUM_L1-1:0] trsp_implicit,
    output wire [             NUM_L1-1:0] trsp_implicit_write,

    // Context writes
    input  wire [              NUM_HARTS-1:0] ctx_valid,
    output wire [              NUM_HARTS-1:0] ctx_ready,
    input  wire [NUM_HARTS*BSW_CTX_SEL_W-1:0] ctx_sel,
    input  wire [     NUM_HARTS*BSW_XLEN-1:0] ctx_data,

    // Fences
    input  wire [                 NUM_HARTS-1:0] fence_valid,
    output wire [                 NUM_HARTS-1:0] fence_ready,
    input  wire [NUM_HARTS*BSW_FENCE_TYPE_W-1:0] fence_type,
    input  wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs1,
    input  wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs2,
    input  wire [                 NUM_HARTS-1:0] fence_rs1_x0,
    input  wire [                 NUM_HARTS-1:0] fence_rs2_x0,
    input  wire [                 NUM_HARTS-1:0] fence_virt,
    input  wire [      NUM_HARTS*BSW_VMID_W-1:0] fence_vmid,
    output wire [                 NUM_HARTS-1:0] fence_done,

    // AXI5 managers, read address
    output wire [               NUM_SLICES-1:0] m_axi_arvalid,
    input  wire [               NUM_SLICES-1:0] m_axi_arready,
    output wire [  NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_arid,
    output wire [NUM_SLICES*BSW_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [             NUM_SLICES*8-1:0] m_axi_arlen,
    output wire [             NUM_SLICES*3-1:0] m_axi_arsize,
    output wire [             NUM_SLICES*2-1:0] m_axi_arburst,
    output wire [               NUM_SLICES-1:0] m_axi_arlock,
    output wire [             NUM_SLICES*4-1:0] m_axi_arcache,
    output wire [             NUM_SLICES*3-1:0] m_axi_arprot,

    // AXI5 managers, read data
    input  wire [               NUM_SLICES-1:0] m_axi_rvalid,
    output wire [               NUM_SLICES-1:0] m_axi_rready,
    input  wire [  NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_rid,
    input  wire [NUM_SLICES*BSW_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [             NUM_SLICES*2-1:0] m_axi_rresp,
    input  wire [               NUM_SLICES-1:0] m_axi_rlast,

    // AXI5 managers, write address
    output wire [               NUM_SLICES-1:0] m_axi_awvalid,
    input  wire [               NUM_SLICES-1:0] m_axi_awready,
    output wire [  NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_awid,
    output wire [NUM_SLICES*BSW_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [             NUM_SLICES*8-1:0] m_axi_awlen,
    output wire [             NUM_SLICES*3-1:0] m_axi_awsize,
    output wire [             NUM_SLICES*2-1:0] m_axi_awburst,
    output wire [               NUM_SLICES-1:0] m_axi_awlock,
    output wire [             NUM_SLICES*4-1:0] m_axi_awcache,
    output wire [             NUM_SLICES*3-1:0] m_axi_awprot,
    output wire [             NUM_SLICES*6-1:0] m_axi_awatop,

    // AXI5 managers, write data
    output wire [                 NUM_SLICES-1:0] m_axi_wvalid,
    input  wire [                 NUM_SLICES-1:0] m_axi_wready,
    output wire [  NUM_SLICES*BSW_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [NUM_SLICES*BSW_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire [                 NUM_SLICES-1:0] m_axi_wlast,

    // AXI5 managers, write response
    input  wire [             NUM_SLICES-1:0] m_axi_bvalid,
    output wire [             NUM_SLICES-1:0] m_axi_bready,
    input  wire [NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_bid,
    input  wire [           NUM_SLICES*2-1:0] m_axi_bresp,

    // PMA and PMP checks
    output wire [         NUM_SLICES-1:0] pmp_req_valid,
    input  wire [         NUM_SLICES-1:0] pmp_req_ready,
    output wire [NUM_SLICES*BSW_PA_W-1:0] pmp_req_pa,
    output wire [         NUM_SLICES-1:0] pmp_req_write,
    input  wire [         NUM_SLICES-1:0] pmp_rsp_valid,
    input  wire [         NUM_SLICES-1:0] pmp_rsp_deny,

    // APB4 registers
    input  wire [  BSW_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [  BSW_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [BSW_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire [  BSW_APB_DATA_W-1:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr
);

  `include "bsw_defs.vh"

  localparam NUM_L1 = 2 * NUM_HARTS;
  localparam LAT_W = 16;

  genvar g;

  // Stop the build on a configuration out of range. Verilog-2005 has no elaboration error, so
  // each illegal case instantiates a module that does not exist, named after the rule it breaks.
  localparam SLICES_LEGAL = (NUM_SLICES == 1) || (NUM_SLICES == 2) || (NUM_SLICES == 4) ||
      (NUM_SLICES == 8);

  generate
    if ((NUM_HARTS < 1) || (NUM_HARTS > 8)) begin : g_harts_illegal
      bsw_top_num_harts_must_be_1_to_8 u_illegal ();
    end
    if (!SLICES_LEGAL) begin : g_slices_illegal
      bsw_top_num_slices_must_be_1_2_4_or_8 u_illegal ();
    end
    if ((MSHR_ENTRIES < 1) || (MSHR_ENTRIES > 16)) begin : g_mshr_illegal
      bsw_top_mshr_entries_must_be_1_to_16 u_illegal ();
    end
  endgenerate

  // Broadcast enables and spaces
  wire [            NUM_HARTS-1:0] top_bcast_en;
  wire [NUM_HARTS*BSW_SPACE_W-1:0] top_space;

  // L1 to net
  wire [               NUM_L1-1:0] top_l1_miss_valid;
  wire [               NUM_L1-1:0] top_l1_miss_ready;
  wire [    NUM_L1*BSW_MISS_W-1:0] top_l1_miss_msg;
  wire [               NUM_L1-1:0] top_l1_fill_valid;
  wire [    NUM_L1*BSW_FILL_W-1:0] top_l1_fill_msg;
  /* verilator lint_off UNUSEDSIGNAL */
  // The DTLB's context ready is read only by the top-level checker
  wire [               NUM_L1-1:0] top_l1_ctx_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Net to slices
  wire [           NUM_SLICES-1:0] top_sl_miss_valid;
  wire [           NUM_SLICES-1:0] top_sl_miss_ready;
  wire [NUM_SLICES*BSW_MISS_W-1:0] top_sl_miss_msg;
  wire [           NUM_SLICES-1:0] top_sl_fill_valid;
  wire [           NUM_SLICES-1:0] top_sl_fill_ready;
  wire [NUM_SLICES*BSW_FILL_W-1:0] top_sl_fill_msg;

  // Fence broadcast and acknowledgments
  wire                             top_fb_valid;
  wire [           BSW_FMSG_W-1:0] top_fb_msg;
  wire [               NUM_L1-1:0] top_l1_ack;
  wire [               NUM_L1-1:0] top_starve;
  wire [           NUM_SLICES-1:0] top_slice_ack;
  wire [            BSW_SEQ_W-1:0] top_fence_next_seq;
  wire                             top_miss_aged;
  wire [               NUM_L1-1:0] top_l1_aged;
  wire [           NUM_SLICES-1:0] top_slice_aged;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the top-level checker and the testbench
  wire                             top_aged_hold;
  /* verilator lint_on UNUSEDSIGNAL */

  // A/D updates against fences
  wire                             top_ac_hold;
  wire [           NUM_SLICES-1:0] top_ac_issued;
  wire [           NUM_SLICES-1:0] top_ac_waiting;

  // Counters
  wire [           NUM_SLICES-1:0] top_cnt_l2_hit;
  wire [           NUM_SLICES-1:0] top_cnt_l2_miss;
  wire [           NUM_SLICES-1:0] top_cnt_walk_read;
  wire [           NUM_SLICES-1:0] top_cnt_ac_issue;
  wire [           NUM_SLICES-1:0] top_cnt_ac_lost;
  wire [           NUM_SLICES-1:0] top_lat_valid;
  wire [     NUM_SLICES*LAT_W-1:0] top_lat_cycles;

  // First-level TLBs: ITLB of hart h is L1 2h, DTLB is 2h+1
  generate
    for (g = 0; g < NUM_L1; g = g + 1) begin : g_l1
      bsw_l1 #(
          .ENTRIES   ((g % 2 == 0) ? ITLB_ENTRIES : DTLB_ENTRIES),
          .L1_INDEX  (g),
          .HART_INDEX(g / 2),
          .NUM_SLICES(NUM_SLICES),
          .NUM_HARTS (NUM_HARTS),
          .NUM_WALK  (NUM_WALK)
      ) u_l1 (
          .clk               (clk),
          .rst_n             (rst_n),
          .req_valid         (treq_valid[g]),
          .req_ready         (treq_ready[g]),
          .req_id            (treq_id[g*BSW_REQ_ID_W+:BSW_REQ_ID_W]),
          .req_va            (treq_va[g*BSW_VA_W+:BSW_VA_W]),
          .req_priv          (treq_priv[g*BSW_PRIV_W+:BSW_PRIV_W]),
          .req_acc           (treq_acc[g*BSW_ACC_W+:BSW_ACC_W]),
          .req_virt          (treq_virt[g]),
          .req_sum           (treq_sum[g]),
          .req_mxr           (treq_mxr[g]),
          .req_vsum          (treq_vsum[g]),
          .req_vmxr          (treq_vmxr[g]),
          .req_hlv           (treq_hlv[g]),
          .req_hlvx          (treq_hlvx[g]),
          .rsp_valid         (trsp_valid[g]),
          .rsp_ready         (trsp_ready[g]),
          .rsp_id            (trsp_id[g*BSW_REQ_ID_W+:BSW_REQ_ID_W]),
          .rsp_pa            (trsp_pa[g*BSW_PA_W+:BSW_PA_W]),
          .rsp_pbmt          (trsp_pbmt[g*BSW_PBMT_W+:BSW_PBMT_W]),
          .rsp_fault         (trsp_fault[g]),
          .rsp_cause         (trsp_cause[g*BSW_CAUSE_W+:BSW_CAUSE_W]),
          .rsp_gpa           (trsp_gpa[g*BSW_GPA_W+:BSW_GPA_W]),
          .rsp_implicit      (trsp_implicit[g]),
          .rsp_implicit_write(trsp_implicit_write[g]),
          .ctx_valid         (ctx_valid[g/2]),
          .ctx_ready         (top_l1_ctx_ready[g]),
          .ctx_sel           (ctx_sel[(g/2)*BSW_CTX_SEL_W+:BSW_CTX_SEL_W]),
          .ctx_data          (ctx_data[(g/2)*BSW_XLEN+:BSW_XLEN]),
          .space             (top_space[(g/2)*BSW_SPACE_W+:BSW_SPACE_W]),
          .miss_valid        (top_l1_miss_valid[g]),
          .miss_ready        (top_l1_miss_ready[g]),
          .miss_msg          (top_l1_miss_msg[g*BSW_MISS_W+:BSW_MISS_W]),
          .fill_valid        (top_l1_fill_valid[g]),
          .fill_msg          (top_l1_fill_msg[g*BSW_FILL_W+:BSW_FILL_W]),
          .fence_valid       (top_fb_valid),
          .fence_msg         (top_fb_msg),
          .fence_ack         (top_l1_ack[g]),
          .starve            (top_starve[g]),
          .aged              (top_l1_aged[g])
      );
    end
  endgenerate

  // Both L1s of a hart take a context write in the same cycle, so the ITLB's ready
  // stands for the pair. The top-level checker asserts that the two readies agree.
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_ctx
      assign ctx_ready[g] = top_l1_ctx_ready[2*g];
    end
  endgenerate

  // Miss and fill network
  bsw_net #(
      .NUM_L1    (NUM_L1),
      .NUM_SLICES(NUM_SLICES)
  ) u_net (
      .clk           (clk),
      .rst_n         (rst_n),
      .l1_miss_valid (top_l1_miss_valid),
      .l1_miss_ready (top_l1_miss_ready),
      .l1_miss_msg   (top_l1_miss_msg),
      .sl_miss_valid (top_sl_miss_valid),
      .sl_miss_ready (top_sl_miss_ready),
      .sl_miss_msg   (top_sl_miss_msg),
      .sl_fill_valid (top_sl_fill_valid),
      .sl_fill_ready (top_sl_fill_ready),
      .sl_fill_msg   (top_sl_fill_msg),
      .l1_fill_valid (top_l1_fill_valid),
      .l1_fill_msg   (top_l1_fill_msg),
      .fence_next_seq(top_fence_next_seq),
      .miss_aged     (top_miss_aged)
  );

  // Second-level slices
  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_slice
      bsw_slice #(
          .SLICE_INDEX (g),
          .NUM_HARTS   (NUM_HARTS),
          .NUM_WALK    (NUM_WALK),
          .L2_ROWS     (L2_ROWS),
          .L2_WAYS     (L2_WAYS),
          .L2_CAM      (L2_CAM),
          .MSHR_ENTRIES(MSHR_ENTRIES),
          .PWC_ENTRIES (PWC_ENTRIES)
      ) u_slice (
          .clk          (clk),
          .rst_n        (rst_n),
          .miss_valid   (top_sl_miss_valid[g]),
          .miss_ready   (top_sl_miss_ready[g]),
          .miss_msg     (top_sl_miss_msg[g*BSW_MISS_W+:BSW_MISS_W]),
          .fill_valid   (top_sl_fill_valid[g]),
          .fill_ready   (top_sl_fill_ready[g]),
          .fill_msg     (top_sl_fill_msg[g*BSW_FILL_W+:BSW_FILL_W]),
          .fence_valid  (top_fb_valid),
          .fence_msg    (top_fb_msg),
          .fence_ack    (top_slice_ack[g]),
          .aged         (top_slice_aged[g]),
          .ac_hold      (top_ac_hold),
          .ac_issued    (top_ac_issued[g]),
          .ac_waiting   (top_ac_waiting[g]),
          .m_axi_arvalid(m_axi_arvalid[g]),
          .m_axi_arready(m_axi_arready[g]),
          .m_axi_arid   (m_axi_arid[g*BSW_AXI_ID_W+:BSW_AXI_ID_W]),
          .m_axi_araddr (m_axi_araddr[g*BSW_AXI_ADDR_W+:BSW_AXI_ADDR_W]),
          .m_axi_arlen  (m_axi_arlen[g*8+:8]),
          .m_axi_arsize (m_axi_arsize[g*3+:3]),
          .m_axi_arburst(m_axi_arburst[g*2+:2]),
          .m_axi_arlock (m_axi_arlock[g]),
          .m_axi_arcache(m_axi_arcache[g*4+:4]),
          .m_axi_arprot (m_axi_arprot[g*3+:3]),
          .m_axi_rvalid (m_axi_rvalid[g]),
          .m_axi_rready (m_axi_rready[g]),
          .m_axi_rid    (m_axi_rid[g*BSW_AXI_ID_W+:BSW_AXI_ID_W]),
          .m_axi_rdata  (m_axi_rdata[g*BSW_AXI_DATA_W+:BSW_AXI_DATA_W]),
          .m_axi_rresp  (m_axi_rresp[g*2+:2]),
          .m_axi_rlast  (m_axi_rlast[g]),
          .m_axi_awvalid(m_axi_awvalid[g]),
          .m_axi_awready(m_axi_awready[g]),
          .m_axi_awid   (m_axi_awid[g*BSW_AXI_ID_W+:BSW_AXI_ID_W]),
          .m_axi_awaddr (m_axi_awaddr[g*BSW_AXI_ADDR_W+:BSW_AXI_ADDR_W]),
          .m_axi_awlen  (m_axi_awlen[g*8+:8]),
          .m_axi_awsize (m_axi_awsize[g*3+:3]),
          .m_axi_awburst(m_axi_awburst[g*2+:2]),
          .m_axi_awlock (m_axi_awlock[g]),
          .m_axi_awcache(m_axi_awcache[g*4+:4]),
          .m_axi_awprot (m_axi_awprot[g*3+:3]),
          .m_axi_awatop (m_axi_awatop[g*6+:6]),
          .m_axi_wvalid (m_axi_wvalid[g]),
          .m_axi_wready (m_axi_wready[g]),
          .m_axi_wdata  (m_axi_wdata[g*BSW_AXI_DATA_W+:BSW_AXI_DATA_W]),
          .m_axi_wstrb  (m_axi_wstrb[g*(BSW_AXI_DATA_W/8)+:BSW_AXI_DATA_W/8]),
          .m_axi_wlast  (m_axi_wlast[g]),
          .m_axi_bvalid (m_axi_bvalid[g]),
          .m_axi_bready (m_axi_bready[g]),
          .m_axi_bid    (m_axi_bid[g*BSW_AXI_ID_W+:BSW_AXI_ID_W]),
          .m_axi_bresp  (m_axi_bresp[g*2+:2]),
          .pmp_req_valid(pmp_req_valid[g]),
          .pmp_req_ready(pmp_req_ready[g]),
          .pmp_req_pa   (pmp_req_pa[g*BSW_PA_W+:BSW_PA_W]),
          .pmp_req_write(pmp_req_write[g]),
          .pmp_rsp_valid(pmp_rsp_valid[g]),
          .pmp_rsp_deny (pmp_rsp_deny[g]),
          .cnt_l2_hit   (top_cnt_l2_hit[g]),
          .cnt_l2_miss  (top_cnt_l2_miss[g]),
          .cnt_walk_read(top_cnt_walk_read[g]),
          .cnt_ac_issue (top_cnt_ac_issue[g]),
          .cnt_ac_lost  (top_cnt_ac_lost[g])
      );
    end
  endgenerate

  // Shootdown
  bsw_shoot #(
      .NUM_HARTS (NUM_HARTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_shoot (
      .clk           (clk),
      .rst_n         (rst_n),
      .fence_valid   (fence_valid),
      .fence_ready   (fence_ready),
      .fence_type    (fence_type),
      .fence_rs1     (fence_rs1),
      .fence_rs2     (fence_rs2),
      .fence_rs1_x0  (fence_rs1_x0),
      .fence_rs2_x0  (fence_rs2_x0),
      .fence_virt    (fence_virt),
      .fence_vmid    (fence_vmid),
      .fence_done    (fence_done),
      .bcast_en      (top_bcast_en),
      .starve        (top_starve),
      .fb_valid      (top_fb_valid),
      .fb_msg        (top_fb_msg),
      .l1_ack        (top_l1_ack),
      .slice_ack     (top_slice_ack),
      .lat_valid     (top_lat_valid),
      .lat_cycles    (top_lat_cycles),
      .ac_hold       (top_ac_hold),
      .ac_issued     (top_ac_issued),
      .ac_waiting    (top_ac_waiting),
      .fence_next_seq(top_fence_next_seq),
      .miss_aged     (top_miss_aged),
      .l1_aged       (top_l1_aged),
      .slice_aged    (top_slice_aged),
      .aged_hold     (top_aged_hold)
  );

  // Registers
  bsw_regs #(
      .NUM_HARTS (NUM_HARTS),
      .NUM_SLICES(NUM_SLICES),
      .NUM_WALK  (NUM_WALK)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .bcast_en     (top_bcast_en),
      .space        (top_space),
      .cnt_l2_hit   (top_cnt_l2_hit),
      .cnt_l2_miss  (top_cnt_l2_miss),
      .cnt_walk_read(top_cnt_walk_read),
      .cnt_ac_issue (top_cnt_ac_issue),
      .cnt_ac_lost  (top_cnt_ac_lost),
      .lat_valid    (top_lat_valid),
      .lat_cycles   (top_lat_cycles)
  );

endmodule

`default_nettype wire
