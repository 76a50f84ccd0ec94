// Top-level checker
module bsw_top_sva #(
    parameter NUM_HARTS = 8,
    parameter NUM_SLICES = 4,
    parameter NUM_WALK = 4,
    parameter MSHR_ENTRIES = 16,
    // Least figures of the system limits: PTE read, AtomicCompare and PMA/PMP check
    // latency, the longest core stall of a presented response, the largest fence latency
    // and the AtomicCompares that lose to concurrent stores. The checker raises each to the
    // longest it sees in the run.
    parameter LAT_READ = 120,
    parameter LAT_ATOMIC = 120,
    parameter LAT_PMP = 8,
    parameter CORE_STALL = 16,
    parameter FENCE_LATENCY = 128,
    parameter LOST_COMPARES = 0,
    // A fence is done within FENCE_BOUND cycles of acceptance, not counting the cycles in
    // which the aged hold is raised, an AtomicCompare is outstanding, or a core holds a
    // presented response past CORE_STALL
    parameter FENCE_BOUND = (4 * NUM_HARTS + 4) * FENCE_LATENCY
) (
    input logic clk,
    input logic rst_n,

    input logic [               2*NUM_HARTS-1:0] treq_valid,
    input logic [               2*NUM_HARTS-1:0] treq_ready,
    input logic [  2*NUM_HARTS*BSW_REQ_ID_W-1:0] treq_id,
    input logic [      2*NUM_HARTS*BSW_VA_W-1:0] treq_va,
    input logic [    2*NUM_HARTS*BSW_PRIV_W-1:0] treq_priv,
    input logic [     2*NUM_HARTS*BSW_ACC_W-1:0] treq_acc,
    input logic [               2*NUM_HARTS-1:0] treq_virt,
    input logic [               2*NUM_HARTS-1:0] treq_sum,
    input logic [               2*NUM_HARTS-1:0] treq_mxr,
    input logic [               2*NUM_HARTS-1:0] treq_vsum,
    input logic [               2*NUM_HARTS-1:0] treq_vmxr,
    input logic [               2*NUM_HARTS-1:0] treq_hlv,
    input logic [               2*NUM_HARTS-1:0] treq_hlvx,
    input logic [               2*NUM_HARTS-1:0] trsp_valid,
    input logic [               2*NUM_HARTS-1:0] trsp_ready,
    input logic [  2*NUM_HARTS*BSW_REQ_ID_W-1:0] trsp_id,
    input logic [      2*NUM_HARTS*BSW_PA_W-1:0] trsp_pa,
    input logic [    2*NUM_HARTS*BSW_PBMT_W-1:0] trsp_pbmt,
    input logic [               2*NUM_HARTS-1:0] trsp_fault,
    input logic [   2*NUM_HARTS*BSW_CAUSE_W-1:0] trsp_cause,
    input logic [     2*NUM_HARTS*BSW_GPA_W-1:0] trsp_gpa,
    input logic [               2*NUM_HARTS-1:0] trsp_implicit,
    input logic [               2*NUM_HARTS-1:0] trsp_implicit_write,
    input logic [                 NUM_HARTS-1:0] ctx_valid,
    input logic [                 NUM_HARTS-1:0] ctx_ready,
    input logic [   NUM_HARTS*BSW_CTX_SEL_W-1:0] ctx_sel,
    input logic [        NUM_HARTS*BSW_XLEN-1:0] ctx_data,
    input logic [               2*NUM_HARTS-1:0] l1_ctx_ready,
    input logic [                 NUM_HARTS-1:0] fence_valid,
    input logic [                 NUM_HARTS-1:0] fence_ready,
    input logic [NUM_HARTS*BSW_FENCE_TYPE_W-1:0] fence_type,
    input logic [        NUM_HARTS*BSW_XLEN-1:0] fence_rs1,
    input logic [        NUM_HARTS*BSW_XLEN-1:0] fence_rs2,
    input logic [                 NUM_HARTS-1:0] fence_rs1_x0,
    input logic [                 NUM_HARTS-1:0] fence_rs2_x0,
    input logic [                 NUM_HARTS-1:0] fence_virt,
    input logic [      NUM_HARTS*BSW_VMID_W-1:0] fence_vmid,
    input logic [                 NUM_HARTS-1:0] fence_done,

    input logic [                NUM_SLICES-1:0] m_axi_arvalid,
    input logic [                NUM_SLICES-1:0] m_axi_arready,
    input logic [   NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_arid,
    input logic [ NUM_SLICES*BSW_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [              NUM_SLICES*8-1:0] m_axi_arlen,
    input logic [              NUM_SLICES*3-1:0] m_axi_arsize,
    input logic [              NUM_SLICES*2-1:0] m_axi_arburst,
    input logic [                NUM_SLICES-1:0] m_axi_arlock,
    input logic [              NUM_SLICES*4-1:0] m_axi_arcache,
    input logic [              NUM_SLICES*3-1:0] m_axi_arprot,
    input logic [                NUM_SLICES-1:0] m_axi_rvalid,
    input logic [                NUM_SLICES-1:0] m_axi_rready,
    input logic [   NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_rid,
    input logic [ NUM_SLICES*BSW_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [              NUM_SLICES*2-1:0] m_axi_rresp,
    input logic [                NUM_SLICES-1:0] m_axi_rlast,
    input logic [                NUM_SLICES-1:0] m_axi_awvalid,
    input logic [                NUM_SLICES-1:0] m_axi_awready,
    input logic [   NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_awid,
    input logic [ NUM_SLICES*BSW_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [              NUM_SLICES*8-1:0] m_axi_awlen,
    input logic [              NUM_SLICES*3-1:0] m_axi_awsize,
    input logic [              NUM_SLICES*2-1:0] m_axi_awburst,
    input logic [                NUM_SLICES-1:0] m_axi_awlock,
    input logic [              NUM_SLICES*4-1:0] m_axi_awcache,
    input logic [              NUM_SLICES*3-1:0] m_axi_awprot,
    input logic [              NUM_SLICES*6-1:0] m_axi_awatop,
    input logic [                NUM_SLICES-1:0] m_axi_wvalid,
    input logic [                NUM_SLICES-1:0] m_axi_wready,
    input logic [ NUM_SLICES*BSW_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [NUM_SLICES*BSW_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic [                NUM_SLICES-1:0] m_axi_wlast,
    input logic [                NUM_SLICES-1:0] m_axi_bvalid,
    input logic [                NUM_SLICES-1:0] m_axi_bready,
    input logic [   NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_bid,
    input logic [              NUM_SLICES*2-1:0] m_axi_bresp,
    input logic [                NUM_SLICES-1:0] pmp_req_valid,
    input logic [                NUM_SLICES-1:0] pmp_req_ready,
    input logic [     NUM_SLICES*BSW_PA_W-1:0]   pmp_req_pa,
    input logic [                NUM_SLICES-1:0] pmp_req_write,
    input logic [                NUM_SLICES-1:0] pmp_rsp_valid,
    input logic                                  s_apb_pready,
    input logic                                  ac_hold,
    input logic [                NUM_SLICES-1:0] ac_issued,
    input logic                                  aged_hold
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"
  `include "bsw_bound.vh"

  localparam NUM_L1 = 2 * NUM_HARTS;
  localparam NUM_IDS = 1 << BSW_REQ_ID_W;
  localparam NUM_AXI_IDS = 1 << BSW_AXI_ID_W;
  localparam AGE_W = 32;

  function automatic int unsigned longer(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Measure the core holds
  // hold_run counts the cycles for which a port has held its presented response before this one.
  int unsigned hold_run[NUM_L1];
  int unsigned longest_hold;
  logic stall_excess;

  always_comb begin
    stall_excess = 1'b0;
    for (int p = 0; p < NUM_L1; p++) begin
      if (trsp_valid[p] && !trsp_ready[p] && (hold_run[p] >= CORE_STALL)) stall_excess = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_hold <= 0;
      for (int p = 0; p < NUM_L1; p++) hold_run[p] <= 0;
    end else begin
      automatic int unsigned hold = longest_hold;
      for (int p = 0; p < NUM_L1; p++) begin
        if (trsp_valid[p] && !trsp_ready[p]) begin
          hold_run[p] <= hold_run[p] + 1;
          hold = longer(hold, hold_run[p] + 1);
        end else begin
          hold_run[p] <= 0;
        end
      end
      longest_hold <= hold;
    end
  end

  // Measure the PTE reads, AtomicCompares and PMA/PMP checks of every slice
  // An access is timed from its first valid cycle, and one still open counts with its age so far.
  // Each ID carries one access at a time, a read or an AtomicCompare.
  int unsigned run_clock;
  int unsigned longest_read;
  int unsigned longest_atomic;
  int unsigned longest_check;
  int unsigned lost_count;
  logic [NUM_AXI_IDS-1:0] axi_open[NUM_SLICES];
  logic [NUM_AXI_IDS-1:0] axi_atomic[NUM_SLICES];
  logic [NUM_AXI_IDS-1:0] r_due[NUM_SLICES];
  logic [NUM_AXI_IDS-1:0] b_due[NUM_SLICES];
  int unsigned axi_start[NUM_SLICES][NUM_AXI_IDS];
  logic [BSW_AXI_DATA_W-1:0] compare_value[NUM_SLICES][NUM_AXI_IDS];
  logic [BSW_AXI_ID_W-1:0] sending_id[NUM_SLICES];
  logic [NUM_SLICES-1:0] ar_waiting;
  logic [NUM_SLICES-1:0] aw_waiting;
  logic [NUM_SLICES-1:0] pmp_waiting;
  int unsigned pmp_first[NUM_SLICES];
  int unsigned pmp_start[NUM_SLICES][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_clock <= 0;
      longest_read <= 0;
      longest_atomic <= 0;
      longest_check <= 0;
      lost_count <= 0;
      ar_waiting <= '0;
      aw_waiting <= '0;
      pmp_waiting <= '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        axi_open[s] <= '0;
        axi_atomic[s] <= '0;
        r_due[s] <= '0;
        b_due[s] <= '0;
        sending_id[s] <= '0;
        pmp_first[s] <= 0;
        pmp_start[s].delete();
      end
    end else begin
      automatic int unsigned read_age = longest_read;
      automatic int unsigned atomic_age = longest_atomic;
      automatic int unsigned check_age = longest_check;
      automatic int unsigned lost = lost_count;
      run_clock <= run_clock + 1;
      ar_waiting <= m_axi_arvalid & ~m_axi_arready;
      aw_waiting <= m_axi_awvalid & ~m_axi_awready;
      pmp_waiting <= pmp_req_valid & ~pmp_req_ready;
      for (int s = 0; s < NUM_SLICES; s++) begin
        automatic logic [BSW_AXI_ID_W-1:0] rid = m_axi_rid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W];
        automatic logic [BSW_AXI_ID_W-1:0] bid = m_axi_bid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W];
        automatic logic [BSW_AXI_ID_W-1:0] arid = m_axi_arid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W];
        automatic logic [BSW_AXI_ID_W-1:0] awid = m_axi_awid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W];
        automatic logic r_fire = m_axi_rvalid[s] && m_axi_rready[s];
        automatic logic b_fire = m_axi_bvalid[s] && m_axi_bready[s];
        automatic logic aw_new = m_axi_awvalid[s] && !aw_waiting[s];
        automatic int unsigned check_first = pmp_waiting[s] ? pmp_first[s] : run_clock;

        // Age every open access, including one that completes in this cycle
        for (int i = 0; i < NUM_AXI_IDS; i++) begin
          if (axi_open[s][i] && axi_atomic[s][i]) atomic_age = longer(atomic_age, run_clock - axi_start[s][i]);
          else if (axi_open[s][i]) read_age = longer(read_age, run_clock - axi_start[s][i]);
        end

        // Close reads at their R beat, and AtomicCompares at the later of R and B
        if (r_fire && axi_open[s][rid]) begin
          if (!axi_atomic[s][rid]) begin
            axi_open[s][rid] <= 1'b0;
          end else begin
            r_due[s][rid] <= 1'b0;
            if (!b_due[s][rid] || (b_fire && (bid == rid))) axi_open[s][rid] <= 1'b0;
            if ((m_axi_rresp[s*2+:2] == BSW_AXI_RESP_OKAY) &&
                (m_axi_rdata[s*BSW_AXI_DATA_W+:BSW_AXI_DATA_W] != compare_value[s][rid])) begin
              lost++;
            end
          end
        end
        if (b_fire && axi_open[s][bid] && axi_atomic[s][bid]) begin
          b_due[s][bid] <= 1'b0;
          if (!r_due[s][bid] || (r_fire && (rid == bid))) axi_open[s][bid] <= 1'b0;
        end

        // Open an access at its first valid cycle
        if (m_axi_arvalid[s] && !ar_waiting[s]) begin
          axi_open[s][arid] <= 1'b1;
          axi_atomic[s][arid] <= 1'b0;
          axi_start[s][arid] <= run_clock;
        end
        if (aw_new) begin
          axi_open[s][awid] <= 1'b1;
          axi_atomic[s][awid] <= 1'b1;
          r_due[s][awid] <= 1'b1;
          b_due[s][awid] <= 1'b1;
          axi_start[s][awid] <= run_clock;
          sending_id[s] <= awid;
        end

        // Keep the compare value, which the first W beat carries
        if (m_axi_wvalid[s] && m_axi_wready[s] && !m_axi_wlast[s]) begin
          compare_value[s][aw_new ? awid : sending_id[s]] <= m_axi_wdata[s*BSW_AXI_DATA_W+:BSW_AXI_DATA_W];
        end

        // Time the checks, which are answered in request order
        if (pmp_req_valid[s]) check_age = longer(check_age, run_clock - check_first);
        if (pmp_start[s].size() > 0) check_age = longer(check_age, run_clock - pmp_start[s][0]);
        if (pmp_rsp_valid[s] && (pmp_start[s].size() > 0)) void'(pmp_start[s].pop_front());
        if (pmp_req_valid[s] && pmp_req_ready[s]) pmp_start[s].push_back(check_first);
        pmp_first[s] <= check_first;
      end
      longest_read <= read_age;
      longest_atomic <= atomic_age;
      longest_check <= check_age;
      lost_count <= lost;
    end
  end

  // Find AtomicCompares outstanding at any port, from the rise of awvalid to the later of B and R
  logic atomic_outstanding;

  always_comb begin
    atomic_outstanding = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (m_axi_awvalid[s] && !aw_waiting[s]) atomic_outstanding = 1'b1;
      if ((axi_open[s] & axi_atomic[s]) != '0) atomic_outstanding = 1'b1;
    end
  end

  // Keep the acceptance time of every fence not yet done. The fence bound stops while the aged
  // hold is raised, a core holds a response past CORE_STALL, or an AtomicCompare is outstanding,
  // because each delays done by a time that the system sets. An AtomicCompare overlaps an open
  // fence only in a turn that started under the aged hold. The fence latency of the answer bound
  // counts every cycle.
  localparam FENCE_MAX = 8;
  int unsigned fence_clock;
  int unsigned longest_fence;
  logic fences_open;
  int unsigned bound_stamp[NUM_HARTS][$];
  int unsigned latency_stamp[NUM_HARTS][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_clock <= 0;
      longest_fence <= 0;
      fences_open <= 1'b0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        bound_stamp[h].delete();
        latency_stamp[h].delete();
      end
    end else begin
      automatic int unsigned fence_age = longest_fence;
      automatic logic open = 1'b0;
      if (!aged_hold && !stall_excess && !atomic_outstanding) fence_clock <= fence_clock + 1;
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (latency_stamp[h].size() > 0) fence_age = longer(fence_age, run_clock - latency_stamp[h][0]);
        if (fence_done[h]) begin
          assert (bound_stamp[h].size() > 0)
          else $error("bsw_top: hart %0d got done with no fence outstanding", h);
          if (bound_stamp[h].size() > 0) begin
            void'(bound_stamp[h].pop_front());
            void'(latency_stamp[h].pop_front());
          end
        end
        if (fence_valid[h] && fence_ready[h]) begin
          bound_stamp[h].push_back(fence_clock);
          latency_stamp[h].push_back(run_clock);
        end
        assert (bound_stamp[h].size() <= FENCE_MAX)
        else $error("bsw_top: hart %0d has %0d fences outstanding", h, bound_stamp[h].size());
        if (bound_stamp[h].size() > 0) begin
          assert (fence_clock - bound_stamp[h][0] < FENCE_BOUND)
          else $error("bsw_top: fence of hart %0d not done after %0d cycles", h, fence_clock - bound_stamp[h][0]);
          open = 1'b1;
        end
      end
      longest_fence <= fence_age;
      fences_open <= open;
    end
  end

  c_fence_behind_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall_excess && fences_open);

  c_fence_behind_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_outstanding && fences_open);

  // A request accepted in cycle t is presented by t + answer_limit, plus two walks for each
  // AtomicCompare lost since its acceptance
  int unsigned hold_limit;
  longint walk_limit;
  longint answer_limit;

  always_comb begin
    hold_limit = longer(CORE_STALL, longest_hold);
    walk_limit = bsw_walk_bound(
        longint'(longer(LAT_READ, longest_read)),
        longint'(longer(LAT_ATOMIC, longest_atomic)),
        longint'(longer(LAT_PMP, longest_check)),
        longint'(longer(FENCE_LATENCY, longest_fence))
    );
    answer_limit = bsw_answer_walk_bound(
        NUM_HARTS, NUM_WALK, MSHR_ENTRIES, walk_limit, longint'(hold_limit), LOST_COMPARES
    );
  end

  // Check reset values from the second cycle of reset. The flops model the asynchronous
  // reset on its edge, and a reset held from time zero has none before the first clock.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) reset_seen <= !rst_n;

  // Check the reset state of every port
  // The checker samples reset as data, beside the design's asynchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_reset_req :
  assert property (@(posedge clk) !rst_n && reset_seen |-> treq_ready == '0)
  else $error("bsw_top: translation request accepted in reset");

  a_reset_ctx :
  assert property (@(posedge clk) !rst_n && reset_seen |-> ctx_ready == '0)
  else $error("bsw_top: context write accepted in reset");

  a_reset_fence :
  assert property (@(posedge clk) !rst_n && reset_seen |-> fence_ready == '0)
  else $error("bsw_top: fence accepted in reset");

  a_reset_axi_rsp :
  assert property (@(posedge clk) !rst_n && reset_seen |-> m_axi_rready == '0 && m_axi_bready == '0)
  else $error("bsw_top: AXI response accepted in reset");

  a_reset_apb :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !s_apb_pready)
  else $error("bsw_top: APB transfer completed in reset");

  a_reset_rsp :
  assert property (@(posedge clk) !rst_n && reset_seen |-> trsp_valid == '0 && fence_done == '0)
  else $error("bsw_top: response or done driven in reset");

  a_reset_axi_req :
  assert property (@(posedge clk) !rst_n && reset_seen |-> m_axi_arvalid == '0 && m_axi_awvalid == '0 && m_axi_wvalid == '0)
  else $error("bsw_top: AXI request driven in reset");

  a_reset_pmp :
  assert property (@(posedge clk) !rst_n && reset_seen |-> pmp_req_valid == '0)
  else $error("bsw_top: PMA/PMP check driven in reset");

  /* verilator lint_on SYNCASYNCNET */

  // Check the translation ports of each L1
  for (genvar i = 0; i < NUM_L1; i++) begin : g_l1
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        treq_valid[i] && !treq_ready[i] |=> treq_valid[i] &&
        $stable(treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]) &&
        $stable(treq_va[i*BSW_VA_W+:BSW_VA_W]) &&
        $stable(treq_priv[i*BSW_PRIV_W+:BSW_PRIV_W]) &&
        $stable(treq_acc[i*BSW_ACC_W+:BSW_ACC_W]) &&
        $stable({treq_virt[i], treq_sum[i], treq_mxr[i], treq_vsum[i], treq_vmxr[i],
                 treq_hlv[i], treq_hlvx[i]}))
    else $error("bsw_top: request of L1 %0d dropped or changed while waiting", i);

    a_rsp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        trsp_valid[i] && !trsp_ready[i] |=> trsp_valid[i] &&
        $stable(trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]) &&
        $stable(trsp_pa[i*BSW_PA_W+:BSW_PA_W]) &&
        $stable(trsp_pbmt[i*BSW_PBMT_W+:BSW_PBMT_W]) &&
        $stable(trsp_cause[i*BSW_CAUSE_W+:BSW_CAUSE_W]) &&
        $stable(trsp_gpa[i*BSW_GPA_W+:BSW_GPA_W]) &&
        $stable({trsp_fault[i], trsp_implicit[i], trsp_implicit_write[i]}))
    else $error("bsw_top: response of L1 %0d dropped or changed while waiting", i);

    // Track every request ID of this L1 until its response is presented and taken
    logic [NUM_IDS-1:0] pending;
    logic [NUM_IDS-1:0] presented;
    logic [  AGE_W-1:0] age       [NUM_IDS];
    int unsigned        lost_at   [NUM_IDS];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending   <= '0;
        presented <= '0;
        for (int k = 0; k < NUM_IDS; k++) age[k] <= '0;
      end else begin
        for (int k = 0; k < NUM_IDS; k++) begin
          if (pending[k] && !presented[k] && age[k] != '1) age[k] <= age[k] + 1'b1;
        end
        if (trsp_valid[i]) begin
          presented[trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]] <= 1'b1;
        end
        if (trsp_valid[i] && trsp_ready[i]) begin
          assert (pending[trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]])
          else
            $error(
                "bsw_top: L1 %0d answered ID %0d, which has no request outstanding",
                i,
                trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]
            );
          pending[trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]]   <= 1'b0;
          presented[trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]] <= 1'b0;
        end
        if (treq_valid[i] && treq_ready[i]) begin
          assert (!pending[treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]] ||
                  (trsp_valid[i] && trsp_ready[i] &&
                   trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W] == treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]))
          else
            $error(
                "bsw_top: environment reused ID %0d at L1 %0d while it was outstanding",
                treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W],
                i
            );
          pending[treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]]   <= 1'b1;
          presented[treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]] <= 1'b0;
          age[treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]]       <= '0;
          lost_at[treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]]   <= lost_count;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        for (int k = 0; k < NUM_IDS; k++) begin
          assert (!pending[k] || presented[k] ||
                  longint'(age[k]) < answer_limit + 2 * longint'(32'(lost_count - lost_at[k])) * walk_limit)
          else $error("bsw_top: L1 %0d left ID %0d unanswered for %0d cycles", i, k, age[k]);
        end
      end
    end

    // Corner cases
    wire [NUM_IDS-1:0] answered = NUM_IDS'(trsp_valid[i] && trsp_ready[i]) << trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W];
    wire [NUM_IDS-1:0] accepted = NUM_IDS'(treq_valid[i] && treq_ready[i]) << treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W];

    // Keep the outstanding flags after this edge's handshakes, because the asynchronous reset
    // clears them before the next edge samples them
    /* verilator lint_off PROCASSINIT */
    logic busy_before = 1'b0;
    /* verilator lint_on PROCASSINIT */
    always_ff @(posedge clk) busy_before <= ((pending & ~answered) | accepted) != '0;

    c_implicit_guest_fault :
    cover property (@(posedge clk) disable iff (!rst_n)
        trsp_valid[i] && trsp_ready[i] && trsp_fault[i] && trsp_implicit[i]);

    c_reset_busy :
    cover property (@(posedge clk) !rst_n && reset_seen == 1'b0 && busy_before);
  end

  // Check the context and fence ports of each hart
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    a_ctx_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_valid[h] && !ctx_ready[h] |=> ctx_valid[h] &&
        $stable(ctx_sel[h*BSW_CTX_SEL_W+:BSW_CTX_SEL_W]) &&
        $stable(ctx_data[h*BSW_XLEN+:BSW_XLEN]))
    else $error("bsw_top: context write of hart %0d dropped or changed while waiting", h);

    a_ctx_pair :
    assert property (@(posedge clk) l1_ctx_ready[2*h] == l1_ctx_ready[2*h+1])
    else $error("bsw_top: the two L1s of hart %0d disagree on context ready", h);

    a_fence_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        fence_valid[h] && !fence_ready[h] |=> fence_valid[h] &&
        $stable(fence_type[h*BSW_FENCE_TYPE_W+:BSW_FENCE_TYPE_W]) &&
        $stable(fence_rs1[h*BSW_XLEN+:BSW_XLEN]) &&
        $stable(fence_rs2[h*BSW_XLEN+:BSW_XLEN]) &&
        $stable(fence_vmid[h*BSW_VMID_W+:BSW_VMID_W]) &&
        $stable({fence_rs1_x0[h], fence_rs2_x0[h], fence_virt[h]}))
    else $error("bsw_top: fence of hart %0d dropped or changed while waiting", h);
  end

  // Check the memory ports of each slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    a_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid[s] && !m_axi_arready[s] |=> m_axi_arvalid[s] &&
        $stable(m_axi_arid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]) &&
        $stable(m_axi_araddr[s*BSW_AXI_ADDR_W+:BSW_AXI_ADDR_W]) &&
        $stable(m_axi_arlen[s*8+:8]) &&
        $stable(m_axi_arsize[s*3+:3]) &&
        $stable(m_axi_arburst[s*2+:2]) &&
        $stable(m_axi_arcache[s*4+:4]) &&
        $stable(m_axi_arprot[s*3+:3]) &&
        $stable(m_axi_arlock[s]))
    else $error("bsw_top: AR of slice %0d dropped or changed while waiting", s);

    a_r_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_rvalid[s] && !m_axi_rready[s] |=> m_axi_rvalid[s] &&
        $stable(m_axi_rid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]) &&
        $stable(m_axi_rdata[s*BSW_AXI_DATA_W+:BSW_AXI_DATA_W]) &&
        $stable(m_axi_rresp[s*2+:2]) &&
        $stable(m_axi_rlast[s]))
    else $error("bsw_top: R of slice %0d dropped or changed while waiting", s);

    a_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid[s] && !m_axi_awready[s] |=> m_axi_awvalid[s] &&
        $stable(m_axi_awid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]) &&
        $stable(m_axi_awaddr[s*BSW_AXI_ADDR_W+:BSW_AXI_ADDR_W]) &&
        $stable(m_axi_awlen[s*8+:8]) &&
        $stable(m_axi_awsize[s*3+:3]) &&
        $stable(m_axi_awburst[s*2+:2]) &&
        $stable(m_axi_awcache[s*4+:4]) &&
        $stable(m_axi_awprot[s*3+:3]) &&
        $stable(m_axi_awatop[s*6+:6]) &&
        $stable(m_axi_awlock[s]))
    else $error("bsw_top: AW of slice %0d dropped or changed while waiting", s);

    a_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid[s] && !m_axi_wready[s] |=> m_axi_wvalid[s] &&
        $stable(m_axi_wdata[s*BSW_AXI_DATA_W+:BSW_AXI_DATA_W]) &&
        $stable(m_axi_wstrb[s*(BSW_AXI_DATA_W/8)+:BSW_AXI_DATA_W/8]) &&
        $stable(m_axi_wlast[s]))
    else $error("bsw_top: W of slice %0d dropped or changed while waiting", s);

    a_b_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_bvalid[s] && !m_axi_bready[s] |=> m_axi_bvalid[s] &&
        $stable(m_axi_bid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]) &&
        $stable(m_axi_bresp[s*2+:2]))
    else $error("bsw_top: B of slice %0d dropped or changed while waiting", s);

    // Check the AtomicCompare launches against the hold and ac_issued. Every valid output
    // comes from a flop, so a launch decided in one cycle raises awvalid in the next.
    wire ac_aw = m_axi_awvalid[s] && m_axi_awatop[s*6+:6] == BSW_AXI_ATOP_COMPARE;

    a_ac_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
        ac_aw && !($past(m_axi_awvalid[s]) && !$past(m_axi_awready[s])) |-> !$past(ac_hold))
    else $error("bsw_top: slice %0d launched an AtomicCompare while ac_hold was high", s);

    a_ac_issued :
    assert property (@(posedge clk) disable iff (!rst_n) ac_aw |-> ac_issued[s])
    else $error("bsw_top: slice %0d presents an AtomicCompare with ac_issued low", s);

    // Only AtomicCompares use AW, so every B response belongs to one
    int unsigned ac_open;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ac_open <= 0;
      end else begin
        ac_open <= ac_open + int'(m_axi_awvalid[s] && m_axi_awready[s]) -
            int'(m_axi_bvalid[s] && m_axi_bready[s]);
      end
    end

    a_ac_open :
    assert property (@(posedge clk) disable iff (!rst_n) ac_open != 0 |-> ac_issued[s])
    else $error("bsw_top: slice %0d waits for a B response with ac_issued low", s);

    a_pmp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        pmp_req_valid[s] && !pmp_req_ready[s] |=> pmp_req_valid[s] &&
        $stable(pmp_req_pa[s*BSW_PA_W+:BSW_PA_W]) &&
        $stable(pmp_req_write[s]))
    else $error("bsw_top: PMA/PMP check of slice %0d dropped or changed while waiting", s);
  end

endmodule
