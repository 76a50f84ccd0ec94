// Walk memory port checker
module bsw_mem_sva #(
    parameter NUM_WALK = 4,
    parameter ENGINE_W = (NUM_WALK > 1) ? $clog2(NUM_WALK) : 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [        NUM_WALK-1:0] mem_req_valid,
    input logic [        NUM_WALK-1:0] mem_req_ready,
    input logic [        NUM_WALK-1:0] mem_req_abandon,
    input logic [        NUM_WALK-1:0] mem_rsp_valid,
    input logic                        ac_hold,
    input logic                        ac_issued,
    input logic                        ac_waiting,
    input logic                        pmp_req_valid,
    input logic                        pmp_req_ready,
    input logic [        BSW_PA_W-1:0] pmp_req_pa,
    input logic                        pmp_req_write,
    input logic                        pmp_rsp_valid,
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic [    BSW_AXI_ID_W-1:0] m_axi_arid,
    input logic [  BSW_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                 7:0] m_axi_arlen,
    input logic [                 2:0] m_axi_arsize,
    input logic [                 1:0] m_axi_arburst,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_rready,
    input logic [    BSW_AXI_ID_W-1:0] m_axi_rid,
    input logic                        m_axi_awvalid,
    input logic                        m_axi_awready,
    input logic [    BSW_AXI_ID_W-1:0] m_axi_awid,
    input logic [  BSW_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                 7:0] m_axi_awlen,
    input logic [                 2:0] m_axi_awsize,
    input logic [                 1:0] m_axi_awburst,
    input logic [                 5:0] m_axi_awatop,
    input logic                        m_axi_wvalid,
    input logic                        m_axi_wready,
    input logic [  BSW_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [BSW_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                        m_axi_wlast,
    input logic                        m_axi_bvalid,
    input logic                        m_axi_bready,
    input logic [    BSW_AXI_ID_W-1:0] m_axi_bid,
    input logic                        cnt_walk_read,
    input logic                        cnt_ac_issue,
    input logic [                 3:0] ring_count,
    input logic [                 7:0] trk_busy,
    input logic                        ac_park,
    input logic [        ENGINE_W-1:0] issue_owner,
    input logic [        NUM_WALK-1:0] ac_wait,
    input logic                        ac_launch,
    input logic [                 7:0] trk_orphan,
    input logic [                 7:0] trk_atomic
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  localparam TRACK = 1 << BSW_AXI_ID_W;

  wire              ar_fire = m_axi_arvalid && m_axi_arready;
  wire              r_fire = m_axi_rvalid && m_axi_rready;
  wire              aw_fire = m_axi_awvalid && m_axi_awready;
  wire              w_fire = m_axi_wvalid && m_axi_wready;
  wire              b_fire = m_axi_bvalid && m_axi_bready;

  // Shadow the reads and AtomicCompares in flight and the checks awaiting a response
  logic [TRACK-1:0] reads_out;
  logic [TRACK-1:0] ac_r_out;
  logic [TRACK-1:0] ac_b_out;
  logic [      4:0] checks_out;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out  <= '0;
      ac_r_out   <= '0;
      ac_b_out   <= '0;
      checks_out <= '0;
    end else begin
      for (int i = 0; i < TRACK; i++) begin
        if (r_fire && m_axi_rid == BSW_AXI_ID_W'(i)) begin
          reads_out[i] <= 1'b0;
          ac_r_out[i]  <= 1'b0;
        end
        if (b_fire && m_axi_bid == BSW_AXI_ID_W'(i)) begin
          ac_b_out[i] <= 1'b0;
        end
        if (ar_fire && m_axi_arid == BSW_AXI_ID_W'(i)) begin
          reads_out[i] <= 1'b1;
        end
        if (aw_fire && m_axi_awid == BSW_AXI_ID_W'(i)) begin
          ac_r_out[i] <= 1'b1;
          ac_b_out[i] <= 1'b1;
        end
      end
      checks_out <= checks_out + 5'(pmp_req_valid && pmp_req_ready) - 5'(pmp_rsp_valid);
    end
  end
  wire         [TRACK-1:0] ids_out = reads_out | ac_r_out | ac_b_out;

  // Follow the write bursts
  logic signed [      2:0] aw_ahead;
  logic                    w_beat;
  logic                    aw_waiting;
  logic                    hold_before;
  logic                    out_of_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead     <= '0;
      w_beat       <= 1'b0;
      aw_waiting   <= 1'b0;
      hold_before  <= 1'b0;
      out_of_reset <= 1'b0;
    end else begin
      aw_ahead <= aw_ahead + (aw_fire ? 3'sd1 : 3'sd0) - (w_fire && m_axi_wlast ? 3'sd1 : 3'sd0);
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      hold_before <= ac_hold;
      out_of_reset <= 1'b1;
      if (w_fire) begin
        w_beat <= !m_axi_wlast;
      end
    end
  end
  wire                       aw_new = m_axi_awvalid && !aw_waiting;

  // Keep each request of the last cycle that was not taken
  // The past values are held in flops instead of $stable, whose history Verilator 5.052 did not
  // keep reliably in the walk checker.
  logic                      ar_wait_q;
  logic                      aw_wait_q;
  logic                      w_wait_q;
  logic                      pmp_wait_q;
  logic [  BSW_AXI_ID_W-1:0] ar_id_q;
  logic [BSW_AXI_ADDR_W-1:0] ar_addr_q;
  logic [  BSW_AXI_ID_W-1:0] aw_id_q;
  logic [BSW_AXI_ADDR_W-1:0] aw_addr_q;
  logic [               1:0] aw_burst_q;
  logic [BSW_AXI_DATA_W-1:0] w_data_q;
  logic                      w_last_q;
  logic [      BSW_PA_W-1:0] pmp_pa_q;
  logic                      pmp_write_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait_q  <= 1'b0;
      aw_wait_q  <= 1'b0;
      w_wait_q   <= 1'b0;
      pmp_wait_q <= 1'b0;
    end else begin
      ar_wait_q  <= m_axi_arvalid && !m_axi_arready;
      aw_wait_q  <= m_axi_awvalid && !m_axi_awready;
      w_wait_q   <= m_axi_wvalid && !m_axi_wready;
      pmp_wait_q <= pmp_req_valid && !pmp_req_ready;
    end
  end
  always_ff @(posedge clk) begin
    ar_id_q     <= m_axi_arid;
    ar_addr_q   <= m_axi_araddr;
    aw_id_q     <= m_axi_awid;
    aw_addr_q   <= m_axi_awaddr;
    aw_burst_q  <= m_axi_awburst;
    w_data_q    <= m_axi_wdata;
    w_last_q    <= m_axi_wlast;
    pmp_pa_q    <= pmp_req_pa;
    pmp_write_q <= pmp_req_write;
  end

  // Nothing moves in reset
  // The checker samples reset as data, beside the design's asynchronous use of it. The first
  // sampled cycle of reset is skipped, because flops start from random values until reset lands.
  /* verilator lint_off SYNCASYNCNET */
  // The flag starts from zero instead of a reset, since it exists to ignore the cycle before reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;
  /* verilator lint_on PROCASSINIT */

  a_reset_out :
  assert property (@(posedge clk) !rst_n && reset_held |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !pmp_req_valid && mem_req_ready == '0)
  else $error("bsw_mem: request presented in reset");

  a_reset_ready :
  assert property (@(posedge clk) !rst_n && reset_held |-> !m_axi_rready && !m_axi_bready)
  else $error("bsw_mem: response accepted in reset");
  /* verilator lint_on SYNCASYNCNET */

  // AR holds until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_wait_q |-> m_axi_arvalid && m_axi_arid == ar_id_q && m_axi_araddr == ar_addr_q)
  else $error("bsw_mem: AR dropped or changed before acceptance");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01 &&
      m_axi_araddr[2:0] == 3'd0)
  else $error("bsw_mem: AR is not one aligned 8-byte beat");

  // AW and W hold until accepted
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_wait_q |-> m_axi_awvalid && m_axi_awid == aw_id_q && m_axi_awaddr == aw_addr_q &&
      m_axi_awburst == aw_burst_q)
  else $error("bsw_mem: AW dropped or changed before acceptance");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_wait_q |-> m_axi_wvalid && m_axi_wdata == w_data_q && m_axi_wlast == w_last_q)
  else $error("bsw_mem: W dropped or changed before acceptance");

  // Every write is an AtomicCompare of one aligned PTE
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awatop == BSW_AXI_ATOP_COMPARE && m_axi_awlen == BSW_AXI_LEN_PAIR &&
      m_axi_awsize == BSW_AXI_SIZE_8B && m_axi_awaddr[2:0] == 3'd0 &&
      m_axi_awburst == (m_axi_awaddr[3] ? BSW_AXI_BURST_WRAP : BSW_AXI_BURST_INCR))
  else $error("bsw_mem: AW is not an AtomicCompare of one PTE");

  // W follows its AW, two full beats with wlast on the second
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_awvalid || aw_ahead > 3'sd0)
  else $error("bsw_mem: W beat before its AW");

  a_w_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == w_beat && m_axi_wstrb == '1)
  else $error("bsw_mem: W burst is not two full beats ending with wlast");

  a_aw_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) aw_ahead >= -3'sd1 && aw_ahead <= 3'sd1)
  else $error("bsw_mem: AW and W bursts more than one apart");

  // AtomicCompare swap value is the compare value with A set, and D at most added
  logic [BSW_AXI_DATA_W-1:0] compare_value;
  always_ff @(posedge clk) begin
    if (w_fire && !m_axi_wlast) begin
      compare_value <= m_axi_wdata;
    end
  end

  a_swap_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wlast |-> m_axi_wdata[BSW_PTE_A_BIT] &&
      (m_axi_wdata & ~(BSW_AXI_DATA_W'(1) << BSW_PTE_D_BIT) & ~(BSW_AXI_DATA_W'(1) << BSW_PTE_A_BIT)) ==
      (compare_value & ~(BSW_AXI_DATA_W'(1) << BSW_PTE_D_BIT) & ~(BSW_AXI_DATA_W'(1) << BSW_PTE_A_BIT)) &&
      (compare_value[BSW_PTE_D_BIT] -> m_axi_wdata[BSW_PTE_D_BIT]))
  else $error("bsw_mem: swap value is not the compare value with A or D set");

  // No ID is reused while any of its responses is outstanding
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ids_out[m_axi_arid])
  else $error("bsw_mem: AR ID reused while outstanding");

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !ids_out[m_axi_awid])
  else $error("bsw_mem: AW ID reused while outstanding");

  a_ar_aw_ids :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire && aw_fire |-> m_axi_arid != m_axi_awid)
  else $error("bsw_mem: AR and AW issued with one ID");

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> reads_out[m_axi_rid] || ac_r_out[m_axi_rid])
  else $error("bsw_mem: R beat for an ID not outstanding");

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> ac_b_out[m_axi_bid])
  else $error("bsw_mem: B response for an ID without an AtomicCompare outstanding");

  a_tracker_matches :
  assert property (@(posedge clk) disable iff (!rst_n) (ids_out & ~trk_busy) == '0)
  else $error("bsw_mem: tracker freed an ID still outstanding");

  // Fence rule on the AtomicCompare launch
  a_ac_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ac_launch |-> !ac_hold)
  else $error("bsw_mem: AtomicCompare launched while ac_hold is high");

  a_ac_hold_port :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> !hold_before)
  else $error("bsw_mem: awvalid raised for an AtomicCompare decided while ac_hold was high");

  a_ac_issued :
  assert property (@(posedge clk) disable iff (!rst_n) ac_issued == (m_axi_awvalid || (ac_r_out | ac_b_out) != '0))
  else $error("bsw_mem: ac_issued out of step with the AtomicCompares outstanding");

  a_ac_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) ac_waiting == (ac_wait != '0))
  else $error("bsw_mem: ac_waiting out of step with the parked AtomicCompares");

  a_ac_park :
  assert property (@(posedge clk) disable iff (!rst_n) ac_park |-> !ac_wait[issue_owner])
  else $error("bsw_mem: AtomicCompare parked over another of its engine");

  // PMA/PMP request holds until accepted, and responses match requests
  a_pmp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pmp_wait_q |-> pmp_req_valid && pmp_req_pa == pmp_pa_q && pmp_req_write == pmp_write_q)
  else $error("bsw_mem: PMA/PMP request dropped or changed before acceptance");

  a_pmp_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) pmp_rsp_valid |-> checks_out != '0)
  else $error("bsw_mem: PMA/PMP response without a request");

  // Ring never overflows
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= 4'd8)
  else $error("bsw_mem: request ring overflow");

  // Responses are always taken after the first cycle out of reset
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> m_axi_rready && m_axi_bready)
  else $error("bsw_mem: R or B not ready outside reset");

  // One count per AR and per AW handshake
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_walk_read == ar_fire && cnt_ac_issue == aw_fire)
  else $error("bsw_mem: read or AtomicCompare count out of step with AR or AW");

  // Each engine gets at most one answer per request it made
  for (genvar e = 0; e < NUM_WALK; e++) begin : g_engine
    logic waiting;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting <= 1'b0;
      end else if (mem_req_valid[e] && mem_req_ready[e] && !mem_req_abandon[e]) begin
        waiting <= 1'b1;
      end else if (mem_rsp_valid[e] || mem_req_abandon[e]) begin
        waiting <= 1'b0;
      end
    end

    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n) mem_rsp_valid[e] |-> waiting)
    else $error("bsw_mem: engine %0d answered without a live request", e);
  end

  // Corner cases
  c_orphan_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && trk_orphan[m_axi_rid] && !trk_atomic[m_axi_rid]);

endmodule
