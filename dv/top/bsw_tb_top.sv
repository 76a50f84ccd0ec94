// Testbench wrapper of bsw_top

module bsw_tb_top #(
    parameter int NUM_HARTS = 2,
    parameter int NUM_SLICES = 2,
    parameter int NUM_WALK = 2,
    parameter int ITLB_ENTRIES = 8,
    parameter int DTLB_ENTRIES = 8,
    parameter int L2_ROWS = 64,
    parameter int L2_WAYS = 2,
    parameter int L2_CAM = 8,
    parameter int MSHR_ENTRIES = 8,
    parameter int PWC_ENTRIES = 8,
    localparam int NUM_L1 = 2 * NUM_HARTS
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_L1-1:0] treq_valid,
    output wire [NUM_L1-1:0] treq_ready,
    input wire [NUM_L1*4-1:0] treq_id,
    input wire [NUM_L1*64-1:0] treq_va,
    input wire [NUM_L1*2-1:0] treq_priv,
    input wire [NUM_L1*2-1:0] treq_acc,
    input wire [NUM_L1-1:0] treq_virt,
    input wire [NUM_L1-1:0] treq_sum,
    input wire [NUM_L1-1:0] treq_mxr,
    input wire [NUM_L1-1:0] treq_vsum,
    input wire [NUM_L1-1:0] treq_vmxr,
    input wire [NUM_L1-1:0] treq_hlv,
    input wire [NUM_L1-1:0] treq_hlvx,
    output wire [NUM_L1-1:0] trsp_valid,
    input wire [NUM_L1-1:0] trsp_ready,
    output wire [NUM_L1*4-1:0] trsp_id,
    output wire [NUM_L1*56-1:0] trsp_pa,
    output wire [NUM_L1*2-1:0] trsp_pbmt,
    output wire [NUM_L1-1:0] trsp_fault,
    output wire [NUM_L1*5-1:0] trsp_cause,
    output wire [NUM_L1*50-1:0] trsp_gpa,
    output wire [NUM_L1-1:0] trsp_implicit,
    output wire [NUM_L1-1:0] trsp_implicit_write,
    input wire [NUM_HARTS-1:0] ctx_valid,
    output wire [NUM_HARTS-1:0] ctx_ready,
    input wire [NUM_HARTS*3-1:0] ctx_sel,
    input wire [NUM_HARTS*64-1:0] ctx_data,
    input wire [NUM_HARTS-1:0] fence_valid,
    output wire [NUM_HARTS-1:0] fence_ready,
    input wire [NUM_HARTS*3-1:0] fence_type,
    input wire [NUM_HARTS*64-1:0] fence_rs1,
    input wire [NUM_HARTS*64-1:0] fence_rs2,
    input wire [NUM_HARTS-1:0] fence_rs1_x0,
    input wire [NUM_HARTS-1:0] fence_rs2_x0,
    input wire [NUM_HARTS-1:0] fence_virt,
    input wire [NUM_HARTS*14-1:0] fence_vmid,
    output wire [NUM_HARTS-1:0] fence_done,
    output wire [NUM_SLICES-1:0] pmp_req_valid,
    input wire [NUM_SLICES-1:0] pmp_req_ready,
    output wire [NUM_SLICES*56-1:0] pmp_req_pa,
    output wire [NUM_SLICES-1:0] pmp_req_write,
    input wire [NUM_SLICES-1:0] pmp_rsp_valid,
    input wire [NUM_SLICES-1:0] pmp_rsp_deny,
    input wire [11:0] s_apb_paddr,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [31:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire m_axi0_arvalid,
    input wire m_axi0_arready,
    output wire [2:0] m_axi0_arid,
    output wire [55:0] m_axi0_araddr,
    output wire [7:0] m_axi0_arlen,
    output wire [2:0] m_axi0_arsize,
    output wire [1:0] m_axi0_arburst,
    output wire m_axi0_arlock,
    output wire [3:0] m_axi0_arcache,
    output wire [2:0] m_axi0_arprot,
    input wire m_axi0_rvalid,
    output wire m_axi0_rready,
    input wire [2:0] m_axi0_rid,
    input wire [63:0] m_axi0_rdata,
    input wire [1:0] m_axi0_rresp,
    input wire m_axi0_rlast,
    output wire m_axi0_awvalid,
    input wire m_axi0_awready,
    output wire [2:0] m_axi0_awid,
    output wire [55:0] m_axi0_awaddr,
    output wire [7:0] m_axi0_awlen,
    output wire [2:0] m_axi0_awsize,
    output wire [1:0] m_axi0_awburst,
    output wire m_axi0_awlock,
    output wire [3:0] m_axi0_awcache,
    output wire [2:0] m_axi0_awprot,
    output wire [5:0] m_axi0_awatop,
    output wire m_axi0_wvalid,
    input wire m_axi0_wready,
    output wire [63:0] m_axi0_wdata,
    output wire [7:0] m_axi0_wstrb,
    output wire m_axi0_wlast,
    input wire m_axi0_bvalid,
    output wire m_axi0_bready,
    input wire [2:0] m_axi0_bid,
    input wire [1:0] m_axi0_bresp,
    output wire m_axi1_arvalid,
    input wire m_axi1_arready,
    output wire [2:0] m_axi1_arid,
    output wire [55:0] m_axi1_araddr,
    output wire [7:0] m_axi1_arlen,
    output wire [2:0] m_axi1_arsize,
    output wire [1:0] m_axi1_arburst,
    output wire m_axi1_arlock,
    output wire [3:0] m_axi1_arcache,
    output wire [2:0] m_axi1_arprot,
    input wire m_axi1_rvalid,
    output wire m_axi1_rready,
    input wire [2:0] m_axi1_rid,
    input wire [63:0] m_axi1_rdata,
    input wire [1:0] m_axi1_rresp,
    input wire m_axi1_rlast,
    output wire m_axi1_awvalid,
    input wire m_axi1_awready,
    output wire [2:0] m_axi1_awid,
    output wire [55:0] m_axi1_awaddr,
    output wire [7:0] m_axi1_awlen,
    output wire [2:0] m_axi1_awsize,
    output wire [1:0] m_axi1_awburst,
    output wire m_axi1_awlock,
    output wire [3:0] m_axi1_awcache,
    output wire [2:0] m_axi1_awprot,
    output wire [5:0] m_axi1_awatop,
    output wire m_axi1_wvalid,
    input wire m_axi1_wready,
    output wire [63:0] m_axi1_wdata,
    output wire [7:0] m_axi1_wstrb,
    output wire m_axi1_wlast,
    input wire m_axi1_bvalid,
    output wire m_axi1_bready,
    input wire [2:0] m_axi1_bid,
    input wire [1:0] m_axi1_bresp,
    output wire m_axi2_arvalid,
    input wire m_axi2_arready,
    output wire [2:0] m_axi2_arid,
    output wire [55:0] m_axi2_araddr,
    output wire [7:0] m_axi2_arlen,
    output wire [2:0] m_axi2_arsize,
    output wire [1:0] m_axi2_arburst,
    output wire m_axi2_arlock,
    output wire [3:0] m_axi2_arcache,
    output wire [2:0] m_axi2_arprot,
    input wire m_axi2_rvalid,
    output wire m_axi2_rready,
    input wire [2:0] m_axi2_rid,
    input wire [63:0] m_axi2_rdata,
    input wire [1:0] m_axi2_rresp,
    input wire m_axi2_rlast,
    output wire m_axi2_awvalid,
    input wire m_axi2_awready,
    output wire [2:0] m_axi2_awid,
    output wire [55:0] m_axi2_awaddr,
    output wire [7:0] m_axi2_awlen,
    output wire [2:0] m_axi2_awsize,
    output wire [1:0] m_axi2_awburst,
    output wire m_axi2_awlock,
    output wire [3:0] m_axi2_awcache,
    output wire [2:0] m_axi2_awprot,
    output wire [5:0] m_axi2_awatop,
    output wire m_axi2_wvalid,
    input wire m_axi2_wready,
    output wire [63:0] m_axi2_wdata,
    output wire [7:0] m_axi2_wstrb,
    output wire m_axi2_wlast,
    input wire m_axi2_bvalid,
    output wire m_axi2_bready,
    input wire [2:0] m_axi2_bid,
    input wire [1:0] m_axi2_bresp,
    output wire m_axi3_arvalid,
    input wire m_axi3_arready,
    output wire [2:0] m_axi3_arid,
    output wire [55:0] m_axi3_araddr,
    output wire [7:0] m_axi3_arlen,
    output wire [2:0] m_axi3_arsize,
    output wire [1:0] m_axi3_arburst,
    output wire m_axi3_arlock,
    output wire [3:0] m_axi3_arcache,
    output wire [2:0] m_axi3_arprot,
    input wire m_axi3_rvalid,
    output wire m_axi3_rready,
    input wire [2:0] m_axi3_rid,
    input wire [63:0] m_axi3_rdata,
    input wire [1:0] m_axi3_rresp,
    input wire m_axi3_rlast,
    output wire m_axi3_awvalid,
    input wire m_axi3_awready,
    output wire [2:0] m_axi3_awid,
    output wire [55:0] m_axi3_awaddr,
    output wire [7:0] m_axi3_awlen,
    output wire [2:0] m_axi3_awsize,
    output wire [1:0] m_axi3_awburst,
    output wire m_axi3_awlock,
    output wire [3:0] m_axi3_awcache,
    output wire [2:0] m_axi3_awprot,
    output wire [5:0] m_axi3_awatop,
    output wire m_axi3_wvalid,
    input wire m_axi3_wready,
    output wire [63:0] m_axi3_wdata,
    output wire [7:0] m_axi3_wstrb,
    output wire m_axi3_wlast,
    input wire m_axi3_bvalid,
    output wire m_axi3_bready,
    input wire [2:0] m_axi3_bid,
    input wire [1:0] m_axi3_bresp
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam int MAX_SLICES = 4;

  // Flattened AXI vectors, padded to four slices
  wire [MAX_SLICES*(1)-1:0] axi_arvalid;
  wire [MAX_SLICES*(1)-1:0] axi_arready;
  wire [MAX_SLICES*(BSW_AXI_ID_W)-1:0] axi_arid;
  wire [MAX_SLICES*(BSW_AXI_ADDR_W)-1:0] axi_araddr;
  wire [MAX_SLICES*(8)-1:0] axi_arlen;
  wire [MAX_SLICES*(3)-1:0] axi_arsize;
  wire [MAX_SLICES*(2)-1:0] axi_arburst;
  wire [MAX_SLICES*(1)-1:0] axi_arlock;
  wire [MAX_SLICES*(4)-1:0] axi_arcache;
  wire [MAX_SLICES*(3)-1:0] axi_arprot;
  wire [MAX_SLICES*(1)-1:0] axi_rvalid;
  wire [MAX_SLICES*(1)-1:0] axi_rready;
  wire [MAX_SLICES*(BSW_AXI_ID_W)-1:0] axi_rid;
  wire [MAX_SLICES*(BSW_AXI_DATA_W)-1:0] axi_rdata;
  wire [MAX_SLICES*(2)-1:0] axi_rresp;
  wire [MAX_SLICES*(1)-1:0] axi_rlast;
  wire [MAX_SLICES*(1)-1:0] axi_awvalid;
  wire [MAX_SLICES*(1)-1:0] axi_awready;
  wire [MAX_SLICES*(BSW_AXI_ID_W)-1:0] axi_awid;
  wire [MAX_SLICES*(BSW_AXI_ADDR_W)-1:0] axi_awaddr;
  wire [MAX_SLICES*(8)-1:0] axi_awlen;
  wire [MAX_SLICES*(3)-1:0] axi_awsize;
  wire [MAX_SLICES*(2)-1:0] axi_awburst;
  wire [MAX_SLICES*(1)-1:0] axi_awlock;
  wire [MAX_SLICES*(4)-1:0] axi_awcache;
  wire [MAX_SLICES*(3)-1:0] axi_awprot;
  wire [MAX_SLICES*(6)-1:0] axi_awatop;
  wire [MAX_SLICES*(1)-1:0] axi_wvalid;
  wire [MAX_SLICES*(1)-1:0] axi_wready;
  wire [MAX_SLICES*(BSW_AXI_DATA_W)-1:0] axi_wdata;
  wire [MAX_SLICES*(8)-1:0] axi_wstrb;
  wire [MAX_SLICES*(1)-1:0] axi_wlast;
  wire [MAX_SLICES*(1)-1:0] axi_bvalid;
  wire [MAX_SLICES*(1)-1:0] axi_bready;
  wire [MAX_SLICES*(BSW_AXI_ID_W)-1:0] axi_bid;
  wire [MAX_SLICES*(2)-1:0] axi_bresp;

  // Split the managers into per-slice names for cocotbext-axi
  assign m_axi0_arvalid = axi_arvalid[0*(1) +: (1)];
  assign axi_arready[0*(1) +: (1)] = m_axi0_arready;
  assign m_axi0_arid = axi_arid[0*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)];
  assign m_axi0_araddr = axi_araddr[0*(BSW_AXI_ADDR_W) +: (BSW_AXI_ADDR_W)];
  assign m_axi0_arlen = axi_arlen[0*(8) +: (8)];
  assign m_axi0_arsize = axi_arsize[0*(3) +: (3)];
  assign m_axi0_arburst = axi_arburst[0*(2) +: (2)];
  assign m_axi0_arlock = axi_arlock[0*(1) +: (1)];
  assign m_axi0_arcache = axi_arcache[0*(4) +: (4)];
  assign m_axi0_arprot = axi_arprot[0*(3) +: (3)];
  assign axi_rvalid[0*(1) +: (1)] = m_axi0_rvalid;
  assign m_axi0_rready = axi_rready[0*(1) +: (1)];
  assign axi_rid[0*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)] = m_axi0_rid;
  assign axi_rdata[0*(BSW_AXI_DATA_W) +: (BSW_AXI_DATA_W)] = m_axi0_rdata;
  assign axi_rresp[0*(2) +: (2)] = m_axi0_rresp;
  assign axi_rlast[0*(1) +: (1)] = m_axi0_rlast;
  assign m_axi0_awvalid = axi_awvalid[0*(1) +: (1)];
  assign axi_awready[0*(1) +: (1)] = m_axi0_awready;
  assign m_axi0_awid = axi_awid[0*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)];
  assign m_axi0_awaddr = axi_awaddr[0*(BSW_AXI_ADDR_W) +: (BSW_AXI_ADDR_W)];
  assign m_axi0_awlen = axi_awlen[0*(8) +: (8)];
  assign m_axi0_awsize = axi_awsize[0*(3) +: (3)];
  assign m_axi0_awburst = axi_awburst[0*(2) +: (2)];
  assign m_axi0_awlock = axi_awlock[0*(1) +: (1)];
  assign m_axi0_awcache = axi_awcache[0*(4) +: (4)];
  assign m_axi0_awprot = axi_awprot[0*(3) +: (3)];
  assign m_axi0_awatop = axi_awatop[0*(6) +: (6)];
  assign m_axi0_wvalid = axi_wvalid[0*(1) +: (1)];
  assign axi_wready[0*(1) +: (1)] = m_axi0_wready;
  assign m_axi0_wdata = axi_wdata[0*(BSW_AXI_DATA_W) +: (BSW_AXI_DATA_W)];
  assign m_axi0_wstrb = axi_wstrb[0*(8) +: (8)];
  assign m_axi0_wlast = axi_wlast[0*(1) +: (1)];
  assign axi_bvalid[0*(1) +: (1)] = m_axi0_bvalid;
  assign m_axi0_bready = axi_bready[0*(1) +: (1)];
  assign axi_bid[0*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)] = m_axi0_bid;
  assign axi_bresp[0*(2) +: (2)] = m_axi0_bresp;
  assign m_axi1_arvalid = axi_arvalid[1*(1) +: (1)];
  assign axi_arready[1*(1) +: (1)] = m_axi1_arready;
  assign m_axi1_arid = axi_arid[1*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)];
  assign m_axi1_araddr = axi_araddr[1*(BSW_AXI_ADDR_W) +: (BSW_AXI_ADDR_W)];
  assign m_axi1_arlen = axi_arlen[1*(8) +: (8)];
  assign m_axi1_arsize = axi_arsize[1*(3) +: (3)];
  assign m_axi1_arburst = axi_arburst[1*(2) +: (2)];
  assign m_axi1_arlock = axi_arlock[1*(1) +: (1)];
  assign m_axi1_arcache = axi_arcache[1*(4) +: (4)];
  assign m_axi1_arprot = axi_arprot[1*(3) +: (3)];
  assign axi_rvalid[1*(1) +: (1)] = m_axi1_rvalid;
  assign m_axi1_rready = axi_rready[1*(1) +: (1)];
  assign axi_rid[1*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)] = m_axi1_rid;
  assign axi_rdata[1*(BSW_AXI_DATA_W) +: (BSW_AXI_DATA_W)] = m_axi1_rdata;
  assign axi_rresp[1*(2) +: (2)] = m_axi1_rresp;
  assign axi_rlast[1*(1) +: (1)] = m_axi1_rlast;
  assign m_axi1_awvalid = axi_awvalid[1*(1) +: (1)];
  assign axi_awready[1*(1) +: (1)] = m_axi1_awready;
  assign m_axi1_awid = axi_awid[1*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)];
  assign m_axi1_awaddr = axi_awaddr[1*(BSW_AXI_ADDR_W) +: (BSW_AXI_ADDR_W)];
  assign m_axi1_awlen = axi_awlen[1*(8) +: (8)];
  assign m_axi1_awsize = axi_awsize[1*(3) +: (3)];
  assign m_axi1_awburst = axi_awburst[1*(2) +: (2)];
  assign m_axi1_awlock = axi_awlock[1*(1) +: (1)];
  assign m_axi1_awcache = axi_awcache[1*(4) +: (4)];
  assign m_axi1_awprot = axi_awprot[1*(3) +: (3)];
  assign m_axi1_awatop = axi_awatop[1*(6) +: (6)];
  assign m_axi1_wvalid = axi_wvalid[1*(1) +: (1)];
  assign axi_wready[1*(1) +: (1)] = m_axi1_wready;
  assign m_axi1_wdata = axi_wdata[1*(BSW_AXI_DATA_W) +: (BSW_AXI_DATA_W)];
  assign m_axi1_wstrb = axi_wstrb[1*(8) +: (8)];
  assign m_axi1_wlast = axi_wlast[1*(1) +: (1)];
  assign axi_bvalid[1*(1) +: (1)] = m_axi1_bvalid;
  assign m_axi1_bready = axi_bready[1*(1) +: (1)];
  assign axi_bid[1*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)] = m_axi1_bid;
  assign axi_bresp[1*(2) +: (2)] = m_axi1_bresp;
  assign m_axi2_arvalid = axi_arvalid[2*(1) +: (1)];
  assign axi_arready[2*(1) +: (1)] = m_axi2_arready;
  assign m_axi2_arid = axi_arid[2*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)];
  assign m_axi2_araddr = axi_araddr[2*(BSW_AXI_ADDR_W) +: (BSW_AXI_ADDR_W)];
  assign m_axi2_arlen = axi_arlen[2*(8) +: (8)];
  assign m_axi2_arsize = axi_arsize[2*(3) +: (3)];
  assign m_axi2_arburst = axi_arburst[2*(2) +: (2)];
  assign m_axi2_arlock = axi_arlock[2*(1) +: (1)];
  assign m_axi2_arcache = axi_arcache[2*(4) +: (4)];
  assign m_axi2_arprot = axi_arprot[2*(3) +: (3)];
  assign axi_rvalid[2*(1) +: (1)] = m_axi2_rvalid;
  assign m_axi2_rready = axi_rready[2*(1) +: (1)];
  assign axi_rid[2*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)] = m_axi2_rid;
  assign axi_rdata[2*(BSW_AXI_DATA_W) +: (BSW_AXI_DATA_W)] = m_axi2_rdata;
  assign axi_rresp[2*(2) +: (2)] = m_axi2_rresp;
  assign axi_rlast[2*(1) +: (1)] = m_axi2_rlast;
  assign m_axi2_awvalid = axi_awvalid[2*(1) +: (1)];
  assign axi_awready[2*(1) +: (1)] = m_axi2_awready;
  assign m_axi2_awid = axi_awid[2*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)];
  assign m_axi2_awaddr = axi_awaddr[2*(BSW_AXI_ADDR_W) +: (BSW_AXI_ADDR_W)];
  assign m_axi2_awlen = axi_awlen[2*(8) +: (8)];
  assign m_axi2_awsize = axi_awsize[2*(3) +: (3)];
  assign m_axi2_awburst = axi_awburst[2*(2) +: (2)];
  assign m_axi2_awlock = axi_awlock[2*(1) +: (1)];
  assign m_axi2_awcache = axi_awcache[2*(4) +: (4)];
  assign m_axi2_awprot = axi_awprot[2*(3) +: (3)];
  assign m_axi2_awatop = axi_awatop[2*(6) +: (6)];
  assign m_axi2_wvalid = axi_wvalid[2*(1) +: (1)];
  assign axi_wready[2*(1) +: (1)] = m_axi2_wready;
  assign m_axi2_wdata = axi_wdata[2*(BSW_AXI_DATA_W) +: (BSW_AXI_DATA_W)];
  assign m_axi2_wstrb = axi_wstrb[2*(8) +: (8)];
  assign m_axi2_wlast = axi_wlast[2*(1) +: (1)];
  assign axi_bvalid[2*(1) +: (1)] = m_axi2_bvalid;
  assign m_axi2_bready = axi_bready[2*(1) +: (1)];
  assign axi_bid[2*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)] = m_axi2_bid;
  assign axi_bresp[2*(2) +: (2)] = m_axi2_bresp;
  assign m_axi3_arvalid = axi_arvalid[3*(1) +: (1)];
  assign axi_arready[3*(1) +: (1)] = m_axi3_arready;
  assign m_axi3_arid = axi_arid[3*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)];
  assign m_axi3_araddr = axi_araddr[3*(BSW_AXI_ADDR_W) +: (BSW_AXI_ADDR_W)];
  assign m_axi3_arlen = axi_arlen[3*(8) +: (8)];
  assign m_axi3_arsize = axi_arsize[3*(3) +: (3)];
  assign m_axi3_arburst = axi_arburst[3*(2) +: (2)];
  assign m_axi3_arlock = axi_arlock[3*(1) +: (1)];
  assign m_axi3_arcache = axi_arcache[3*(4) +: (4)];
  assign m_axi3_arprot = axi_arprot[3*(3) +: (3)];
  assign axi_rvalid[3*(1) +: (1)] = m_axi3_rvalid;
  assign m_axi3_rready = axi_rready[3*(1) +: (1)];
  assign axi_rid[3*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)] = m_axi3_rid;
  assign axi_rdata[3*(BSW_AXI_DATA_W) +: (BSW_AXI_DATA_W)] = m_axi3_rdata;
  assign axi_rresp[3*(2) +: (2)] = m_axi3_rresp;
  assign axi_rlast[3*(1) +: (1)] = m_axi3_rlast;
  assign m_axi3_awvalid = axi_awvalid[3*(1) +: (1)];
  assign axi_awready[3*(1) +: (1)] = m_axi3_awready;
  assign m_axi3_awid = axi_awid[3*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)];
  assign m_axi3_awaddr = axi_awaddr[3*(BSW_AXI_ADDR_W) +: (BSW_AXI_ADDR_W)];
  assign m_axi3_awlen = axi_awlen[3*(8) +: (8)];
  assign m_axi3_awsize = axi_awsize[3*(3) +: (3)];
  assign m_axi3_awburst = axi_awburst[3*(2) +: (2)];
  assign m_axi3_awlock = axi_awlock[3*(1) +: (1)];
  assign m_axi3_awcache = axi_awcache[3*(4) +: (4)];
  assign m_axi3_awprot = axi_awprot[3*(3) +: (3)];
  assign m_axi3_awatop = axi_awatop[3*(6) +: (6)];
  assign m_axi3_wvalid = axi_wvalid[3*(1) +: (1)];
  assign axi_wready[3*(1) +: (1)] = m_axi3_wready;
  assign m_axi3_wdata = axi_wdata[3*(BSW_AXI_DATA_W) +: (BSW_AXI_DATA_W)];
  assign m_axi3_wstrb = axi_wstrb[3*(8) +: (8)];
  assign m_axi3_wlast = axi_wlast[3*(1) +: (1)];
  assign axi_bvalid[3*(1) +: (1)] = m_axi3_bvalid;
  assign m_axi3_bready = axi_bready[3*(1) +: (1)];
  assign axi_bid[3*(BSW_AXI_ID_W) +: (BSW_AXI_ID_W)] = m_axi3_bid;
  assign axi_bresp[3*(2) +: (2)] = m_axi3_bresp;

  // Tie off the managers of absent slices
  generate
    if (NUM_SLICES < MAX_SLICES) begin : g_pad
      assign axi_arvalid[MAX_SLICES*(1)-1:NUM_SLICES*(1)] = '0;
      assign axi_arid[MAX_SLICES*(BSW_AXI_ID_W)-1:NUM_SLICES*(BSW_AXI_ID_W)] = '0;
      assign axi_araddr[MAX_SLICES*(BSW_AXI_ADDR_W)-1:NUM_SLICES*(BSW_AXI_ADDR_W)] = '0;
      assign axi_arlen[MAX_SLICES*(8)-1:NUM_SLICES*(8)] = '0;
      assign axi_arsize[MAX_SLICES*(3)-1:NUM_SLICES*(3)] = '0;
      assign axi_arburst[MAX_SLICES*(2)-1:NUM_SLICES*(2)] = '0;
      assign axi_arlock[MAX_SLICES*(1)-1:NUM_SLICES*(1)] = '0;
      assign axi_arcache[MAX_SLICES*(4)-1:NUM_SLICES*(4)] = '0;
      assign axi_arprot[MAX_SLICES*(3)-1:NUM_SLICES*(3)] = '0;
      assign axi_rready[MAX_SLICES*(1)-1:NUM_SLICES*(1)] = '0;
      assign axi_awvalid[MAX_SLICES*(1)-1:NUM_SLICES*(1)] = '0;
      assign axi_awid[MAX_SLICES*(BSW_AXI_ID_W)-1:NUM_SLICES*(BSW_AXI_ID_W)] = '0;
      assign axi_awaddr[MAX_SLICES*(BSW_AXI_ADDR_W)-1:NUM_SLICES*(BSW_AXI_ADDR_W)] = '0;
      assign axi_awlen[MAX_SLICES*(8)-1:NUM_SLICES*(8)] = '0;
      assign axi_awsize[MAX_SLICES*(3)-1:NUM_SLICES*(3)] = '0;
      assign axi_awburst[MAX_SLICES*(2)-1:NUM_SLICES*(2)] = '0;
      assign axi_awlock[MAX_SLICES*(1)-1:NUM_SLICES*(1)] = '0;
      assign axi_awcache[MAX_SLICES*(4)-1:NUM_SLICES*(4)] = '0;
      assign axi_awprot[MAX_SLICES*(3)-1:NUM_SLICES*(3)] = '0;
      assign axi_awatop[MAX_SLICES*(6)-1:NUM_SLICES*(6)] = '0;
      assign axi_wvalid[MAX_SLICES*(1)-1:NUM_SLICES*(1)] = '0;
      assign axi_wdata[MAX_SLICES*(BSW_AXI_DATA_W)-1:NUM_SLICES*(BSW_AXI_DATA_W)] = '0;
      assign axi_wstrb[MAX_SLICES*(8)-1:NUM_SLICES*(8)] = '0;
      assign axi_wlast[MAX_SLICES*(1)-1:NUM_SLICES*(1)] = '0;
      assign axi_bready[MAX_SLICES*(1)-1:NUM_SLICES*(1)] = '0;
    end
  endgenerate

  // Aged hold of the shootdown unit and the network's own aged flag, read by the age tests. Their
  // values are only observed and never decide an expected result.
  wire obs_aged_hold = u_top.top_aged_hold;
  wire obs_net_aged = u_top.top_miss_aged;

  // Unit boundaries of every miss, read by the miss tracer only
  wire [NUM_L1-1:0] obs_l1_miss_valid;
  wire [NUM_L1-1:0] obs_l1_miss_ready;
  wire [NUM_L1-1:0] obs_l1_fill_valid;
  wire [NUM_L1*BSW_MISS_ID_W-1:0] obs_l1_miss_id;
  wire [NUM_L1*BSW_VPN_W-1:0] obs_l1_miss_vpn;
  wire [NUM_L1*BSW_MISS_ID_W-1:0] obs_l1_fill_id;
  wire [NUM_L1*2-1:0] obs_l1_fill_kind;
  wire [NUM_SLICES-1:0] obs_sl_miss_valid;
  wire [NUM_SLICES-1:0] obs_sl_miss_ready;
  wire [NUM_SLICES-1:0] obs_sl_fill_fire;
  wire [NUM_SLICES*BSW_MISS_ID_W-1:0] obs_sl_miss_id;
  wire [NUM_SLICES*BSW_MISS_ID_W-1:0] obs_sl_fill_id;
  wire [NUM_SLICES*2-1:0] obs_sl_fill_kind;
  wire [NUM_SLICES-1:0] obs_park_push;
  wire [NUM_SLICES-1:0] obs_park_pop;
  wire [NUM_SLICES-1:0] obs_mshr_alloc;
  wire [NUM_SLICES*BSW_MISS_ID_W-1:0] obs_p3_id;
  wire [NUM_SLICES*BSW_MISS_ID_W-1:0] obs_park_head_id;
  wire [NUM_SLICES*3-1:0] obs_park_count;
  wire [NUM_SLICES*BSW_MSHR_COUNT_W-1:0] obs_mshr_free;
  wire [NUM_SLICES-1:0] obs_walk_issue;
  wire [NUM_SLICES*BSW_MISS_ID_W-1:0] obs_walk_issue_id;
  wire [NUM_SLICES*BSW_WREQ_MSHR_W-1:0] obs_walk_issue_entry;
  wire [NUM_SLICES-1:0] obs_walk_done;
  wire [NUM_SLICES*BSW_WREQ_MSHR_W-1:0] obs_walk_done_entry;
  wire [NUM_SLICES*NUM_WALK-1:0] obs_eng_idle;
  wire [NUM_SLICES*NUM_WALK-1:0] obs_read_fire;
  wire [NUM_SLICES*NUM_WALK-1:0] obs_read_atomic;
  wire [NUM_SLICES*NUM_WALK-1:0] obs_read_done;
  wire [NUM_SLICES*NUM_WALK-1:0] obs_ac_lost;
  wire [NUM_SLICES-1:0] obs_fence_start;
  wire [NUM_SLICES-1:0] obs_fence_finish;

  genvar obs_index;

  assign obs_l1_miss_valid = u_top.top_l1_miss_valid;
  assign obs_l1_miss_ready = u_top.top_l1_miss_ready;
  assign obs_l1_fill_valid = u_top.top_l1_fill_valid;
  assign obs_sl_miss_valid = u_top.top_sl_miss_valid;
  assign obs_sl_miss_ready = u_top.top_sl_miss_ready;
  assign obs_sl_fill_fire = u_top.top_sl_fill_valid & u_top.top_sl_fill_ready;

  generate
    for (obs_index = 0; obs_index < NUM_L1; obs_index++) begin : g_obs_l1
      assign obs_l1_miss_id[obs_index*BSW_MISS_ID_W+:BSW_MISS_ID_W] =
          u_top.top_l1_miss_msg[obs_index*BSW_MISS_W+BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
      assign obs_l1_miss_vpn[obs_index*BSW_VPN_W+:BSW_VPN_W] =
          u_top.top_l1_miss_msg[obs_index*BSW_MISS_W+BSW_MISS_VPN_LSB+:BSW_VPN_W];
      assign obs_l1_fill_id[obs_index*BSW_MISS_ID_W+:BSW_MISS_ID_W] =
          u_top.top_l1_fill_msg[obs_index*BSW_FILL_W+BSW_FILL_ID_LSB+:BSW_MISS_ID_W];
      assign obs_l1_fill_kind[obs_index*2+:2] =
          u_top.top_l1_fill_msg[obs_index*BSW_FILL_W+BSW_FILL_KIND_LSB+:2];
    end
    for (obs_index = 0; obs_index < NUM_SLICES; obs_index++) begin : g_obs_slice
      assign obs_sl_miss_id[obs_index*BSW_MISS_ID_W+:BSW_MISS_ID_W] =
          u_top.top_sl_miss_msg[obs_index*BSW_MISS_W+BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
      assign obs_sl_fill_id[obs_index*BSW_MISS_ID_W+:BSW_MISS_ID_W] =
          u_top.top_sl_fill_msg[obs_index*BSW_FILL_W+BSW_FILL_ID_LSB+:BSW_MISS_ID_W];
      assign obs_sl_fill_kind[obs_index*2+:2] =
          u_top.top_sl_fill_msg[obs_index*BSW_FILL_W+BSW_FILL_KIND_LSB+:2];
      assign obs_park_push[obs_index] = u_top.g_slice[obs_index].u_slice.u_l2.park_push;
      assign obs_park_pop[obs_index] = u_top.g_slice[obs_index].u_slice.u_l2.park_pop;
      assign obs_mshr_alloc[obs_index] = u_top.g_slice[obs_index].u_slice.mshr_alloc_valid &&
          u_top.g_slice[obs_index].u_slice.mshr_alloc_ready;
      assign obs_p3_id[obs_index*BSW_MISS_ID_W+:BSW_MISS_ID_W] =
          u_top.g_slice[obs_index].u_slice.u_l2.p3_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
      assign obs_park_head_id[obs_index*BSW_MISS_ID_W+:BSW_MISS_ID_W] =
          u_top.g_slice[obs_index].u_slice.u_l2.park_head_msg[BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
      assign obs_park_count[obs_index*3+:3] = u_top.g_slice[obs_index].u_slice.u_l2.park_count;
      assign obs_mshr_free[obs_index*BSW_MSHR_COUNT_W+:BSW_MSHR_COUNT_W] =
          u_top.g_slice[obs_index].u_slice.mshr_free_count;
      assign obs_walk_issue[obs_index] = u_top.g_slice[obs_index].u_slice.walk_req_valid &&
          u_top.g_slice[obs_index].u_slice.walk_req_ready;
      assign obs_walk_issue_id[obs_index*BSW_MISS_ID_W+:BSW_MISS_ID_W] =
          u_top.g_slice[obs_index].u_slice.walk_req_msg[BSW_WREQ_MISS_LSB+BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
      assign obs_walk_issue_entry[obs_index*BSW_WREQ_MSHR_W+:BSW_WREQ_MSHR_W] =
          u_top.g_slice[obs_index].u_slice.walk_req_msg[BSW_WREQ_MSHR_LSB+:BSW_WREQ_MSHR_W];
      assign obs_walk_done[obs_index] = u_top.g_slice[obs_index].u_slice.walk_rsp_valid &&
          u_top.g_slice[obs_index].u_slice.walk_rsp_ready;
      assign obs_walk_done_entry[obs_index*BSW_WREQ_MSHR_W+:BSW_WREQ_MSHR_W] =
          u_top.g_slice[obs_index].u_slice.walk_rsp_msg[BSW_WRSP_MSHR_LSB+:BSW_WREQ_MSHR_W];
      assign obs_eng_idle[obs_index*NUM_WALK+:NUM_WALK] = u_top.g_slice[obs_index].u_slice.u_walk.eng_idle;
      assign obs_read_fire[obs_index*NUM_WALK+:NUM_WALK] =
          u_top.g_slice[obs_index].u_slice.mem_req_valid & u_top.g_slice[obs_index].u_slice.mem_req_ready;
      assign obs_read_atomic[obs_index*NUM_WALK+:NUM_WALK] = u_top.g_slice[obs_index].u_slice.mem_req_atomic;
      assign obs_read_done[obs_index*NUM_WALK+:NUM_WALK] = u_top.g_slice[obs_index].u_slice.mem_rsp_valid;
      assign obs_ac_lost[obs_index*NUM_WALK+:NUM_WALK] = u_top.g_slice[obs_index].u_slice.u_walk.eng_ac_lost;
      assign obs_fence_start[obs_index] = u_top.g_slice[obs_index].u_slice.sf_start_valid;
      assign obs_fence_finish[obs_index] = u_top.g_slice[obs_index].u_slice.sf_finish_valid;
    end
  endgenerate

  // Walk result port of each slice and the fence finish that it meets, read by the walk result
  // tests to prove which cycle a fence met. The walk unit and the MSHR judge a finish in the cycle
  // after sf_finish_valid, from their boundary registers, so that cycle is the one shown. The kind
  // is logged only.
  wire [NUM_SLICES-1:0] obs_walk_rsp_valid;
  wire [NUM_SLICES-1:0] obs_walk_rsp_ready;
  wire [NUM_SLICES*2-1:0] obs_walk_rsp_kind;
  wire [NUM_SLICES-1:0] obs_walk_fence_finish;

  generate
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_obs_walk
      assign obs_walk_rsp_valid[s] = u_top.g_slice[s].u_slice.walk_rsp_valid;
      assign obs_walk_rsp_ready[s] = u_top.g_slice[s].u_slice.walk_rsp_ready;
      assign obs_walk_rsp_kind[s*2+:2] =
          u_top.g_slice[s].u_slice.walk_rsp_msg[BSW_WRSP_FILL_LSB+BSW_FILL_KIND_LSB+:2];
      assign obs_walk_fence_finish[s] = u_top.g_slice[s].u_slice.u_walk.sf_finish_q;
    end
  endgenerate

  // Fill in P2 of each slice's L2 and its page, read by the fence timing test to count the fence
  // starts that meet a fill in that cycle. The count only shows that the case reached the cycle.
  wire [NUM_SLICES-1:0] obs_fill_p2;
  wire [NUM_SLICES*BSW_VPN_W-1:0] obs_fill_p2_vpn;

  generate
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_obs_fill
      assign obs_fill_p2[s] = u_top.g_slice[s].u_slice.u_l2.p2_valid &&
          (u_top.g_slice[s].u_slice.u_l2.p2_op == BSW_L2_OP_FILL ||
           u_top.g_slice[s].u_slice.u_l2.p2_op == BSW_L2_OP_INSTALL ||
           u_top.g_slice[s].u_slice.u_l2.p2_op == BSW_L2_OP_CAMFILL);
      assign obs_fill_p2_vpn[s*BSW_VPN_W+:BSW_VPN_W] = u_top.g_slice[s].u_slice.u_l2.p2_vpn;
    end
  endgenerate

  // Hold the clock of the block low until reset has been asserted
  // The simulator starts clk from a random value and can take it as a rising edge at time 0, before
  // any reset, so the bound checkers would sample random state.
  logic clk_run = 1'b0;
  wire  dut_clk = clk && clk_run;

  always @(negedge clk) begin
    if (!rst_n) clk_run <= 1'b1;
  end

  bsw_top #(
      .NUM_HARTS(NUM_HARTS),
      .NUM_SLICES(NUM_SLICES),
      .NUM_WALK(NUM_WALK),
      .ITLB_ENTRIES(ITLB_ENTRIES),
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .L2_ROWS(L2_ROWS),
      .L2_WAYS(L2_WAYS),
      .L2_CAM(L2_CAM),
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .PWC_ENTRIES(PWC_ENTRIES)
  ) u_top (
      .clk(dut_clk),
      .rst_n(rst_n),
      .treq_valid(treq_valid),
      .treq_ready(treq_ready),
      .treq_id(treq_id),
      .treq_va(treq_va),
      .treq_priv(treq_priv),
      .treq_acc(treq_acc),
      .treq_virt(treq_virt),
      .treq_sum(treq_sum),
      .treq_mxr(treq_mxr),
      .treq_vsum(treq_vsum),
      .treq_vmxr(treq_vmxr),
      .treq_hlv(treq_hlv),
      .treq_hlvx(treq_hlvx),
      .trsp_valid(trsp_valid),
      .trsp_ready(trsp_ready),
      .trsp_id(trsp_id),
      .trsp_pa(trsp_pa),
      .trsp_pbmt(trsp_pbmt),
      .trsp_fault(trsp_fault),
      .trsp_cause(trsp_cause),
      .trsp_gpa(trsp_gpa),
      .trsp_implicit(trsp_implicit),
      .trsp_implicit_write(trsp_implicit_write),
      .ctx_valid(ctx_valid),
      .ctx_ready(ctx_ready),
      .ctx_sel(ctx_sel),
      .ctx_data(ctx_data),
      .fence_valid(fence_valid),
      .fence_ready(fence_ready),
      .fence_type(fence_type),
      .fence_rs1(fence_rs1),
      .fence_rs2(fence_rs2),
      .fence_rs1_x0(fence_rs1_x0),
      .fence_rs2_x0(fence_rs2_x0),
      .fence_virt(fence_virt),
      .fence_vmid(fence_vmid),
      .fence_done(fence_done),
      .pmp_req_valid(pmp_req_valid),
      .pmp_req_ready(pmp_req_ready),
      .pmp_req_pa(pmp_req_pa),
      .pmp_req_write(pmp_req_write),
      .pmp_rsp_valid(pmp_rsp_valid),
      .pmp_rsp_deny(pmp_rsp_deny),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_axi_arvalid(axi_arvalid[NUM_SLICES*(1)-1:0]),
      .m_axi_arready(axi_arready[NUM_SLICES*(1)-1:0]),
      .m_axi_arid(axi_arid[NUM_SLICES*(BSW_AXI_ID_W)-1:0]),
      .m_axi_araddr(axi_araddr[NUM_SLICES*(BSW_AXI_ADDR_W)-1:0]),
      .m_axi_arlen(axi_arlen[NUM_SLICES*(8)-1:0]),
      .m_axi_arsize(axi_arsize[NUM_SLICES*(3)-1:0]),
      .m_axi_arburst(axi_arburst[NUM_SLICES*(2)-1:0]),
      .m_axi_arlock(axi_arlock[NUM_SLICES*(1)-1:0]),
      .m_axi_arcache(axi_arcache[NUM_SLICES*(4)-1:0]),
      .m_axi_arprot(axi_arprot[NUM_SLICES*(3)-1:0]),
      .m_axi_rvalid(axi_rvalid[NUM_SLICES*(1)-1:0]),
      .m_axi_rready(axi_rready[NUM_SLICES*(1)-1:0]),
      .m_axi_rid(axi_rid[NUM_SLICES*(BSW_AXI_ID_W)-1:0]),
      .m_axi_rdata(axi_rdata[NUM_SLICES*(BSW_AXI_DATA_W)-1:0]),
      .m_axi_rresp(axi_rresp[NUM_SLICES*(2)-1:0]),
      .m_axi_rlast(axi_rlast[NUM_SLICES*(1)-1:0]),
      .m_axi_awvalid(axi_awvalid[NUM_SLICES*(1)-1:0]),
      .m_axi_awready(axi_awready[NUM_SLICES*(1)-1:0]),
      .m_axi_awid(axi_awid[NUM_SLICES*(BSW_AXI_ID_W)-1:0]),
      .m_axi_awaddr(axi_awaddr[NUM_SLICES*(BSW_AXI_ADDR_W)-1:0]),
      .m_axi_awlen(axi_awlen[NUM_SLICES*(8)-1:0]),
      .m_axi_awsize(axi_awsize[NUM_SLICES*(3)-1:0]),
      .m_axi_awburst(axi_awburst[NUM_SLICES*(2)-1:0]),
      .m_axi_awlock(axi_awlock[NUM_SLICES*(1)-1:0]),
      .m_axi_awcache(axi_awcache[NUM_SLICES*(4)-1:0]),
      .m_axi_awprot(axi_awprot[NUM_SLICES*(3)-1:0]),
      .m_axi_awatop(axi_awatop[NUM_SLICES*(6)-1:0]),
      .m_axi_wvalid(axi_wvalid[NUM_SLICES*(1)-1:0]),
      .m_axi_wready(axi_wready[NUM_SLICES*(1)-1:0]),
      .m_axi_wdata(axi_wdata[NUM_SLICES*(BSW_AXI_DATA_W)-1:0]),
      .m_axi_wstrb(axi_wstrb[NUM_SLICES*(8)-1:0]),
      .m_axi_wlast(axi_wlast[NUM_SLICES*(1)-1:0]),
      .m_axi_bvalid(axi_bvalid[NUM_SLICES*(1)-1:0]),
      .m_axi_bready(axi_bready[NUM_SLICES*(1)-1:0]),
      .m_axi_bid(axi_bid[NUM_SLICES*(BSW_AXI_ID_W)-1:0]),
      .m_axi_bresp(axi_bresp[NUM_SLICES*(2)-1:0])
  );

endmodule
