// Reset from X on the synthesized top
`timescale 1ns / 1ps
`default_nettype none

module bsw_gate_reset_tb #(
    parameter NUM_HARTS = 2,
    parameter NUM_SLICES = 2,
    parameter RESET_CYCLES = 4,
    parameter CHECK_CYCLES = 16
);

  `include "bsw_defs.vh"

  localparam NUM_L1 = 2 * NUM_HARTS;

  reg clk;
  reg rst_n;

  // Inputs, every one held at zero
  reg [NUM_L1-1:0] treq_valid;
  reg [NUM_L1*BSW_REQ_ID_W-1:0] treq_id;
  reg [NUM_L1*BSW_VA_W-1:0] treq_va;
  reg [NUM_L1*BSW_PRIV_W-1:0] treq_priv;
  reg [NUM_L1*BSW_ACC_W-1:0] treq_acc;
  reg [NUM_L1-1:0] treq_virt;
  reg [NUM_L1-1:0] treq_sum;
  reg [NUM_L1-1:0] treq_mxr;
  reg [NUM_L1-1:0] treq_vsum;
  reg [NUM_L1-1:0] treq_vmxr;
  reg [NUM_L1-1:0] treq_hlv;
  reg [NUM_L1-1:0] treq_hlvx;
  reg [NUM_L1-1:0] trsp_ready;
  reg [NUM_HARTS-1:0] ctx_valid;
  reg [NUM_HARTS*BSW_CTX_SEL_W-1:0] ctx_sel;
  reg [NUM_HARTS*BSW_XLEN-1:0] ctx_data;
  reg [NUM_HARTS-1:0] fence_valid;
  reg [NUM_HARTS*BSW_FENCE_TYPE_W-1:0] fence_type;
  reg [NUM_HARTS*BSW_XLEN-1:0] fence_rs1;
  reg [NUM_HARTS*BSW_XLEN-1:0] fence_rs2;
  reg [NUM_HARTS-1:0] fence_rs1_x0;
  reg [NUM_HARTS-1:0] fence_rs2_x0;
  reg [NUM_HARTS-1:0] fence_virt;
  reg [NUM_HARTS*BSW_VMID_W-1:0] fence_vmid;
  reg [NUM_SLICES-1:0] m_axi_arready;
  reg [NUM_SLICES-1:0] m_axi_rvalid;
  reg [NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_rid;
  reg [NUM_SLICES*BSW_AXI_DATA_W-1:0] m_axi_rdata;
  reg [NUM_SLICES*2-1:0] m_axi_rresp;
  reg [NUM_SLICES-1:0] m_axi_rlast;
  reg [NUM_SLICES-1:0] m_axi_awready;
  reg [NUM_SLICES-1:0] m_axi_wready;
  reg [NUM_SLICES-1:0] m_axi_bvalid;
  reg [NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_bid;
  reg [NUM_SLICES*2-1:0] m_axi_bresp;
  reg [NUM_SLICES-1:0] pmp_req_ready;
  reg [NUM_SLICES-1:0] pmp_rsp_valid;
  reg [NUM_SLICES-1:0] pmp_rsp_deny;
  reg [BSW_APB_ADDR_W-1:0] s_apb_paddr;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [BSW_APB_DATA_W-1:0] s_apb_pwdata;
  reg [BSW_APB_DATA_W/8-1:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;

  // Control outputs
  wire [NUM_L1-1:0] treq_ready;
  wire [NUM_L1-1:0] trsp_valid;
  wire [NUM_HARTS-1:0] ctx_ready;
  wire [NUM_HARTS-1:0] fence_ready;
  wire [NUM_HARTS-1:0] fence_done;
  wire [NUM_SLICES-1:0] m_axi_arvalid;
  wire [NUM_SLICES-1:0] m_axi_rready;
  wire [NUM_SLICES-1:0] m_axi_awvalid;
  wire [NUM_SLICES-1:0] m_axi_wvalid;
  wire [NUM_SLICES-1:0] m_axi_bready;
  wire [NUM_SLICES-1:0] pmp_req_valid;
  wire s_apb_pready;

  // Data outputs, not checked
  wire [NUM_L1*BSW_REQ_ID_W-1:0] trsp_id;
  wire [NUM_L1*BSW_PA_W-1:0] trsp_pa;
  wire [NUM_L1*BSW_PBMT_W-1:0] trsp_pbmt;
  wire [NUM_L1-1:0] trsp_fault;
  wire [NUM_L1*BSW_CAUSE_W-1:0] trsp_cause;
  wire [NUM_L1*BSW_GPA_W-1:0] trsp_gpa;
  wire [NUM_L1-1:0] trsp_implicit;
  wire [NUM_L1-1:0] trsp_implicit_write;
  wire [NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_arid;
  wire [NUM_SLICES*BSW_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [NUM_SLICES*8-1:0] m_axi_arlen;
  wire [NUM_SLICES*3-1:0] m_axi_arsize;
  wire [NUM_SLICES*2-1:0] m_axi_arburst;
  wire [NUM_SLICES-1:0] m_axi_arlock;
  wire [NUM_SLICES*4-1:0] m_axi_arcache;
  wire [NUM_SLICES*3-1:0] m_axi_arprot;
  wire [NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_awid;
  wire [NUM_SLICES*BSW_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [NUM_SLICES*8-1:0] m_axi_awlen;
  wire [NUM_SLICES*3-1:0] m_axi_awsize;
  wire [NUM_SLICES*2-1:0] m_axi_awburst;
  wire [NUM_SLICES-1:0] m_axi_awlock;
  wire [NUM_SLICES*4-1:0] m_axi_awcache;
  wire [NUM_SLICES*3-1:0] m_axi_awprot;
  wire [NUM_SLICES*6-1:0] m_axi_awatop;
  wire [NUM_SLICES*BSW_AXI_DATA_W-1:0] m_axi_wdata;
  wire [NUM_SLICES*BSW_AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire [NUM_SLICES-1:0] m_axi_wlast;
  wire [NUM_SLICES*BSW_PA_W-1:0] pmp_req_pa;
  wire [NUM_SLICES-1:0] pmp_req_write;
  wire [BSW_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pslverr;

  bsw_top u_top (
      .clk                (clk),
      .rst_n              (rst_n),
      .treq_valid         (treq_valid),
      .treq_ready         (treq_ready),
      .treq_id            (treq_id),
      .treq_va            (treq_va),
      .treq_priv          (treq_priv),
      .treq_acc           (treq_acc),
      .treq_virt          (treq_virt),
      .treq_sum           (treq_sum),
      .treq_mxr           (treq_mxr),
      .treq_vsum          (treq_vsum),
      .treq_vmxr          (treq_vmxr),
      .treq_hlv           (treq_hlv),
      .treq_hlvx          (treq_hlvx),
      .trsp_valid         (trsp_valid),
      .trsp_ready         (trsp_ready),
      .trsp_id            (trsp_id),
      .trsp_pa            (trsp_pa),
      .trsp_pbmt          (trsp_pbmt),
      .trsp_fault         (trsp_fault),
      .trsp_cause         (trsp_cause),
      .trsp_gpa           (trsp_gpa),
      .trsp_implicit      (trsp_implicit),
      .trsp_implicit_write(trsp_implicit_write),
      .ctx_valid          (ctx_valid),
      .ctx_ready          (ctx_ready),
      .ctx_sel            (ctx_sel),
      .ctx_data           (ctx_data),
      .fence_valid        (fence_valid),
      .fence_ready        (fence_ready),
      .fence_type         (fence_type),
      .fence_rs1          (fence_rs1),
      .fence_rs2          (fence_rs2),
      .fence_rs1_x0       (fence_rs1_x0),
      .fence_rs2_x0       (fence_rs2_x0),
      .fence_virt         (fence_virt),
      .fence_vmid         (fence_vmid),
      .fence_done         (fence_done),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awatop       (m_axi_awatop),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .pmp_req_valid      (pmp_req_valid),
      .pmp_req_ready      (pmp_req_ready),
      .pmp_req_pa         (pmp_req_pa),
      .pmp_req_write      (pmp_req_write),
      .pmp_rsp_valid      (pmp_rsp_valid),
      .pmp_rsp_deny       (pmp_rsp_deny),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr)
  );

  integer unknown;
  integer unknown_data;
  integer bit_count;
  integer cycle;

  // Report one control output that holds X or Z
  task check_known;
    input [8*24-1:0] name;
    input [63:0] value;
    input integer width;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          $display("gate: FAIL %0s[%0d] is %b at cycle %0d (rst_n %b)", name, bit_index,
                   value[bit_index], cycle, rst_n);
          unknown = unknown + 1;
        end
      end
    end
  endtask

  task check_controls;
    begin
      check_known("treq_ready", treq_ready, NUM_L1);
      check_known("trsp_valid", trsp_valid, NUM_L1);
      check_known("ctx_ready", ctx_ready, NUM_HARTS);
      check_known("fence_ready", fence_ready, NUM_HARTS);
      check_known("fence_done", fence_done, NUM_HARTS);
      check_known("m_axi_arvalid", m_axi_arvalid, NUM_SLICES);
      check_known("m_axi_rready", m_axi_rready, NUM_SLICES);
      check_known("m_axi_awvalid", m_axi_awvalid, NUM_SLICES);
      check_known("m_axi_wvalid", m_axi_wvalid, NUM_SLICES);
      check_known("m_axi_bready", m_axi_bready, NUM_SLICES);
      check_known("pmp_req_valid", pmp_req_valid, NUM_SLICES);
      check_known("s_apb_pready", s_apb_pready, 1);
    end
  endtask

  always #1 clk = !clk;

  initial begin
    unknown = 0;
    cycle = 0;
    clk = 1'b0;
    rst_n = 1'b1;
    {treq_valid, treq_id, treq_va, treq_priv, treq_acc, treq_virt, treq_sum, treq_mxr, treq_vsum, treq_vmxr,
     treq_hlv, treq_hlvx, trsp_ready} = 0;
    {ctx_valid, ctx_sel, ctx_data} = 0;
    {fence_valid, fence_type, fence_rs1, fence_rs2, fence_rs1_x0, fence_rs2_x0, fence_virt, fence_vmid} = 0;
    {m_axi_arready, m_axi_rvalid, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_awready,
     m_axi_wready, m_axi_bvalid, m_axi_bid, m_axi_bresp} = 0;
    {pmp_req_ready, pmp_rsp_valid, pmp_rsp_deny} = 0;
    {s_apb_paddr, s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_pwdata, s_apb_pstrb, s_apb_pprot} = 0;

    // Assert reset before the first edge, with every flop still at X
    #0.5;
    $display("gate: asserting rst_n with every flop at X");
    rst_n = 1'b0;
    #0.25;
    check_controls;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #0.25;
      cycle = cycle + 1;
      check_controls;
    end

    // Release between edges and check every cycle after
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate: released rst_n, checking %0d cycles", CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      @(posedge clk);
      #0.25;
      cycle = cycle + 1;
      check_controls;
    end

    $display("gate: treq_ready %b trsp_valid %b ctx_ready %b fence_ready %b fence_done %b",
             treq_ready, trsp_valid, ctx_ready, fence_ready, fence_done);
    $display("gate: arvalid %b rready %b awvalid %b wvalid %b bready %b pmp_req_valid %b pready %b",
             m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, pmp_req_valid,
             s_apb_pready);

    // Show that the flops without reset are still at X
    unknown_data = 0;
    for (bit_count = 0; bit_count < NUM_L1 * BSW_PA_W; bit_count = bit_count + 1) begin
      if (trsp_pa[bit_count] !== 1'b0 && trsp_pa[bit_count] !== 1'b1) begin
        unknown_data = unknown_data + 1;
      end
    end
    $display("gate: %0d of %0d trsp_pa bits are X after reset, which is not checked", unknown_data,
             NUM_L1 * BSW_PA_W);

    if (unknown == 0) begin
      $display("gate: PASS every control output known in and after reset (%0d cycles)", cycle);
    end else begin
      $display("gate: FAIL %0d unknown control output bits", unknown);
    end
    $finish;
  end

endmodule

`default_nettype wire
