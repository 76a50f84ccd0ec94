// Cluster formal environment and checks
`default_nettype none

// Pick the environment latencies of a task
`ifndef BSW_ENV_READY_WAIT
`define BSW_ENV_READY_WAIT 1
`endif
`ifndef BSW_ENV_LAT_READ
`define BSW_ENV_LAT_READ 2
`endif
`ifndef BSW_ENV_LAT_ATOMIC
`define BSW_ENV_LAT_ATOMIC 3
`endif
`ifndef BSW_ENV_LAT_PMP
`define BSW_ENV_LAT_PMP 2
`endif
`ifndef BSW_ENV_CORE_STALL
`define BSW_ENV_CORE_STALL 1
`endif

module bsw_formal_top_env #(
    parameter NUM_HARTS = 1,
    parameter NUM_SLICES = 2,
    parameter NUM_WALK = 1,
    parameter MSHR_ENTRIES = 2,
    parameter READY_WAIT = `BSW_ENV_READY_WAIT,
    parameter LAT_READ = `BSW_ENV_LAT_READ,
    parameter LAT_ATOMIC = `BSW_ENV_LAT_ATOMIC,
    parameter LAT_PMP = `BSW_ENV_LAT_PMP,
    parameter CORE_STALL = `BSW_ENV_CORE_STALL,
    parameter FENCE_LATENCY = 128,
    localparam NUM_L1 = 2 * NUM_HARTS
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [                     NUM_L1-1:0] treq_valid,
    input wire [                     NUM_L1-1:0] treq_ready,
    input wire [        NUM_L1*BSW_REQ_ID_W-1:0] treq_id,
    input wire [            NUM_L1*BSW_VA_W-1:0] treq_va,
    input wire [          NUM_L1*BSW_PRIV_W-1:0] treq_priv,
    input wire [           NUM_L1*BSW_ACC_W-1:0] treq_acc,
    input wire [                     NUM_L1-1:0] treq_virt,
    input wire [                     NUM_L1-1:0] treq_sum,
    input wire [                     NUM_L1-1:0] treq_mxr,
    input wire [                     NUM_L1-1:0] treq_vsum,
    input wire [                     NUM_L1-1:0] treq_vmxr,
    input wire [                     NUM_L1-1:0] treq_hlv,
    input wire [                     NUM_L1-1:0] treq_hlvx,
    input wire [                     NUM_L1-1:0] trsp_valid,
    input wire [                     NUM_L1-1:0] trsp_ready,
    input wire [        NUM_L1*BSW_REQ_ID_W-1:0] trsp_id,
    input wire [            NUM_L1*BSW_PA_W-1:0] trsp_pa,
    input wire [                     NUM_L1-1:0] trsp_fault,
    input wire [                  NUM_HARTS-1:0] ctx_valid,
    input wire [                  NUM_HARTS-1:0] ctx_ready,
    input wire [    NUM_HARTS*BSW_CTX_SEL_W-1:0] ctx_sel,
    input wire [         NUM_HARTS*BSW_XLEN-1:0] ctx_data,
    input wire [                  NUM_HARTS-1:0] fence_valid,
    input wire [                  NUM_HARTS-1:0] fence_ready,
    input wire [ NUM_HARTS*BSW_FENCE_TYPE_W-1:0] fence_type,
    input wire [         NUM_HARTS*BSW_XLEN-1:0] fence_rs1,
    input wire [         NUM_HARTS*BSW_XLEN-1:0] fence_rs2,
    input wire [                  NUM_HARTS-1:0] fence_rs1_x0,
    input wire [                  NUM_HARTS-1:0] fence_rs2_x0,
    input wire [                  NUM_HARTS-1:0] fence_virt,
    input wire [       NUM_HARTS*BSW_VMID_W-1:0] fence_vmid,
    input wire [                  NUM_HARTS-1:0] fence_done,
    input wire [                 NUM_SLICES-1:0] m_axi_arvalid,
    input wire [                 NUM_SLICES-1:0] m_axi_arready,
    input wire [    NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_arid,
    input wire [                 NUM_SLICES-1:0] m_axi_rvalid,
    input wire [                 NUM_SLICES-1:0] m_axi_rready,
    input wire [    NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_rid,
    input wire [  NUM_SLICES*BSW_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [                 NUM_SLICES-1:0] m_axi_rlast,
    input wire [                 NUM_SLICES-1:0] m_axi_awvalid,
    input wire [                 NUM_SLICES-1:0] m_axi_awready,
    input wire [    NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_awid,
    input wire [                 NUM_SLICES-1:0] m_axi_wvalid,
    input wire [                 NUM_SLICES-1:0] m_axi_wready,
    input wire [                 NUM_SLICES-1:0] m_axi_bvalid,
    input wire [                 NUM_SLICES-1:0] m_axi_bready,
    input wire [    NUM_SLICES*BSW_AXI_ID_W-1:0] m_axi_bid,
    input wire [                 NUM_SLICES-1:0] pmp_req_valid,
    input wire [                 NUM_SLICES-1:0] pmp_req_ready,
    input wire [                 NUM_SLICES-1:0] pmp_rsp_valid,
    input wire                                   s_apb_psel,
    input wire                                   s_apb_penable
);

  `include "bsw_defs.vh"

  localparam NUM_IDS = 1 << BSW_REQ_ID_W;
  localparam NUM_AXI_IDS = 1 << BSW_AXI_ID_W;
  localparam REQ_W = BSW_REQ_ID_W + BSW_VA_W + BSW_PRIV_W + BSW_ACC_W + 7;
  localparam MARK_W = BSW_PA_W - 39;
  localparam WALKLESS_BOUND = 2 + 16 * CORE_STALL;
  // Bound each transfer behind eight others of its port
  localparam LR = READY_WAIT + NUM_AXI_IDS * LAT_READ;
  localparam LA = 2 * READY_WAIT + (NUM_AXI_IDS + 2) * LAT_ATOMIC;
  localparam LP = NUM_AXI_IDS * LAT_PMP;
  localparam TWALK = 24 * (LP + 2 * LR + 8) + 7 * (LP + 2 * LA + FENCE_LATENCY + 8);
  localparam ENTRY_WALKS = (NUM_L1 + 8 + NUM_WALK - 1) / NUM_WALK;
  localparam ISSUE_WALKS = (MSHR_ENTRIES + NUM_WALK - 1) / NUM_WALK;
  localparam TTRY = (ENTRY_WALKS + 2 * ISSUE_WALKS + 2) * TWALK + 386;
  localparam ANSWER_BOUND = 2 * (BSW_RETRY_LIMIT + 4 * NUM_HARTS + 5) * TTRY + 16 * CORE_STALL;
  localparam AGE_W = $clog2(ANSWER_BOUND + 2);

  integer i;
  integer s;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
