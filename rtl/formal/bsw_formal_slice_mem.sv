// Slice memory port formal checks
`default_nettype none

module bsw_formal_slice_mem #(
    parameter RING_W = 3
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      mem_running,
    input wire                      ac_issued_q,
    input wire                      mem_req_valid,
    input wire                      mem_req_ready,
    input wire                      mem_req_atomic,
    input wire [               2:0] mem_req_low,
    input wire [   (1<<RING_W)-1:0] ring_valid,
    input wire [   (1<<RING_W)-1:0] ring_atomic,
    input wire [ (1<<RING_W)*3-1:0] ring_low,
    input wire [               2:0] eng_low,
    input wire                      ac_wait,
    input wire [               2:0] ar_low,
    input wire [               2:0] aw_low,
    input wire [          RING_W:0] ring_alloc,
    input wire [          RING_W:0] ring_send,
    input wire [          RING_W:0] ring_check,
    input wire [          RING_W:0] ring_issue,
    input wire                      pmp_valid,
    input wire [               7:0] trk_need_r,
    input wire [               7:0] trk_need_b,
    input wire [               7:0] trk_atomic,
    input wire                      ar_valid,
    input wire [  BSW_AXI_ID_W-1:0] ar_id,
    input wire                      aw_valid,
    input wire [  BSW_AXI_ID_W-1:0] aw_id,
    input wire                      w_valid,
    input wire                      w_last,
    input wire [BSW_AXI_DATA_W-1:0] w_data,

    // AXI5 manager and PMA/PMP ports
    input wire                        m_axi_arvalid,
    input wire                        m_axi_arready,
    input wire [    BSW_AXI_ID_W-1:0] m_axi_arid,
    input wire [  BSW_AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [                 7:0] m_axi_arlen,
    input wire [                 2:0] m_axi_arsize,
    input wire [                 1:0] m_axi_arburst,
    input wire                        m_axi_arlock,
    input wire [                 3:0] m_axi_arcache,
    input wire [                 2:0] m_axi_arprot,
    input wire                        m_axi_rvalid,
    input wire                        m_axi_rready,
    input wire [    BSW_AXI_ID_W-1:0] m_axi_rid,
    input wire                        m_axi_rlast,
    input wire                        m_axi_awvalid,
    input wire                        m_axi_awready,
    input wire [    BSW_AXI_ID_W-1:0] m_axi_awid,
    input wire [  BSW_AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [                 7:0] m_axi_awlen,
    input wire [                 2:0] m_axi_awsize,
    input wire [                 1:0] m_axi_awburst,
    input wire                        m_axi_awlock,
    input wire [                 3:0] m_axi_awcache,
    input wire [                 2:0] m_axi_awprot,
    input wire [                 5:0] m_axi_awatop,
    input wire                        m_axi_wvalid,
    input wire                        m_axi_wready,
    input wire [  BSW_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [BSW_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input wire                        m_axi_wlast,
    input wire                        m_axi_bvalid,
    input wire                        m_axi_bready,
    input wire [    BSW_AXI_ID_W-1:0] m_axi_bid,
    input wire                        pmp_req_valid,
    input wire                        pmp_req_ready,
    input wire [        BSW_PA_W-1:0] pmp_req_pa,
    input wire                        pmp_req_write,
    input wire                        pmp_rsp_valid
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  localparam TRACK = 1 << BSW_AXI_ID_W;
  localparam [BSW_AXI_DATA_W-1:0] AD_MASK = (64'd1 << BSW_PTE_A_BIT) | (64'd1 << BSW_PTE_D_BIT);

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Memory contract, manager side asserted
  wire [TRACK-1:0] read_open;
  wire [TRACK-1:0] atomic_r_open;
  wire [TRACK-1:0] atomic_b_open;
  wire atomic_sending;
  wire [BSW_AXI_ID_W-1:0] atomic_id;
  wire atomic_aw_taken;
  wire [1:0] atomic_beats;
  wire [4:0] check_open;
  wire running;
  wire ar_held;
  wire aw_held;
  wire w_held;
  wire pmp_held;
  wire [BSW_AXI_DATA_W-1:0] compare_value;

  bsw_contract_mem #(
      .SLICE_ASSERT(1),
      .MEM_ASSERT  (0)
  ) u_contract_mem (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .pmp_req_valid  (pmp_req_valid),
      .pmp_req_ready  (pmp_req_ready),
      .pmp_req_pa     (pmp_req_pa),
      .pmp_req_write  (pmp_req_write),
      .pmp_rsp_valid  (pmp_rsp_valid),
      .read_open      (read_open),
      .atomic_r_open  (atomic_r_open),
      .atomic_b_open  (atomic_b_open),
      .atomic_sending (atomic_sending),
      .atomic_id      (atomic_id),
      .atomic_aw_taken(atomic_aw_taken),
      .atomic_beats   (atomic_beats),
      .check_open     (check_open),
      .running        (running),
      .ar_held        (ar_held),
      .aw_held        (aw_held),
      .w_held         (w_held),
      .pmp_held       (pmp_held),
      .compare_value  (compare_value)
  );

  // Take aligned PTE addresses from the walk engine
  always @(*) begin
    if (rst_n && mem_req_valid) begin
`ifdef BSW_SLICE_WHOLE
      a_req_aligned : assert (mem_req_low == 3'd0);
`else
      a_req_aligned : assume (mem_req_low == 3'd0);
`endif
    end
  end

  // Note an AtomicCompare taken since reset, which writes the engine's address
  reg eng_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) eng_written <= 1'b0;
    else if (mem_req_valid && mem_req_ready && mem_req_atomic) eng_written <= 1'b1;
  end

  // Place each AXI ID in the tracker
  wire ac_present = aw_valid || w_valid;
  wire [TRACK-1:0] ar_onehot = ar_valid ? (8'd1 << ar_id) : 8'd0;
  wire [TRACK-1:0] ac_onehot = ac_present ? (8'd1 << aw_id) : 8'd0;
  wire [TRACK-1:0] reads_here = read_open | ar_onehot;
  wire [TRACK-1:0] atomics_here = atomic_r_open | atomic_b_open | ac_onehot;

  // Relate the ring pointers to the check count
  wire [RING_W:0] sent_unchecked = ring_send - ring_check;
  wire [RING_W:0] checked_unissued = ring_check - ring_issue;
  wire [RING_W:0] sent_unissued = ring_send - ring_issue;
  wire [RING_W:0] alloc_unissued = ring_alloc - ring_issue;

  // Keep the ring entries between the issue and alloc pointers
  genvar slot;
  generate
    for (slot = 0; slot < (1 << RING_W); slot = slot + 1) begin : g_slot
      wire [RING_W:0] age = slot - ring_issue;
      wire [RING_W:0] slot_age = {1'b0, age[RING_W-1:0]};
      always @(*) begin
        if (rst_n) begin
          l_ring_valid : assert (ring_valid[slot] == (slot_age < alloc_unissued));
          l_ring_low : assert (!ring_valid[slot] || (ring_low[slot*3+:3] == 3'd0));
          l_ring_engine : assert (!ring_valid[slot] || !ring_atomic[slot] || eng_written);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      l_eng_low : assert (!eng_written || (eng_low == 3'd0));
      l_ac_wait : assert (!ac_wait || eng_written);
      l_addr_low : assert ((!ar_valid || (ar_low == 3'd0)) && (!aw_valid || (aw_low == 3'd0)));
      l_running : assert (running == mem_running);
      l_ac_issued : assert (ac_issued_q == ((trk_atomic & (trk_need_r | trk_need_b)) != 8'd0));
      l_ring_order :
      assert ((alloc_unissued <= 8) && (sent_unissued <= alloc_unissued) &&
                             (checked_unissued <= sent_unissued));
      l_check_open : assert (check_open == {1'b0, sent_unchecked});
      l_pmp_valid : assert (pmp_valid == (ring_send != ring_alloc));
      l_need_r : assert (trk_need_r == (reads_here | atomic_r_open | ac_onehot));
      l_need_b : assert (trk_need_b == (atomic_b_open | ac_onehot));
      l_atomic_kind :
      assert (((reads_here & trk_atomic) == 8'd0) && ((atomics_here & ~trk_atomic) == 8'd0));
      l_ar_alone : assert (!ar_valid || (((read_open | atomics_here) & ar_onehot) == 8'd0));
      l_ac_alone :
      assert (!ac_present || (((atomic_r_open | atomic_b_open | read_open) & ac_onehot) == 8'd0));
      l_held :
      assert ((!ar_held || ar_valid) && (!aw_held || atomic_sending) && (!w_held || w_valid));
      l_sending :
      assert (!atomic_sending ||
                          ((aw_valid == !atomic_aw_taken) && (w_valid == (atomic_beats != 2'd2)) &&
                           (aw_id == atomic_id) && (!w_valid || (w_last == (atomic_beats == 2'd1))) &&
                           (atomic_beats != 2'd3)));
      l_fresh : assert (atomic_sending || !ac_present || (aw_valid && w_valid && !w_last));
      l_swap :
      assert (!w_valid || !w_last || (w_data[BSW_PTE_A_BIT] &&
                       ((w_data & ~AD_MASK) == (compare_value & ~AD_MASK)) &&
                       (w_data[BSW_PTE_D_BIT] || !compare_value[BSW_PTE_D_BIT])));
    end
  end

endmodule

`default_nettype wire
