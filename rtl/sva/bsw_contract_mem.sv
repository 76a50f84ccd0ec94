// Slice and memory contract
module bsw_contract_mem #(
    parameter bit SLICE_ASSERT = 1,
    parameter bit MEM_ASSERT = 1,
    parameter bit LIMITS = 0,
    parameter int READY_WAIT = 1,
    parameter int LAT_READ = 2,
    parameter int LAT_ATOMIC = 3,
    parameter int LAT_PMP = 2
) (
    input logic clk,
    input logic rst_n,

    // AXI5 manager
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic [    BSW_AXI_ID_W-1:0] m_axi_arid,
    input logic [  BSW_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                 7:0] m_axi_arlen,
    input logic [                 2:0] m_axi_arsize,
    input logic [                 1:0] m_axi_arburst,
    input logic                        m_axi_arlock,
    input logic [                 3:0] m_axi_arcache,
    input logic [                 2:0] m_axi_arprot,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_rready,
    input logic [    BSW_AXI_ID_W-1:0] m_axi_rid,
    input logic                        m_axi_rlast,
    input logic                        m_axi_awvalid,
    input logic                        m_axi_awready,
    input logic [    BSW_AXI_ID_W-1:0] m_axi_awid,
    input logic [  BSW_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                 7:0] m_axi_awlen,
    input logic [                 2:0] m_axi_awsize,
    input logic [                 1:0] m_axi_awburst,
    input logic                        m_axi_awlock,
    input logic [                 3:0] m_axi_awcache,
    input logic [                 2:0] m_axi_awprot,
    input logic [                 5:0] m_axi_awatop,
    input logic                        m_axi_wvalid,
    input logic                        m_axi_wready,
    input logic [  BSW_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [BSW_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                        m_axi_wlast,
    input logic                        m_axi_bvalid,
    input logic                        m_axi_bready,
    input logic [    BSW_AXI_ID_W-1:0] m_axi_bid,

    // PMA and PMP check
    input logic                pmp_req_valid,
    input logic                pmp_req_ready,
    input logic [BSW_PA_W-1:0] pmp_req_pa,
    input logic                pmp_req_write,
    input logic                pmp_rsp_valid,

    // Monitor state for lemmas
    output logic [(1<<BSW_AXI_ID_W)-1:0] read_open,
    output logic [(1<<BSW_AXI_ID_W)-1:0] atomic_r_open,
    output logic [(1<<BSW_AXI_ID_W)-1:0] atomic_b_open,
    output logic                         atomic_sending,
    output logic [     BSW_AXI_ID_W-1:0] atomic_id,
    output logic                         atomic_aw_taken,
    output logic [                  1:0] atomic_beats,
    output logic [                  4:0] check_open,
    output logic                         running,
    output logic                         ar_held,
    output logic                         aw_held,
    output logic                         w_held,
    output logic                         pmp_held,
    output logic [   BSW_AXI_DATA_W-1:0] compare_value
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  localparam TRACK = 1 << BSW_AXI_ID_W;
  localparam [BSW_AXI_DATA_W-1:0] AD_MASK = (BSW_AXI_DATA_W'(1) << BSW_PTE_A_BIT) |
      (BSW_AXI_DATA_W'(1) << BSW_PTE_D_BIT);

  wire                       ar_fire = m_axi_arvalid && m_axi_arready;
  wire                       r_fire = m_axi_rvalid && m_axi_rready;
  wire                       aw_fire = m_axi_awvalid && m_axi_awready;
  wire                       w_fire = m_axi_wvalid && m_axi_wready;
  wire                       b_fire = m_axi_bvalid && m_axi_bready;
  wire                       pmp_fire = pmp_req_valid && pmp_req_ready;

  // Held requests and their payloads
  logic                      running_q;
  logic                      ar_hold_q;
  logic [  BSW_AXI_ID_W-1:0] ar_id_q;
  logic [BSW_AXI_ADDR_W-1:0] ar_addr_q;
  logic                      aw_hold_q;
  logic [  BSW_AXI_ID_W-1:0] aw_id_q;
  logic [BSW_AXI_ADDR_W-1:0] aw_addr_q;
  logic                      w_hold_q;
  logic [BSW_AXI_DATA_W-1:0] w_data_q;
  logic                      w_last_q;
  logic                      pmp_hold_q;
  logic [      BSW_PA_W-1:0] pmp_pa_q;
  logic                      pmp_write_q;
  logic [BSW_AXI_DATA_W-1:0] compare_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      ar_hold_q   <= 1'b0;
      ar_id_q     <= '0;
      ar_addr_q   <= '0;
      aw_hold_q   <= 1'b0;
      aw_id_q     <= '0;
      aw_addr_q   <= '0;
      w_hold_q    <= 1'b0;
      w_data_q    <= '0;
      w_last_q    <= 1'b0;
      pmp_hold_q  <= 1'b0;
      pmp_pa_q    <= '0;
      pmp_write_q <= 1'b0;
      compare_q   <= '0;
    end else begin
      running_q   <= 1'b1;
      ar_hold_q   <= m_axi_arvalid && !m_axi_arready;
      ar_id_q     <= m_axi_arid;
      ar_addr_q   <= m_axi_araddr;
      aw_hold_q   <= m_axi_awvalid && !m_axi_awready;
      aw_id_q     <= m_axi_awid;
      aw_addr_q   <= m_axi_awaddr;
      w_hold_q    <= m_axi_wvalid && !m_axi_wready;
      w_data_q    <= m_axi_wdata;
      w_last_q    <= m_axi_wlast;
      pmp_hold_q  <= pmp_req_valid && !pmp_req_ready;
      pmp_pa_q    <= pmp_req_pa;
      pmp_write_q <= pmp_req_write;
      if (w_fire && !m_axi_wlast) begin
        compare_q <= m_axi_wdata;
      end
    end
  end

  assign running = running_q;
  assign ar_held = ar_hold_q;
  assign aw_held = aw_hold_q;
  assign w_held = w_hold_q;
  assign pmp_held = pmp_hold_q;
  assign compare_value = compare_q;

  wire ar_new = m_axi_arvalid && !ar_hold_q;
  wire aw_new = m_axi_awvalid && !aw_hold_q;

  // Follow the AtomicCompare being sent, from its first awvalid to its last W beat
  wire [1:0] beat_now = atomic_sending ? atomic_beats : 2'd0;
  wire [1:0] beats_next = beat_now + {1'b0, w_fire};
  wire aw_taken_next = (atomic_sending && atomic_aw_taken) || aw_fire;
  wire sending_now = atomic_sending || aw_new;
  wire sent_now = sending_now && aw_taken_next && (beats_next == 2'd2);
  wire [BSW_AXI_ID_W-1:0] sending_id = atomic_sending ? atomic_id : m_axi_awid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atomic_sending  <= 1'b0;
      atomic_id       <= '0;
      atomic_aw_taken <= 1'b0;
      atomic_beats    <= 2'd0;
    end else begin
      atomic_sending  <= sending_now && !sent_now;
      atomic_id       <= sending_id;
      atomic_aw_taken <= sending_now && aw_taken_next && !sent_now;
      atomic_beats    <= (sending_now && !sent_now) ? beats_next : 2'd0;
    end
  end

  // Track the reads and sent AtomicCompares awaiting responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open     <= '0;
      atomic_r_open <= '0;
      atomic_b_open <= '0;
      check_open    <= '0;
    end else begin
      for (int i = 0; i < TRACK; i++) begin
        if (r_fire && (m_axi_rid == BSW_AXI_ID_W'(i))) begin
          read_open[i]     <= 1'b0;
          atomic_r_open[i] <= 1'b0;
        end
        if (b_fire && (m_axi_bid == BSW_AXI_ID_W'(i))) begin
          atomic_b_open[i] <= 1'b0;
        end
        if (ar_fire && (m_axi_arid == BSW_AXI_ID_W'(i))) begin
          read_open[i] <= 1'b1;
        end
        if (sent_now && (sending_id == BSW_AXI_ID_W'(i))) begin
          atomic_r_open[i] <= 1'b1;
          atomic_b_open[i] <= 1'b1;
        end
      end
      check_open <= check_open + 5'(pmp_fire) - 5'(pmp_rsp_valid);
    end
  end

  // IDs that a new request must not take
  wire [TRACK-1:0] ar_held_onehot = ar_hold_q ? (TRACK'(1) << ar_id_q) : '0;
  wire [TRACK-1:0] atomic_onehot = atomic_sending ? (TRACK'(1) << atomic_id) : '0;
  wire [TRACK-1:0] id_busy = read_open | atomic_r_open | atomic_b_open | ar_held_onehot | atomic_onehot;

  // Waiting and idle counts for the readiness limits
  logic [3:0] ar_wait_q;
  logic [3:0] aw_wait_q;
  logic [3:0] w_wait_q;
  logic [3:0] pmp_wait_q;
  logic [3:0] read_idle_q;
  logic [3:0] atomic_idle_q;
  logic [3:0] check_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait_q     <= '0;
      aw_wait_q     <= '0;
      w_wait_q      <= '0;
      pmp_wait_q    <= '0;
      read_idle_q   <= '0;
      atomic_idle_q <= '0;
      check_idle_q  <= '0;
    end else begin
      ar_wait_q <= (m_axi_arvalid && !m_axi_arready) ? ar_wait_q + 4'd1 : 4'd0;
      aw_wait_q <= (m_axi_awvalid && !m_axi_awready) ? aw_wait_q + 4'd1 : 4'd0;
      w_wait_q <= (m_axi_wvalid && !m_axi_wready) ? w_wait_q + 4'd1 : 4'd0;
      pmp_wait_q <= (pmp_req_valid && !pmp_req_ready) ? pmp_wait_q + 4'd1 : 4'd0;
      read_idle_q <= (r_fire || (read_open == '0)) ? 4'd0 : read_idle_q + 4'd1;
      atomic_idle_q <= (r_fire || b_fire || ((atomic_r_open | atomic_b_open) == '0)) ? 4'd0 :
          atomic_idle_q + 4'd1;
      check_idle_q <= (pmp_rsp_valid || (check_open == '0)) ? 4'd0 : check_idle_q + 4'd1;
    end
  end

  // Manager side
  if (SLICE_ASSERT) begin : g_slice_assert
    p_ar_stable :
    assert property (@(posedge clk) !rst_n || !ar_hold_q ||
        (m_axi_arvalid && (m_axi_arid == ar_id_q) && (m_axi_araddr == ar_addr_q)));
    p_ar_fields :
    assert property (@(posedge clk) !rst_n || !m_axi_arvalid ||
        ((m_axi_arlen == BSW_AXI_LEN_SINGLE) && (m_axi_arsize == BSW_AXI_SIZE_8B) &&
         (m_axi_arburst == BSW_AXI_BURST_INCR) && !m_axi_arlock && (m_axi_arcache == BSW_AXI_CACHE_PTE) &&
         (m_axi_arprot == BSW_AXI_PROT_PTE) && (m_axi_araddr[2:0] == 3'd0)));
    p_ar_id_free :
    assert property (@(posedge clk) !rst_n || !ar_new || !id_busy[m_axi_arid]);
    p_ar_aw_ids :
    assert property (@(posedge clk) !rst_n || !m_axi_arvalid || !m_axi_awvalid || (m_axi_arid != m_axi_awid));
    p_aw_stable :
    assert property (@(posedge clk) !rst_n || !aw_hold_q ||
        (m_axi_awvalid && (m_axi_awid == aw_id_q) && (m_axi_awaddr == aw_addr_q)));
    p_aw_fields :
    assert property (@(posedge clk) !rst_n || !m_axi_awvalid ||
        ((m_axi_awlen == BSW_AXI_LEN_PAIR) && (m_axi_awsize == BSW_AXI_SIZE_8B) &&
         (m_axi_awburst == (m_axi_awaddr[3] ? BSW_AXI_BURST_WRAP : BSW_AXI_BURST_INCR)) && !m_axi_awlock &&
         (m_axi_awcache == BSW_AXI_CACHE_PTE) && (m_axi_awprot == BSW_AXI_PROT_PTE) &&
         (m_axi_awatop == BSW_AXI_ATOP_COMPARE) && (m_axi_awaddr[2:0] == 3'd0)));
    p_aw_one :
    assert property (@(posedge clk) !rst_n || !aw_new || (!atomic_sending && !id_busy[m_axi_awid]));
    p_aw_with_w :
    assert property (@(posedge clk) !rst_n || !aw_new || m_axi_wvalid);
    p_w_inside :
    assert property (@(posedge clk) !rst_n || !m_axi_wvalid || aw_new || (atomic_sending && (atomic_beats != 2'd2)));
    p_w_stable :
    assert property (@(posedge clk) !rst_n || !w_hold_q ||
        (m_axi_wvalid && (m_axi_wdata == w_data_q) && (m_axi_wlast == w_last_q)));
    p_w_fields :
    assert property (@(posedge clk) !rst_n || !m_axi_wvalid ||
        ((m_axi_wstrb == '1) && (m_axi_wlast == (beat_now == 2'd1))));
    p_w_swap :
    assert property (@(posedge clk) !rst_n || !m_axi_wvalid || !m_axi_wlast ||
        (m_axi_wdata[BSW_PTE_A_BIT] && ((m_axi_wdata & ~AD_MASK) == (compare_q & ~AD_MASK)) &&
         (m_axi_wdata[BSW_PTE_D_BIT] || !compare_q[BSW_PTE_D_BIT])));
    p_rb_ready :
    assert property (@(posedge clk) !rst_n || (running_q ? (m_axi_rready && m_axi_bready) :
        (!m_axi_rready && !m_axi_bready)));
    p_pmp_stable :
    assert property (@(posedge clk) !rst_n || !pmp_hold_q ||
        (pmp_req_valid && (pmp_req_pa == pmp_pa_q) && (pmp_req_write == pmp_write_q)));
  end else begin : g_slice_assume
    p_ar_stable :
    assume property (@(posedge clk) !rst_n || !ar_hold_q ||
        (m_axi_arvalid && (m_axi_arid == ar_id_q) && (m_axi_araddr == ar_addr_q)));
    p_ar_fields :
    assume property (@(posedge clk) !rst_n || !m_axi_arvalid ||
        ((m_axi_arlen == BSW_AXI_LEN_SINGLE) && (m_axi_arsize == BSW_AXI_SIZE_8B) &&
         (m_axi_arburst == BSW_AXI_BURST_INCR) && !m_axi_arlock && (m_axi_arcache == BSW_AXI_CACHE_PTE) &&
         (m_axi_arprot == BSW_AXI_PROT_PTE) && (m_axi_araddr[2:0] == 3'd0)));
    p_ar_id_free :
    assume property (@(posedge clk) !rst_n || !ar_new || !id_busy[m_axi_arid]);
    p_ar_aw_ids :
    assume property (@(posedge clk) !rst_n || !m_axi_arvalid || !m_axi_awvalid || (m_axi_arid != m_axi_awid));
    p_aw_stable :
    assume property (@(posedge clk) !rst_n || !aw_hold_q ||
        (m_axi_awvalid && (m_axi_awid == aw_id_q) && (m_axi_awaddr == aw_addr_q)));
    p_aw_fields :
    assume property (@(posedge clk) !rst_n || !m_axi_awvalid ||
        ((m_axi_awlen == BSW_AXI_LEN_PAIR) && (m_axi_awsize == BSW_AXI_SIZE_8B) &&
         (m_axi_awburst == (m_axi_awaddr[3] ? BSW_AXI_BURST_WRAP : BSW_AXI_BURST_INCR)) && !m_axi_awlock &&
         (m_axi_awcache == BSW_AXI_CACHE_PTE) && (m_axi_awprot == BSW_AXI_PROT_PTE) &&
         (m_axi_awatop == BSW_AXI_ATOP_COMPARE) && (m_axi_awaddr[2:0] == 3'd0)));
    p_aw_one :
    assume property (@(posedge clk) !rst_n || !aw_new || (!atomic_sending && !id_busy[m_axi_awid]));
    p_aw_with_w :
    assume property (@(posedge clk) !rst_n || !aw_new || m_axi_wvalid);
    p_w_inside :
    assume property (@(posedge clk) !rst_n || !m_axi_wvalid || aw_new || (atomic_sending && (atomic_beats != 2'd2)));
    p_w_stable :
    assume property (@(posedge clk) !rst_n || !w_hold_q ||
        (m_axi_wvalid && (m_axi_wdata == w_data_q) && (m_axi_wlast == w_last_q)));
    p_w_fields :
    assume property (@(posedge clk) !rst_n || !m_axi_wvalid ||
        ((m_axi_wstrb == '1) && (m_axi_wlast == (beat_now == 2'd1))));
    p_w_swap :
    assume property (@(posedge clk) !rst_n || !m_axi_wvalid || !m_axi_wlast ||
        (m_axi_wdata[BSW_PTE_A_BIT] && ((m_axi_wdata & ~AD_MASK) == (compare_q & ~AD_MASK)) &&
         (m_axi_wdata[BSW_PTE_D_BIT] || !compare_q[BSW_PTE_D_BIT])));
    p_rb_ready :
    assume property (@(posedge clk) !rst_n || (running_q ? (m_axi_rready && m_axi_bready) :
        (!m_axi_rready && !m_axi_bready)));
    p_pmp_stable :
    assume property (@(posedge clk) !rst_n || !pmp_hold_q ||
        (pmp_req_valid && (pmp_req_pa == pmp_pa_q) && (pmp_req_write == pmp_write_q)));
  end

  // Memory side
  if (MEM_ASSERT) begin : g_mem_assert
    p_r_open :
    assert property (@(posedge clk) !rst_n || !m_axi_rvalid ||
        (m_axi_rlast && (read_open[m_axi_rid] || atomic_r_open[m_axi_rid])));
    p_b_open :
    assert property (@(posedge clk) !rst_n || !m_axi_bvalid || atomic_b_open[m_axi_bid]);
    p_pmp_rsp_open :
    assert property (@(posedge clk) !rst_n || !pmp_rsp_valid || (check_open != 5'd0));
  end else begin : g_mem_assume
    p_r_open :
    assume property (@(posedge clk) !rst_n || !m_axi_rvalid ||
        (m_axi_rlast && (read_open[m_axi_rid] || atomic_r_open[m_axi_rid])));
    p_b_open :
    assume property (@(posedge clk) !rst_n || !m_axi_bvalid || atomic_b_open[m_axi_bid]);
    p_pmp_rsp_open :
    assume property (@(posedge clk) !rst_n || !pmp_rsp_valid || (check_open != 5'd0));
  end

  // Memory readiness limits
  if (LIMITS && MEM_ASSERT) begin : g_limit_assert
    p_ar_ready_limit :
    assert property (@(posedge clk) !rst_n || !m_axi_arvalid || (ar_wait_q < READY_WAIT) || m_axi_arready);
    p_aw_ready_limit :
    assert property (@(posedge clk) !rst_n || !m_axi_awvalid || (aw_wait_q < READY_WAIT) || m_axi_awready);
    p_w_ready_limit :
    assert property (@(posedge clk) !rst_n || !m_axi_wvalid || (w_wait_q < READY_WAIT) || m_axi_wready);
    p_pmp_ready_limit :
    assert property (@(posedge clk) !rst_n || !pmp_req_valid || (pmp_wait_q < READY_WAIT) || pmp_req_ready);
    p_read_latency :
    assert property (@(posedge clk) !rst_n || (read_open == '0) || (read_idle_q < LAT_READ) || m_axi_rvalid);
    p_atomic_latency :
    assert property (@(posedge clk) !rst_n || ((atomic_r_open | atomic_b_open) == '0) ||
        (atomic_idle_q < LAT_ATOMIC) || m_axi_rvalid || m_axi_bvalid);
    p_pmp_latency :
    assert property (@(posedge clk) !rst_n || (check_open == 5'd0) || (check_idle_q < LAT_PMP) || pmp_rsp_valid);
  end else if (LIMITS) begin : g_limit_assume
    p_ar_ready_limit :
    assume property (@(posedge clk) !rst_n || !m_axi_arvalid || (ar_wait_q < READY_WAIT) || m_axi_arready);
    p_aw_ready_limit :
    assume property (@(posedge clk) !rst_n || !m_axi_awvalid || (aw_wait_q < READY_WAIT) || m_axi_awready);
    p_w_ready_limit :
    assume property (@(posedge clk) !rst_n || !m_axi_wvalid || (w_wait_q < READY_WAIT) || m_axi_wready);
    p_pmp_ready_limit :
    assume property (@(posedge clk) !rst_n || !pmp_req_valid || (pmp_wait_q < READY_WAIT) || pmp_req_ready);
    p_read_latency :
    assume property (@(posedge clk) !rst_n || (read_open == '0) || (read_idle_q < LAT_READ) || m_axi_rvalid);
    p_atomic_latency :
    assume property (@(posedge clk) !rst_n || ((atomic_r_open | atomic_b_open) == '0) ||
        (atomic_idle_q < LAT_ATOMIC) || m_axi_rvalid || m_axi_bvalid);
    p_pmp_latency :
    assume property (@(posedge clk) !rst_n || (check_open == 5'd0) || (check_idle_q < LAT_PMP) || pmp_rsp_valid);
  end

endmodule
