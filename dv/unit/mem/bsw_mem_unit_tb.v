// Memory port testbench top
`default_nettype none

module bsw_mem_unit_tb #(
    parameter NUM_WALK = 4
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [               NUM_WALK-1:0] mem_req_valid,
    output wire [               NUM_WALK-1:0] mem_req_ready,
    input  wire [      NUM_WALK*BSW_PA_W-1:0] mem_req_addr,
    input  wire [               NUM_WALK-1:0] mem_req_atomic,
    input  wire [               NUM_WALK-1:0] mem_req_set_d,
    input  wire [NUM_WALK*BSW_AXI_DATA_W-1:0] mem_req_pte,
    input  wire [               NUM_WALK-1:0] mem_req_abandon,
    output wire [               NUM_WALK-1:0] mem_rsp_valid,
    output wire [               NUM_WALK-1:0] mem_rsp_fault,
    output wire [         BSW_AXI_DATA_W-1:0] mem_rsp_data,
    input  wire                               ac_hold,
    output wire                               ac_issued,
    output wire                               ac_waiting,
    output wire                               pmp_req_valid,
    input  wire                               pmp_req_ready,
    output wire [               BSW_PA_W-1:0] pmp_req_pa,
    output wire                               pmp_req_write,
    input  wire                               pmp_rsp_valid,
    input  wire                               pmp_rsp_deny,
    output wire                               m_axi_arvalid,
    input  wire                               m_axi_arready,
    output wire [           BSW_AXI_ID_W-1:0] m_axi_arid,
    output wire [         BSW_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                        7:0] m_axi_arlen,
    output wire [                        2:0] m_axi_arsize,
    output wire [                        1:0] m_axi_arburst,
    output wire                               m_axi_arlock,
    output wire [                        3:0] m_axi_arcache,
    output wire [                        2:0] m_axi_arprot,
    input  wire                               m_axi_rvalid,
    output wire                               m_axi_rready,
    input  wire [           BSW_AXI_ID_W-1:0] m_axi_rid,
    input  wire [         BSW_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                        1:0] m_axi_rresp,
    input  wire                               m_axi_rlast,
    output wire                               m_axi_awvalid,
    input  wire                               m_axi_awready,
    output wire [           BSW_AXI_ID_W-1:0] m_axi_awid,
    output wire [         BSW_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                        7:0] m_axi_awlen,
    output wire [                        2:0] m_axi_awsize,
    output wire [                        1:0] m_axi_awburst,
    output wire                               m_axi_awlock,
    output wire [                        3:0] m_axi_awcache,
    output wire [                        2:0] m_axi_awprot,
    output wire [                        5:0] m_axi_awatop,
    output wire                               m_axi_wvalid,
    input  wire                               m_axi_wready,
    output wire [         BSW_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [       BSW_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                               m_axi_wlast,
    input  wire                               m_axi_bvalid,
    output wire                               m_axi_bready,
    input  wire [           BSW_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                        1:0] m_axi_bresp,
    output wire                               cnt_walk_read,
    output wire                               cnt_ac_issue
);

  `include "bsw_defs.vh"

  // Hold the clock of the memory port low until reset has been asserted
  // The simulator starts clk from a random value and can take it as a rising edge at time 0, before
  // any reset, so the bound checkers would sample random state.
  reg  clk_run = 1'b0;
  wire dut_clk = clk && clk_run;

  always @(negedge clk) begin
    if (!rst_n) clk_run <= 1'b1;
  end

  bsw_mem #(
      .NUM_WALK(NUM_WALK)
  ) u_mem (
      .clk            (dut_clk),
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

endmodule

`default_nettype wire
