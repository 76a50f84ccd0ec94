// Cluster formal twin checks
`default_nettype none

module bsw_formal_twin_top #(
    parameter NUM_HARTS = 8,
    parameter NUM_SLICES = 4,
    parameter NUM_WALK = 4,
    parameter MSHR_ENTRIES = 16,
    parameter [16:0] MARK = 17'h001B5,
    localparam NUM_L1 = 2 * NUM_HARTS
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [                    NUM_L1-1:0] treq_valid,
    input wire [                    NUM_L1-1:0] treq_ready,
    input wire [       NUM_L1*BSW_REQ_ID_W-1:0] treq_id,
    input wire [           NUM_L1*BSW_VA_W-1:0] treq_va,
    input wire [         NUM_L1*BSW_PRIV_W-1:0] treq_priv,
    input wire [                    NUM_L1-1:0] treq_virt,
    input wire [                    NUM_L1-1:0] trsp_valid,
    input wire [                    NUM_L1-1:0] trsp_ready,
    input wire [       NUM_L1*BSW_REQ_ID_W-1:0] trsp_id,
    input wire [           NUM_L1*BSW_PA_W-1:0] trsp_pa,
    input wire [                    NUM_L1-1:0] trsp_fault,
    input wire [                 NUM_HARTS-1:0] ctx_valid,
    input wire [                 NUM_HARTS-1:0] ctx_ready,
    input wire [   NUM_HARTS*BSW_CTX_SEL_W-1:0] ctx_sel,
    input wire [        NUM_HARTS*BSW_XLEN-1:0] ctx_data,
    input wire [                 NUM_HARTS-1:0] fence_valid,
    input wire [                 NUM_HARTS-1:0] fence_ready,
    input wire [NUM_HARTS*BSW_FENCE_TYPE_W-1:0] fence_type,
    input wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs1,
    input wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs2,
    input wire [                 NUM_HARTS-1:0] fence_rs1_x0,
    input wire [                 NUM_HARTS-1:0] fence_rs2_x0,
    input wire [                 NUM_HARTS-1:0] fence_virt,
    input wire [      NUM_HARTS*BSW_VMID_W-1:0] fence_vmid,
    input wire [                 NUM_HARTS-1:0] fence_done,
    input wire [                NUM_SLICES-1:0] m_axi_rvalid,
    input wire [                NUM_SLICES-1:0] m_axi_rready,
    input wire [ NUM_SLICES*BSW_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [                          31:0] hold_limit,
    input wire [                          63:0] walk_limit,
    input wire [                          31:0] lost_count
);

  `include "bsw_defs.vh"
  `include "bsw_bound.vh"

  localparam NUM_IDS = 1 << BSW_REQ_ID_W;

  // Take the limits that the top-level checker measures in the run
  longint stall;
  longint walk;
  longint walkless_bound;
  longint answer_bound;

  always_comb begin
    stall = longint'(hold_limit);
    walk = longint'(walk_limit);
    walkless_bound = 2 + 16 * stall;
    answer_bound = bsw_answer_walk_bound(NUM_HARTS, NUM_WALK, MSHR_ENTRIES, walk, stall, 0);
  end

  // Track the context of every hart
  logic [BSW_MODE_W-1:0] satp_mode[NUM_HARTS];
  logic [BSW_ASID_W-1:0] satp_asid[NUM_HARTS];
  logic [BSW_MODE_W-1:0] vsatp_mode[NUM_HARTS];
  logic [BSW_ASID_W-1:0] vsatp_asid[NUM_HARTS];
  logic [BSW_MODE_W-1:0] hgatp_mode[NUM_HARTS];
  logic [BSW_VMID_W-1:0] hgatp_vmid[NUM_HARTS];
  logic [NUM_HARTS-1:0] ctx_written;

  wire [NUM_HARTS-1:0] ctx_fire = ctx_valid & ctx_ready;

  function automatic logic [BSW_MODE_W-1:0] atp_mode(input logic [3:0] field);
    return (field == BSW_ATP_SV39) ? BSW_MODE_SV39 : (field == BSW_ATP_SV48) ? BSW_MODE_SV48 : BSW_MODE_BARE;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_written <= '0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        satp_mode[h]  <= BSW_MODE_BARE;
        satp_asid[h]  <= '0;
        vsatp_mode[h] <= BSW_MODE_BARE;
        vsatp_asid[h] <= '0;
        hgatp_mode[h] <= BSW_MODE_BARE;
        hgatp_vmid[h] <= '0;
      end
    end else begin
      ctx_written <= ctx_fire;
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (ctx_fire[h]) begin
          case (ctx_sel[h*BSW_CTX_SEL_W+:BSW_CTX_SEL_W])
            BSW_CTX_SATP: begin
              satp_mode[h] <= atp_mode(ctx_data[h*BSW_XLEN+60+:4]);
              satp_asid[h] <= ctx_data[h*BSW_XLEN+44+:BSW_ASID_W];
            end
            BSW_CTX_VSATP: begin
              vsatp_mode[h] <= atp_mode(ctx_data[h*BSW_XLEN+60+:4]);
              vsatp_asid[h] <= ctx_data[h*BSW_XLEN+44+:BSW_ASID_W];
            end
            BSW_CTX_HGATP: begin
              hgatp_mode[h] <= atp_mode(ctx_data[h*BSW_XLEN+60+:4]);
              hgatp_vmid[h] <= ctx_data[h*BSW_XLEN+44+:BSW_VMID_W];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Track every request
  logic [NUM_IDS-1:0] open[NUM_L1];
  int age[NUM_L1][NUM_IDS];
  logic [NUM_IDS-1:0] quiet[NUM_L1];
  logic [NUM_IDS-1:0] walkless[NUM_L1];
  logic [NUM_IDS-1:0] virt[NUM_L1];
  logic [NUM_IDS-1:0] machine[NUM_L1];
  logic [BSW_VPN_W-1:0] vpn[NUM_L1][NUM_IDS];
  logic [BSW_MODE_W-1:0] req_satp_mode[NUM_L1][NUM_IDS];
  logic [BSW_ASID_W-1:0] req_satp_asid[NUM_L1][NUM_IDS];
  logic [BSW_MODE_W-1:0] req_vsatp_mode[NUM_L1][NUM_IDS];
  logic [BSW_ASID_W-1:0] req_vsatp_asid[NUM_L1][NUM_IDS];
  logic [BSW_MODE_W-1:0] req_hgatp_mode[NUM_L1][NUM_IDS];
  logic [BSW_VMID_W-1:0] req_vmid[NUM_L1][NUM_IDS];
  logic [31:0] lost_at[NUM_L1][NUM_IDS];
  logic [NUM_L1-1:0] rsp_wait;

  wire [NUM_L1-1:0] req_fire = treq_valid & treq_ready;
  wire [NUM_L1-1:0] rsp_fire = trsp_valid & trsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_wait <= '0;
      for (int p = 0; p < NUM_L1; p++) begin
        open[p] <= '0;
        quiet[p] <= '0;
        for (int k = 0; k < NUM_IDS; k++) age[p][k] <= 0;
      end
    end else begin
      rsp_wait <= trsp_valid & ~trsp_ready;
      for (int p = 0; p < NUM_L1; p++) begin
        for (int k = 0; k < NUM_IDS; k++) begin
          if (open[p][k]) age[p][k] <= age[p][k] + 1;
          if (ctx_fire[p/2]) quiet[p][k] <= 1'b0;
        end
        if (rsp_fire[p]) open[p][trsp_id[p*BSW_REQ_ID_W+:BSW_REQ_ID_W]] <= 1'b0;
        if (req_fire[p]) begin
          automatic int k = int'(treq_id[p*BSW_REQ_ID_W+:BSW_REQ_ID_W]);
          automatic int h = p / 2;
          automatic logic m = treq_priv[p*BSW_PRIV_W+:BSW_PRIV_W] == BSW_PRIV_M;
          open[p][k] <= 1'b1;
          age[p][k] <= 1;
          quiet[p][k] <= !ctx_fire[h];
          walkless[p][k] <= !ctx_fire[h] && (treq_virt[p] ?
              ((vsatp_mode[h] == BSW_MODE_BARE) && (hgatp_mode[h] == BSW_MODE_BARE)) :
              (m || (satp_mode[h] == BSW_MODE_BARE)));
          virt[p][k] <= treq_virt[p];
          machine[p][k] <= m;
          vpn[p][k] <= treq_va[p*BSW_VA_W+BSW_PAGE_SHIFT+:BSW_VPN_W];
          req_satp_mode[p][k] <= satp_mode[h];
          req_satp_asid[p][k] <= satp_asid[h];
          req_vsatp_mode[p][k] <= vsatp_mode[h];
          req_vsatp_asid[p][k] <= vsatp_asid[h];
          req_hgatp_mode[p][k] <= hgatp_mode[h];
          req_vmid[p][k] <= hgatp_vmid[h];
          lost_at[p][k] <= lost_count;
        end
      end
    end
  end

  // Check exactly-once answers and the answer bound
  for (genvar p = 0; p < NUM_L1; p++) begin : g_port
    wire [BSW_REQ_ID_W-1:0] id = trsp_id[p*BSW_REQ_ID_W+:BSW_REQ_ID_W];

    a_twin_top_once :
    assert property (@(posedge clk) disable iff (!rst_n) trsp_valid[p] |-> open[p][id])
    else $error("bsw_top: port %0d answers ID %0d, which has no request open", p, id);

    a_twin_top_hold :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_wait[p] |-> trsp_valid[p])
    else $error("bsw_top: port %0d drops a presented response", p);

    a_twin_top_ctx_gap :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_written[p/2] |-> !req_fire[p])
    else $error("bsw_top: port %0d accepts a request in the cycle after a context write", p);

    for (genvar k = 0; k < NUM_IDS; k++) begin : g_id
      wire shown = trsp_valid[p] && (id == k);

      // Add two walks for each AtomicCompare lost since the request was accepted
      wire [31:0] lost = lost_count - lost_at[p][k];
      wire signed [63:0] bound = answer_bound + 2 * longint'(lost) * walk;

      a_twin_top_walkless :
      assert property (@(posedge clk) disable iff (!rst_n)
          open[p][k] && walkless[p][k] && !shown |-> longint'(age[p][k]) < walkless_bound)
      else $error("bsw_top: port %0d ID %0d needs no walk and is not answered in %0d cycles", p, k,
                  walkless_bound);

      a_twin_top_bound :
      assert property (@(posedge clk) disable iff (!rst_n) open[p][k] && !shown |-> longint'(age[p][k]) < bound)
      else $error("bsw_top: port %0d ID %0d is not answered in %0d cycles", p, k, bound);
    end
  end

  // Follow the first removing fence accepted after a marked PTE was read
  logic mark_seen;
  logic fence_taken;
  logic global_seen;
  logic fence_over;
  int fence_open[NUM_HARTS];
  int fence_ahead;
  int chosen_hart;
  logic [BSW_FENCE_TYPE_W-1:0] chosen_type;
  logic [BSW_XLEN-1:0] chosen_rs1;
  logic [BSW_XLEN-1:0] chosen_rs2;
  logic chosen_rs1_x0;
  logic chosen_rs2_x0;
  logic chosen_virt;
  logic [BSW_VMID_W-1:0] chosen_vmid;
  logic mark_read;
  logic mark_global;

  wire [NUM_HARTS-1:0] fence_fire = fence_valid & fence_ready;
  logic [NUM_HARTS-1:0] fence_removes;

  // Pass over SFENCE.W.INVAL and SFENCE.INVAL.IR, which remove nothing
  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      fence_removes[h] = (fence_type[h*BSW_FENCE_TYPE_W+:BSW_FENCE_TYPE_W] != BSW_FENCE_W_INVAL) &&
          (fence_type[h*BSW_FENCE_TYPE_W+:BSW_FENCE_TYPE_W] != BSW_FENCE_INVAL_IR);
    end
  end

  always_comb begin
    mark_read = 1'b0;
    mark_global = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (m_axi_rvalid[s] && m_axi_rready[s] && (m_axi_rdata[s*BSW_AXI_DATA_W+37+:17] == MARK)) begin
        mark_read = 1'b1;
        mark_global = mark_global || m_axi_rdata[s*BSW_AXI_DATA_W+5];
      end
    end
  end

  // Start a new round at every marked read, because it can show a new marked mapping
  // The interface allows any PTE value at any time, so a marked read between the chosen fence's
  // acceptance and its done ends the round as well. A marked global leaf keeps the ASID forms from
  // covering requests for the rest of the run, because those forms leave global entries in place.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_seen <= 1'b0;
      global_seen <= 1'b0;
      fence_taken <= 1'b0;
      fence_over <= 1'b0;
      fence_ahead <= 0;
      chosen_hart <= 0;
      for (int h = 0; h < NUM_HARTS; h++) fence_open[h] <= 0;
    end else begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        fence_open[h] <= fence_open[h] + int'(fence_fire[h]) - int'(fence_done[h]);
      end
      if (mark_read) begin
        global_seen <= global_seen || mark_global;
        mark_seen <= 1'b1;
        fence_taken <= 1'b0;
        fence_over <= 1'b0;
      end else if (mark_seen && !fence_taken && (|(fence_fire & fence_removes))) begin
        for (int h = NUM_HARTS - 1; h >= 0; h--) begin
          if (fence_fire[h] && fence_removes[h]) begin
            chosen_hart <= h;
            fence_ahead <= fence_open[h] - int'(fence_done[h]);
            chosen_type <= fence_type[h*BSW_FENCE_TYPE_W+:BSW_FENCE_TYPE_W];
            chosen_rs1 <= fence_rs1[h*BSW_XLEN+:BSW_XLEN];
            chosen_rs2 <= fence_rs2[h*BSW_XLEN+:BSW_XLEN];
            chosen_rs1_x0 <= fence_rs1_x0[h];
            chosen_rs2_x0 <= fence_rs2_x0[h];
            chosen_virt <= fence_virt[h];
            chosen_vmid <= fence_vmid[h*BSW_VMID_W+:BSW_VMID_W];
          end
        end
        fence_taken <= 1'b1;
      end else if (fence_taken && !fence_over && fence_done[chosen_hart]) begin
        if (fence_ahead == 0) fence_over <= 1'b1;
        else fence_ahead <= fence_ahead - 1;
      end
    end
  end

  // Decide whether the chosen fence covers a request
  function automatic logic covers(input int p, input int k);
    logic sfence;
    logic vvma;
    logic gvma;
    logic addr_ok;
    logic asid_ok;
    sfence = (chosen_type == BSW_FENCE_SFENCE_VMA) || (chosen_type == BSW_FENCE_SINVAL_VMA);
    vvma = (chosen_type == BSW_FENCE_HFENCE_VVMA) || (chosen_type == BSW_FENCE_HINVAL_VVMA) || (sfence && chosen_virt);
    gvma = (chosen_type == BSW_FENCE_HFENCE_GVMA) || (chosen_type == BSW_FENCE_HINVAL_GVMA);
    addr_ok = chosen_rs1_x0 || (vpn[p][k] == chosen_rs1[BSW_PAGE_SHIFT+:BSW_VPN_W]);
    asid_ok = chosen_rs2_x0 || (!global_seen &&
        ((virt[p][k] ? req_vsatp_asid[p][k] : req_satp_asid[p][k]) == chosen_rs2[BSW_ASID_W-1:0]));
    if (!quiet[p][k] || (p / 2 != chosen_hart)) return 1'b0;
    if (sfence && !chosen_virt) begin
      return !virt[p][k] && !machine[p][k] && (req_satp_mode[p][k] != BSW_MODE_BARE) && addr_ok && asid_ok;
    end
    if (vvma) begin
      return virt[p][k] && (req_vmid[p][k] == chosen_vmid) && (req_vsatp_mode[p][k] != BSW_MODE_BARE) &&
          (req_hgatp_mode[p][k] == BSW_MODE_BARE) && addr_ok && asid_ok;
    end
    if (gvma) begin
      return virt[p][k] && (req_hgatp_mode[p][k] != BSW_MODE_BARE) &&
          (chosen_rs2_x0 || (req_vmid[p][k] == chosen_rs2[BSW_VMID_W-1:0])) &&
          (chosen_rs1_x0 || ((req_vsatp_mode[p][k] == BSW_MODE_BARE) &&
                             (vpn[p][k] == chosen_rs1[BSW_PAGE_SHIFT-2+:BSW_VPN_W])));
    end
    return 1'b0;
  endfunction

  // Check that no covered answer after done uses a marked PTE
  for (genvar p = 0; p < NUM_L1; p++) begin : g_fence
    wire [BSW_REQ_ID_W-1:0] id = trsp_id[p*BSW_REQ_ID_W+:BSW_REQ_ID_W];
    wire stale = !trsp_fault[p] && (trsp_pa[p*BSW_PA_W+39+:17] == MARK);

    a_twin_top_fence :
    assert property (@(posedge clk) disable iff (!rst_n)
        fence_over && !mark_read && rsp_fire[p] && open[p][id] && covers(p, int'(id)) |-> !stale)
    else $error("bsw_top: port %0d ID %0d answered after the done of a covering fence with a marked PTE", p, id);

    c_twin_top_fence :
    cover property (@(posedge clk) disable iff (!rst_n)
        fence_over && !mark_read && rsp_fire[p] && open[p][id] && covers(p, int'(id)) && !trsp_fault[p]);
  end

  // Cover a marked read inside the window
  c_twin_top_mark_window :
  cover property (@(posedge clk) disable iff (!rst_n) fence_taken && !fence_over && mark_read);

endmodule

`default_nettype wire