`ifdef BSW_ENV_ONE_RESET
    if (started) assume (rst_n);
`endif
    assume (!s_apb_psel && !s_apb_penable);
  end

  // Pick free constants and the memory store
  wire [31:0] pick_value;
  wire [31:0] store_value;

  bsw_formal_anyconst u_pick (.value(pick_value));
  bsw_formal_anyseq u_store (.value(store_value));

  wire [      MARK_W-1:0] mark = pick_value[MARK_W-1:0];
  wire                    global_ok = pick_value[17];
  wire                    pick_port = pick_value[18];
  wire [BSW_REQ_ID_W-1:0] pick_id = pick_value[22:19];
  wire                    store_now = store_value[0];

  // Track the context of hart 0
  reg  [  BSW_MODE_W-1:0] satp_mode_q;
  reg  [  BSW_ASID_W-1:0] satp_asid_q;
  reg  [  BSW_MODE_W-1:0] vsatp_mode_q;
  reg  [  BSW_ASID_W-1:0] vsatp_asid_q;
  reg  [  BSW_MODE_W-1:0] hgatp_mode_q;
  reg  [  BSW_VMID_W-1:0] hgatp_vmid_q;
  reg                     ctx_written_q;

  wire                    ctx_fire = ctx_valid[0] && ctx_ready[0];
  wire [  BSW_MODE_W-1:0] ctx_mode = (ctx_data[63:60] == BSW_ATP_SV39) ? BSW_MODE_SV39 :
      (ctx_data[63:60] == BSW_ATP_SV48) ? BSW_MODE_SV48 : BSW_MODE_BARE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      satp_mode_q   <= BSW_MODE_BARE;
      satp_asid_q   <= {BSW_ASID_W{1'b0}};
      vsatp_mode_q  <= BSW_MODE_BARE;
      vsatp_asid_q  <= {BSW_ASID_W{1'b0}};
      hgatp_mode_q  <= BSW_MODE_BARE;
      hgatp_vmid_q  <= {BSW_VMID_W{1'b0}};
      ctx_written_q <= 1'b0;
    end else begin
      ctx_written_q <= ctx_fire;
      if (ctx_fire && (ctx_sel[2:0] == BSW_CTX_SATP)) begin
        satp_mode_q <= ctx_mode;
        satp_asid_q <= ctx_data[59:44];
      end
      if (ctx_fire && (ctx_sel[2:0] == BSW_CTX_VSATP)) begin
        vsatp_mode_q <= ctx_mode;
        vsatp_asid_q <= ctx_data[59:44];
      end
      if (ctx_fire && (ctx_sel[2:0] == BSW_CTX_HGATP)) begin
        hgatp_mode_q <= ctx_mode;
        hgatp_vmid_q <= ctx_data[57:44];
      end
    end
  end

  // Constrain the cores
  reg [       NUM_L1-1:0] req_wait_q;
  reg [ NUM_L1*REQ_W-1:0] req_hold_q;
  reg [       NUM_L1-1:0] rsp_wait_q;
  reg [NUM_L1*4-1:0] rsp_stall_q;
  reg [NUM_L1*NUM_IDS-1:0] open_q;
  reg [NUM_HARTS-1:0] ctx_wait_q;
  reg [BSW_CTX_SEL_W+BSW_XLEN-1:0] ctx_hold_q;
  reg [NUM_HARTS-1:0] fence_wait_q;
  reg [BSW_FENCE_TYPE_W+2*BSW_XLEN+3+BSW_VMID_W-1:0] fence_hold_q;

  wire [NUM_L1*REQ_W-1:0] req_payload;
  wire [NUM_L1-1:0] req_fire = treq_valid & treq_ready;
  wire [NUM_L1-1:0] rsp_fire = trsp_valid & trsp_ready;
  wire fence_fire = fence_valid[0] && fence_ready[0];

  genvar p;
  generate
    for (p = 0; p < NUM_L1; p = p + 1) begin : g_payload
      assign req_payload[p*REQ_W+:REQ_W] = {
        treq_id[p*BSW_REQ_ID_W+:BSW_REQ_ID_W],
        treq_va[p*BSW_VA_W+:BSW_VA_W],
        treq_priv[p*BSW_PRIV_W+:BSW_PRIV_W],
        treq_acc[p*BSW_ACC_W+:BSW_ACC_W],
        treq_virt[p],
        treq_sum[p],
        treq_mxr[p],
        treq_vsum[p],
        treq_vmxr[p],
        treq_hlv[p],
        treq_hlvx[p]
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q   <= {NUM_L1{1'b0}};
      rsp_wait_q   <= {NUM_L1{1'b0}};
      rsp_stall_q  <= {NUM_L1 * 4{1'b0}};
      open_q       <= {NUM_L1 * NUM_IDS{1'b0}};
      ctx_wait_q   <= {NUM_HARTS{1'b0}};
      fence_wait_q <= {NUM_HARTS{1'b0}};
    end else begin
      req_wait_q   <= treq_valid & ~treq_ready;
      rsp_wait_q   <= trsp_valid & ~trsp_ready;
      ctx_wait_q   <= ctx_valid & ~ctx_ready;
      fence_wait_q <= fence_valid & ~fence_ready;
      for (i = 0; i < NUM_L1; i = i + 1) begin
        rsp_stall_q[i*4+:4] <= (trsp_valid[i] && !trsp_ready[i]) ? rsp_stall_q[i*4+:4] + 4'd1 : 4'd0;
        if (rsp_fire[i]) open_q[i*NUM_IDS+trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]] <= 1'b0;
        if (req_fire[i]) open_q[i*NUM_IDS+treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    req_hold_q   <= req_payload;
    ctx_hold_q   <= {ctx_sel, ctx_data};
    fence_hold_q <= {fence_type, fence_rs1, fence_rs2, fence_rs1_x0, fence_rs2_x0, fence_virt, fence_vmid};
  end

  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < NUM_L1; i = i + 1) begin
        if (req_wait_q[i]) begin
          assume (treq_valid[i] && (req_payload[i*REQ_W+:REQ_W] == req_hold_q[i*REQ_W+:REQ_W]));
        end
        if (treq_valid[i]) begin
          assume (treq_priv[i*BSW_PRIV_W+:BSW_PRIV_W] != 2'd2);
          assume (treq_acc[i*BSW_ACC_W+:BSW_ACC_W] != 2'd3);
          assume (!treq_hlvx[i] || (treq_hlv[i] && (treq_acc[i*BSW_ACC_W+:BSW_ACC_W] == BSW_ACC_READ)));
          assume (!treq_hlv[i] || treq_virt[i]);
          assume (!treq_virt[i] || (treq_priv[i*BSW_PRIV_W+:BSW_PRIV_W] != BSW_PRIV_M));
          assume (!open_q[i*NUM_IDS+treq_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]]);
`ifdef BSW_CHECK_TOP_FENCE
          assume (treq_va[i*BSW_VA_W+39+:MARK_W] != mark);
`endif
        end
        if (rsp_stall_q[i*4+:4] >= CORE_STALL) assume (trsp_ready[i]);
      end
      if (ctx_wait_q[0]) assume (ctx_valid[0] && ({ctx_sel, ctx_data} == ctx_hold_q));
      if (ctx_valid[0]) begin
        assume (ctx_sel[2:0] <= BSW_CTX_HENVCFG);
        if (ctx_sel[2:0] <= BSW_CTX_HGATP) begin
          assume ((ctx_data[63:60] == BSW_ATP_BARE) || (ctx_data[63:60] == BSW_ATP_SV39) ||
                  (ctx_data[63:60] == BSW_ATP_SV48));
        end
      end
      if (fence_wait_q[0]) begin
        assume (fence_valid[0] && ({fence_type, fence_rs1, fence_rs2, fence_rs1_x0, fence_rs2_x0,
                                    fence_virt, fence_vmid} == fence_hold_q));
      end
    end
  end

  // Constrain the AXI subordinates and the PMA/PMP checkers
  reg [NUM_SLICES*NUM_AXI_IDS-1:0] read_open_q;
  reg [NUM_SLICES*BSW_AXI_ID_W-1:0] atomic_id_q;
  reg [NUM_SLICES-1:0] atomic_r_q;
  reg [NUM_SLICES-1:0] atomic_b_q;
  reg [NUM_SLICES*2-1:0] wbeat_q;
  reg [NUM_SLICES*4-1:0] read_idle_q;
  reg [NUM_SLICES*4-1:0] atomic_idle_q;
  reg [NUM_SLICES*4-1:0] ar_wait_q;
  reg [NUM_SLICES*4-1:0] aw_wait_q;
  reg [NUM_SLICES*4-1:0] w_wait_q;
  reg [NUM_SLICES*4-1:0] pmp_wait_q;
  reg [NUM_SLICES*4-1:0] pmp_open_q;
  reg [NUM_SLICES*4-1:0] pmp_idle_q;
  reg store_seen_q;

  wire [NUM_SLICES-1:0] ar_fire = m_axi_arvalid & m_axi_arready;
  wire [NUM_SLICES-1:0] aw_fire = m_axi_awvalid & m_axi_awready;
  wire [NUM_SLICES-1:0] w_fire = m_axi_wvalid & m_axi_wready;
  wire [NUM_SLICES-1:0] r_fire = m_axi_rvalid & m_axi_rready;
  wire [NUM_SLICES-1:0] b_fire = m_axi_bvalid & m_axi_bready;
  wire [NUM_SLICES-1:0] pmp_fire = pmp_req_valid & pmp_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q   <= {NUM_SLICES * NUM_AXI_IDS{1'b0}};
      atomic_id_q   <= {NUM_SLICES * BSW_AXI_ID_W{1'b0}};
      atomic_r_q    <= {NUM_SLICES{1'b0}};
      atomic_b_q    <= {NUM_SLICES{1'b0}};
      wbeat_q       <= {NUM_SLICES * 2{1'b0}};
      read_idle_q   <= {NUM_SLICES * 4{1'b0}};
      atomic_idle_q <= {NUM_SLICES * 4{1'b0}};
      ar_wait_q     <= {NUM_SLICES * 4{1'b0}};
      aw_wait_q     <= {NUM_SLICES * 4{1'b0}};
      w_wait_q      <= {NUM_SLICES * 4{1'b0}};
      pmp_wait_q    <= {NUM_SLICES * 4{1'b0}};
      pmp_open_q    <= {NUM_SLICES * 4{1'b0}};
      pmp_idle_q    <= {NUM_SLICES * 4{1'b0}};
      store_seen_q  <= 1'b0;
    end else begin
      store_seen_q <= store_seen_q || store_now;
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        ar_wait_q[s*4+:4] <= (m_axi_arvalid[s] && !m_axi_arready[s]) ? ar_wait_q[s*4+:4] + 4'd1 : 4'd0;
        aw_wait_q[s*4+:4] <= (m_axi_awvalid[s] && !m_axi_awready[s]) ? aw_wait_q[s*4+:4] + 4'd1 : 4'd0;
        w_wait_q[s*4+:4] <= (m_axi_wvalid[s] && !m_axi_wready[s]) ? w_wait_q[s*4+:4] + 4'd1 : 4'd0;
        pmp_wait_q[s*4+:4] <= (pmp_req_valid[s] && !pmp_req_ready[s]) ? pmp_wait_q[s*4+:4] + 4'd1 : 4'd0;

        // Reads
        if (r_fire[s] && read_open_q[s*NUM_AXI_IDS+m_axi_rid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]]) begin
          read_open_q[s*NUM_AXI_IDS+m_axi_rid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]] <= 1'b0;
        end
        if (ar_fire[s]) read_open_q[s*NUM_AXI_IDS+m_axi_arid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]] <= 1'b1;
        read_idle_q[s*4+:4] <= (r_fire[s] || !(|read_open_q[s*NUM_AXI_IDS+:NUM_AXI_IDS])) ? 4'd0 :
            read_idle_q[s*4+:4] + 4'd1;

        // AtomicCompares
        if (aw_fire[s]) begin
          atomic_id_q[s*BSW_AXI_ID_W+:BSW_AXI_ID_W] <= m_axi_awid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W];
          atomic_r_q[s] <= 1'b1;
          atomic_b_q[s] <= 1'b1;
        end else begin
          if (r_fire[s] && atomic_r_q[s] &&
              (m_axi_rid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W] == atomic_id_q[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]) &&
              !read_open_q[s*NUM_AXI_IDS+m_axi_rid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]]) begin
            atomic_r_q[s] <= 1'b0;
          end
          if (b_fire[s]) atomic_b_q[s] <= 1'b0;
        end
        if (aw_fire[s] && w_fire[s]) wbeat_q[s*2+:2] <= 2'd1;
        else if (aw_fire[s]) wbeat_q[s*2+:2] <= 2'd0;
        else if (w_fire[s]) wbeat_q[s*2+:2] <= wbeat_q[s*2+:2] + 2'd1;
        atomic_idle_q[s*4+:4] <= (r_fire[s] || b_fire[s] || !(atomic_r_q[s] || atomic_b_q[s])) ? 4'd0 :
            atomic_idle_q[s*4+:4] + 4'd1;

        // PMA/PMP checks
        pmp_open_q[s*4+:4] <= pmp_open_q[s*4+:4] + {3'd0, pmp_fire[s]} - {3'd0, pmp_rsp_valid[s]};
        pmp_idle_q[s*4+:4] <= (pmp_rsp_valid[s] || (pmp_open_q[s*4+:4] == 4'd0)) ? 4'd0 :
            pmp_idle_q[s*4+:4] + 4'd1;
      end
    end
  end

  // The AtomicCompare's responses wait for both W beats, which may come before its AW.
  always @(*) begin
    if (rst_n) begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        if (ar_wait_q[s*4+:4] >= READY_WAIT) assume (m_axi_arready[s]);
        if (aw_wait_q[s*4+:4] >= READY_WAIT) assume (m_axi_awready[s]);
        if (w_wait_q[s*4+:4] >= READY_WAIT) assume (m_axi_wready[s]);
        if (pmp_wait_q[s*4+:4] >= READY_WAIT) assume (pmp_req_ready[s]);
        assume (!m_axi_rvalid[s] || m_axi_rready[s]);
        assume (!m_axi_bvalid[s] || m_axi_bready[s]);
        if (m_axi_rvalid[s]) begin
          assume (m_axi_rlast[s]);
          assume (read_open_q[s*NUM_AXI_IDS+m_axi_rid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]] ||
                  (atomic_r_q[s] && (wbeat_q[s*2+:2] == 2'd2) &&
                   (m_axi_rid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W] == atomic_id_q[s*BSW_AXI_ID_W+:BSW_AXI_ID_W])));
`ifdef BSW_CHECK_TOP_FENCE
          if (store_seen_q || store_now) begin
            assume (m_axi_rdata[s*BSW_AXI_DATA_W+37+:MARK_W] != mark);
          end
          if (!global_ok) assume (!m_axi_rdata[s*BSW_AXI_DATA_W+5]);
`endif
        end
        if (m_axi_bvalid[s]) begin
          assume (atomic_b_q[s] && (wbeat_q[s*2+:2] == 2'd2) &&
                  (m_axi_bid[s*BSW_AXI_ID_W+:BSW_AXI_ID_W] == atomic_id_q[s*BSW_AXI_ID_W+:BSW_AXI_ID_W]));
        end
        if ((|read_open_q[s*NUM_AXI_IDS+:NUM_AXI_IDS]) && (read_idle_q[s*4+:4] >= LAT_READ)) begin
          assume (m_axi_rvalid[s]);
        end
        if ((atomic_r_q[s] || atomic_b_q[s]) && (atomic_idle_q[s*4+:4] >= LAT_ATOMIC) &&
            (wbeat_q[s*2+:2] == 2'd2)) begin
          assume (m_axi_rvalid[s] || m_axi_bvalid[s]);
        end
        if (pmp_rsp_valid[s]) assume (pmp_open_q[s*4+:4] != 4'd0);
        if ((pmp_open_q[s*4+:4] != 4'd0) && (pmp_idle_q[s*4+:4] >= LAT_PMP)) assume (pmp_rsp_valid[s]);
      end
    end
  end

  // Follow one chosen request
  reg                  pick_open_q;
  reg [     AGE_W-1:0] pick_age_q;
  reg                  pick_quiet_q;
  reg                  pick_walkless_q;
  reg [ BSW_VPN_W-1:0] pick_vpn_q;
  reg                  pick_virt_q;
  reg                  pick_machine_q;
  reg [BSW_MODE_W-1:0] pick_satp_mode_q;
  reg [BSW_ASID_W-1:0] pick_satp_asid_q;
  reg [BSW_MODE_W-1:0] pick_vsatp_mode_q;
  reg [BSW_ASID_W-1:0] pick_vsatp_asid_q;
  reg [BSW_MODE_W-1:0] pick_hgatp_mode_q;
  reg [BSW_VMID_W-1:0] pick_vmid_q;

  wire pick_accept = req_fire[pick_port] && (treq_id[pick_port*BSW_REQ_ID_W+:BSW_REQ_ID_W] == pick_id);
  wire pick_shown = trsp_valid[pick_port] && (trsp_id[pick_port*BSW_REQ_ID_W+:BSW_REQ_ID_W] == pick_id);
  wire pick_answer = pick_shown && trsp_ready[pick_port];
  wire [BSW_VA_W-1:0] pick_va = treq_va[pick_port*BSW_VA_W+:BSW_VA_W];
  wire pick_machine = treq_priv[pick_port*BSW_PRIV_W+:BSW_PRIV_W] == BSW_PRIV_M;
  wire pick_bare = treq_virt[pick_port] ? ((vsatp_mode_q == BSW_MODE_BARE) && (hgatp_mode_q == BSW_MODE_BARE)) :
      (pick_machine || (satp_mode_q == BSW_MODE_BARE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_open_q <= 1'b0;
      pick_age_q <= {AGE_W{1'b0}};
      pick_quiet_q <= 1'b0;
      pick_walkless_q <= 1'b0;
    end else begin
      if (pick_accept) begin
        pick_open_q <= 1'b1;
        pick_age_q <= {{AGE_W - 1{1'b0}}, 1'b1};
        pick_quiet_q <= !ctx_fire;
        pick_walkless_q <= pick_bare && !ctx_fire;
      end else if (pick_open_q) begin
        if (pick_answer) pick_open_q <= 1'b0;
        if (pick_age_q != {AGE_W{1'b1}}) pick_age_q <= pick_age_q + 1'b1;
        if (ctx_fire) pick_quiet_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_accept) begin
      pick_vpn_q <= pick_va[BSW_PAGE_SHIFT+:BSW_VPN_W];
      pick_virt_q <= treq_virt[pick_port];
      pick_machine_q <= pick_machine;
      pick_satp_mode_q <= satp_mode_q;
      pick_satp_asid_q <= satp_asid_q;
      pick_vsatp_mode_q <= vsatp_mode_q;
      pick_vsatp_asid_q <= vsatp_asid_q;
      pick_hgatp_mode_q <= hgatp_mode_q;
      pick_vmid_q <= hgatp_vmid_q;
    end
  end

  // Check exactly-once answers and the answer bound
`ifdef BSW_CHECK_TOP_ONCE
  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < NUM_L1; i = i + 1) begin
        assert (!trsp_valid[i] || open_q[i*NUM_IDS+trsp_id[i*BSW_REQ_ID_W+:BSW_REQ_ID_W]]);
        if (rsp_wait_q[i]) assert (trsp_valid[i]);
        if (ctx_written_q) assert (!req_fire[i]);
      end
      assert (!pick_open_q || pick_shown || !pick_walkless_q || (pick_age_q < WALKLESS_BOUND));
      assert (!pick_open_q || pick_shown || (pick_age_q < ANSWER_BOUND));
    end
  end
`endif

  // Follow the first fence accepted after the store
  reg                        fence_taken_q;
  reg                        fence_over_q;
  reg [                 3:0] fence_open_q;
  reg [                 3:0] fence_ahead_q;
  reg [BSW_FENCE_TYPE_W-1:0] chosen_type_q;
  reg [       BSW_VPN_W-1:0] chosen_vpn_q;
  reg [       BSW_VPN_W-1:0] chosen_gpn_q;
  reg [      BSW_ASID_W-1:0] chosen_asid_q;
  reg [      BSW_VMID_W-1:0] chosen_rs2_vmid_q;
  reg                        chosen_rs1_x0_q;
  reg                        chosen_rs2_x0_q;
  reg                        chosen_virt_q;
  reg [      BSW_VMID_W-1:0] chosen_vmid_q;

  wire fence_choose = fence_fire && store_seen_q && !fence_taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_taken_q <= 1'b0;
      fence_over_q  <= 1'b0;
      fence_open_q  <= 4'd0;
      fence_ahead_q <= 4'd0;
    end else begin
      fence_open_q <= fence_open_q + {3'd0, fence_fire} - {3'd0, fence_done[0]};
      if (fence_choose) begin
        fence_taken_q <= 1'b1;
        fence_ahead_q <= fence_open_q - {3'd0, fence_done[0]};
      end else if (fence_taken_q && !fence_over_q && fence_done[0]) begin
        if (fence_ahead_q == 4'd0) fence_over_q <= 1'b1;
        else fence_ahead_q <= fence_ahead_q - 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (fence_choose) begin
      chosen_type_q <= fence_type[2:0];
      chosen_vpn_q <= fence_rs1[BSW_PAGE_SHIFT+:BSW_VPN_W];
      chosen_gpn_q <= fence_rs1[BSW_PAGE_SHIFT-2+:BSW_VPN_W];
      chosen_asid_q <= fence_rs2[BSW_ASID_W-1:0];
      chosen_rs2_vmid_q <= fence_rs2[BSW_VMID_W-1:0];
      chosen_rs1_x0_q <= fence_rs1_x0[0];
      chosen_rs2_x0_q <= fence_rs2_x0[0];
      chosen_virt_q <= fence_virt[0];
      chosen_vmid_q <= fence_vmid[BSW_VMID_W-1:0];
    end
  end

  // Decide whether the chosen fence covers the chosen request
  wire chosen_sfence = (chosen_type_q == BSW_FENCE_SFENCE_VMA) || (chosen_type_q == BSW_FENCE_SINVAL_VMA);
  wire chosen_vvma = (chosen_type_q == BSW_FENCE_HFENCE_VVMA) || (chosen_type_q == BSW_FENCE_HINVAL_VVMA) ||
      (chosen_sfence && chosen_virt_q);
  wire chosen_gvma = (chosen_type_q == BSW_FENCE_HFENCE_GVMA) || (chosen_type_q == BSW_FENCE_HINVAL_GVMA);
  wire addr_ok = chosen_rs1_x0_q || (pick_vpn_q == chosen_vpn_q);
  wire asid_ok = chosen_rs2_x0_q || (!global_ok &&
      ((pick_virt_q ? pick_vsatp_asid_q : pick_satp_asid_q) == chosen_asid_q));
  wire cover_s = chosen_sfence && !chosen_virt_q && !pick_virt_q && !pick_machine_q &&
      (pick_satp_mode_q != BSW_MODE_BARE) && addr_ok && asid_ok;
  wire cover_vv = chosen_vvma && pick_virt_q && !pick_machine_q && (pick_vmid_q == chosen_vmid_q) &&
      (pick_vsatp_mode_q != BSW_MODE_BARE) && (pick_hgatp_mode_q == BSW_MODE_BARE) && addr_ok && asid_ok;
  wire cover_g = chosen_gvma && pick_virt_q && !pick_machine_q && (pick_hgatp_mode_q != BSW_MODE_BARE) &&
      (chosen_rs2_x0_q || (pick_vmid_q == chosen_rs2_vmid_q)) &&
      (chosen_rs1_x0_q || ((pick_vsatp_mode_q == BSW_MODE_BARE) && (pick_vpn_q == chosen_gpn_q)));
  wire pick_covered = pick_quiet_q && (cover_s || cover_vv || cover_g);
  wire pick_stale = !trsp_fault[pick_port] && (trsp_pa[pick_port*BSW_PA_W+39+:MARK_W] == mark);

  // Check that no covered answer after done uses a PTE value from before the store
`ifdef BSW_CHECK_TOP_FENCE
  always @(*) begin
    if (rst_n && fence_over_q && pick_open_q && pick_answer && pick_covered) begin
      assert (!pick_stale);
    end
  end
`endif

  // Show that walks, A/D updates, fences and stale answers are reachable
  reg read_seen_q;
  reg atomic_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q   <= 1'b0;
      atomic_seen_q <= 1'b0;
    end else begin
      if (pick_accept) begin
        read_seen_q   <= 1'b0;
        atomic_seen_q <= 1'b0;
      end else begin
        if (|r_fire) read_seen_q <= 1'b1;
        if (|b_fire) atomic_seen_q <= 1'b1;
      end
    end
  end

  wire covered_answer = fence_over_q && pick_open_q && pick_answer && pick_covered && read_seen_q &&
      !trsp_fault[pick_port];

  // Find the shortest run that holds a fence, a nested walk with an A/D update and a fill
`ifdef BSW_ENV_SINGLE
  // Allow the watched request and the chosen fence only. A task that sets this misses every
  // fault that needs a second request or fence, and says so.
  reg guide_req_q;
  reg guide_fence_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guide_req_q   <= 1'b0;
      guide_fence_q <= 1'b0;
    end else begin
      if (pick_accept) guide_req_q <= 1'b1;
      if (fence_fire) guide_fence_q <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!treq_valid[!pick_port]);
      assume (!treq_valid[pick_port] || ((treq_id[pick_port*BSW_REQ_ID_W+:BSW_REQ_ID_W] == pick_id) &&
                                         !guide_req_q));
      assume (!fence_valid[0] || (store_seen_q && !guide_fence_q));
    end
  end
`endif

`ifdef BSW_ENV_NESTED_ONLY
  // Narrow the contexts to Sv39 over Sv39x4 at table 0 with A/D update on, and the watched
  // request to a V=1 read in the first 1 GiB. Every value is legal, so a run found here is also
  // a run of the free environment.
  always @(*) begin
    if (rst_n) begin
      if (ctx_valid[0]) begin
        assume ((ctx_sel[2:0] == BSW_CTX_VSATP) || (ctx_sel[2:0] == BSW_CTX_HGATP) ||
                (ctx_sel[2:0] == BSW_CTX_MENVCFG) || (ctx_sel[2:0] == BSW_CTX_HENVCFG));
        if (ctx_sel[2:0] <= BSW_CTX_HGATP) assume (ctx_data == {BSW_ATP_SV39, 60'd0});
        else assume (ctx_data == (64'd1 << BSW_ENVCFG_ADUE_BIT));
      end
      if (treq_valid[pick_port]) begin
        assume (treq_virt[pick_port] && (treq_priv[pick_port*BSW_PRIV_W+:BSW_PRIV_W] != BSW_PRIV_M));
        assume ((treq_acc[pick_port*BSW_ACC_W+:BSW_ACC_W] == BSW_ACC_READ) && !treq_hlv[pick_port]);
        assume (!treq_sum[pick_port] && !treq_mxr[pick_port] && !treq_vsum[pick_port] && !treq_vmxr[pick_port]);
        assume (treq_va[pick_port*BSW_VA_W+30+:34] == 34'd0);
      end
`ifdef BSW_PROBE_NESTED
      if (fence_valid[0]) assume (fence_rs1_x0[0] && fence_rs2_x0[0]);
`endif
    end
  end
`endif

`ifdef BSW_PROBE_TIMED
  // Drive the stimulus at its earliest: the store and the fence at once, then hgatp, vsatp and
  // menvcfg, then the watched request. Only PTE data, AXI IDs and responses stay free.
  reg [1:0] timed_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) timed_ctx_q <= 2'd0;
    else if (ctx_fire) timed_ctx_q <= timed_ctx_q + 2'd1;
  end

  always @(*) begin
    if (rst_n) begin
      assume (store_now);
      assume (fence_valid[0] == (store_seen_q && !guide_fence_q));
      if (fence_valid[0]) begin
        assume ((fence_type[2:0] == BSW_FENCE_HFENCE_GVMA) && fence_rs1_x0[0] && fence_rs2_x0[0]);
      end
      assume (ctx_valid[0] == (timed_ctx_q != 2'd3));
      if (ctx_valid[0]) begin
        assume (ctx_sel[2:0] == ((timed_ctx_q == 2'd0) ? BSW_CTX_HGATP :
                                 (timed_ctx_q == 2'd1) ? BSW_CTX_VSATP : BSW_CTX_MENVCFG));
      end
      assume (treq_valid[pick_port] == ((timed_ctx_q == 2'd3) && !guide_req_q));
      if (treq_valid[pick_port]) begin
        assume (treq_priv[pick_port*BSW_PRIV_W+:BSW_PRIV_W] == BSW_PRIV_U);
        assume (treq_va[pick_port*BSW_VA_W+:BSW_VA_W] == {BSW_VA_W{1'b0}});
      end
    end
  end
`endif

`ifdef BSW_PROBE_NESTED
  always @(*) begin
    if (rst_n) begin
      assert (!(fence_over_q && pick_open_q && pick_answer && read_seen_q && atomic_seen_q &&
                !trsp_fault[pick_port] && pick_virt_q && (pick_vsatp_mode_q != BSW_MODE_BARE) &&
                (pick_hgatp_mode_q != BSW_MODE_BARE)));
    end
  end
`endif

`ifdef BSW_COVER_TOP
  always @(*) begin
    if (rst_n) begin
      cover (pick_open_q && pick_answer && read_seen_q && !trsp_fault[pick_port]);
      cover (pick_open_q && pick_answer && read_seen_q && !trsp_fault[pick_port] && pick_virt_q &&
             (pick_vsatp_mode_q != BSW_MODE_BARE) && (pick_hgatp_mode_q != BSW_MODE_BARE));
      cover (pick_open_q && pick_answer && atomic_seen_q && !trsp_fault[pick_port]);
      cover (fence_over_q);
      cover (fence_taken_q && !fence_over_q && pick_open_q && pick_answer && pick_covered && pick_stale);
      cover (fence_over_q && pick_open_q && pick_answer && pick_covered && !trsp_fault[pick_port]);
      cover (fence_over_q && pick_open_q && pick_answer && read_seen_q && atomic_seen_q &&
             !trsp_fault[pick_port] && pick_virt_q && (pick_vsatp_mode_q != BSW_MODE_BARE) &&
             (pick_hgatp_mode_q != BSW_MODE_BARE));
      cover (covered_answer && cover_s && chosen_rs1_x0_q && chosen_rs2_x0_q);
      cover (covered_answer && cover_s && !chosen_rs1_x0_q);
      cover (covered_answer && cover_s && !chosen_rs2_x0_q);
      cover (covered_answer && cover_vv && chosen_rs1_x0_q && chosen_rs2_x0_q);
      cover (covered_answer && cover_vv && !chosen_rs1_x0_q);
      cover (covered_answer && cover_vv && !chosen_rs2_x0_q);
      cover (covered_answer && cover_g && chosen_rs1_x0_q && chosen_rs2_x0_q);
      cover (covered_answer && cover_g && !chosen_rs1_x0_q);
      cover (covered_answer && cover_g && !chosen_rs2_x0_q);
    end
  end
`endif

endmodule

`default_nettype wire
