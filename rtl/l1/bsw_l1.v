// First-level TLB
`default_nettype none

module bsw_l1 #(
    parameter ENTRIES = 32,
    parameter L1_INDEX = 0,
    parameter HART_INDEX = 0,
    parameter NUM_SLICES = 4,
    // Cluster size, read only by the bound checker
    parameter NUM_HARTS = 8,
    parameter NUM_WALK = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     req_valid,
    output wire                     req_ready,
    input  wire [ BSW_REQ_ID_W-1:0] req_id,
    input  wire [     BSW_VA_W-1:0] req_va,
    input  wire [   BSW_PRIV_W-1:0] req_priv,
    input  wire [    BSW_ACC_W-1:0] req_acc,
    input  wire                     req_virt,
    input  wire                     req_sum,
    input  wire                     req_mxr,
    input  wire                     req_vsum,
    input  wire                     req_vmxr,
    /* verilator lint_off UNUSEDSIGNAL */
    // HLV and HSV arrive with V set and the SPVP privilege, which is all the L1 needs.
    input  wire                     req_hlv,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     req_hlvx,
    output wire                     rsp_valid,
    input  wire                     rsp_ready,
    output wire [ BSW_REQ_ID_W-1:0] rsp_id,
    output wire [     BSW_PA_W-1:0] rsp_pa,
    output wire [   BSW_PBMT_W-1:0] rsp_pbmt,
    output wire                     rsp_fault,
    output wire [  BSW_CAUSE_W-1:0] rsp_cause,
    output wire [    BSW_GPA_W-1:0] rsp_gpa,
    output wire                     rsp_implicit,
    output wire                     rsp_implicit_write,
    input  wire                     ctx_valid,
    output wire                     ctx_ready,
    input  wire [BSW_CTX_SEL_W-1:0] ctx_sel,
    input  wire [     BSW_XLEN-1:0] ctx_data,
    input  wire [  BSW_SPACE_W-1:0] space,
    output wire                     miss_valid,
    input  wire                     miss_ready,
    output wire [   BSW_MISS_W-1:0] miss_msg,
    input  wire                     fill_valid,
    input  wire [   BSW_FILL_W-1:0] fill_msg,
    input  wire                     fence_valid,
    input  wire [   BSW_FMSG_W-1:0] fence_msg,
    output wire                     fence_ack,
    output wire                     starve,
    output wire                     aged
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  localparam RSP_CNT_W = 2;
  localparam HOME_GROUP_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  // Decode a page-size code into its ignore mask
  function [BSW_L1_IGN_W-1:0] size_ign;
    input [BSW_SIZE_W-1:0] size;
    begin
      case (size)
        BSW_SIZE_64K: size_ign = BSW_L1_IGN_64K;
        BSW_SIZE_2M: size_ign = BSW_L1_IGN_2M;
        BSW_SIZE_1G: size_ign = BSW_L1_IGN_1G;
        BSW_SIZE_512G: size_ign = BSW_L1_IGN_512G;
        default: size_ign = BSW_L1_IGN_4K;
      endcase
    end
  endfunction

  // Decode an architectural MODE field
  function [BSW_MODE_W-1:0] atp_mode;
    input [3:0] mode;
    begin
      case (mode)
        BSW_ATP_SV39: atp_mode = BSW_MODE_SV39;
        BSW_ATP_SV48: atp_mode = BSW_MODE_SV48;
        default: atp_mode = BSW_MODE_BARE;
      endcase
    end
  endfunction

  // Join a PPN and a VPN under a page size
  function [BSW_PPN_W-1:0] page_join;
    input [BSW_PPN_W-1:0] ppn;
    input [26:0] vpn;
    input [BSW_L1_IGN_W-1:0] ign;
    begin
      page_join = {
        ppn[43:27],
        ign[3] ? vpn[26:18] : ppn[26:18],
        ign[2] ? vpn[17:9] : ppn[17:9],
        ign[1] ? vpn[8:4] : ppn[8:4],
        ign[0] ? vpn[3:0] : ppn[3:0]
      };
    end
  endfunction

  // Fold VPN bits 37:9 into the home slice, one group of log2(NUM_SLICES) bits at a time
  function [BSW_HOME_W-1:0] home_fold;
    input [BSW_VPN_W-1:0] vpn;
    integer b;
    begin
      home_fold = {BSW_HOME_W{1'b0}};
      if (NUM_SLICES > 1) begin
        for (b = BSW_HOME_FOLD_LSB; b < BSW_VPN_W; b = b + 1) begin
          home_fold[(b-BSW_HOME_FOLD_LSB)%HOME_GROUP_W] =
              home_fold[(b-BSW_HOME_FOLD_LSB)%HOME_GROUP_W] ^ vpn[b];
        end
      end
    end
  endfunction

  // Stage a context write for one cycle
  // The shadow changes one cycle after the write, so a request accepted in the write cycle
  // finishes its second stage under the old context.
  reg                     cs_valid_q;
  reg [BSW_CTX_SEL_W-1:0] cs_sel_q;
  reg [     BSW_XLEN-1:0] cs_data_q;
  reg                     l1_up_q;

  assign ctx_ready = l1_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_up_q    <= 1'b0;
      cs_valid_q <= 1'b0;
      cs_sel_q   <= {BSW_CTX_SEL_W{1'b0}};
      cs_data_q  <= {BSW_XLEN{1'b0}};
    end else begin
      l1_up_q    <= 1'b1;
      cs_valid_q <= ctx_valid && l1_up_q;
      cs_sel_q   <= ctx_sel;
      cs_data_q  <= ctx_data;
    end
  end

  // Context shadow
  reg [BSW_MODE_W-1:0] sh_satp_mode;
  reg [BSW_ASID_W-1:0] sh_satp_asid;
  reg [ BSW_PPN_W-1:0] sh_satp_ppn;
  reg [BSW_MODE_W-1:0] sh_vsatp_mode;
  reg [BSW_ASID_W-1:0] sh_vsatp_asid;
  reg [ BSW_PPN_W-1:0] sh_vsatp_ppn;
  reg [BSW_MODE_W-1:0] sh_hgatp_mode;
  reg [BSW_VMID_W-1:0] sh_hgatp_vmid;
  reg [ BSW_PPN_W-1:0] sh_hgatp_ppn;
  reg                  sh_menv_adue;
  reg                  sh_menv_pbmte;
  reg                  sh_henv_adue;
  reg                  sh_henv_pbmte;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_satp_mode  <= BSW_MODE_BARE;
      sh_satp_asid  <= {BSW_ASID_W{1'b0}};
      sh_satp_ppn   <= {BSW_PPN_W{1'b0}};
      sh_vsatp_mode <= BSW_MODE_BARE;
      sh_vsatp_asid <= {BSW_ASID_W{1'b0}};
      sh_vsatp_ppn  <= {BSW_PPN_W{1'b0}};
      sh_hgatp_mode <= BSW_MODE_BARE;
      sh_hgatp_vmid <= {BSW_VMID_W{1'b0}};
      sh_hgatp_ppn  <= {BSW_PPN_W{1'b0}};
      sh_menv_adue  <= 1'b0;
      sh_menv_pbmte <= 1'b0;
      sh_henv_adue  <= 1'b0;
      sh_henv_pbmte <= 1'b0;
    end else if (cs_valid_q) begin
      case (cs_sel_q)
        BSW_CTX_SATP: begin
          sh_satp_mode <= atp_mode(cs_data_q[63:60]);
          sh_satp_asid <= cs_data_q[59:44];
          sh_satp_ppn  <= cs_data_q[43:0];
        end
        BSW_CTX_VSATP: begin
          sh_vsatp_mode <= atp_mode(cs_data_q[63:60]);
          sh_vsatp_asid <= cs_data_q[59:44];
          sh_vsatp_ppn  <= cs_data_q[43:0];
        end
        BSW_CTX_HGATP: begin
          sh_hgatp_mode <= atp_mode(cs_data_q[63:60]);
          sh_hgatp_vmid <= cs_data_q[57:44];
          sh_hgatp_ppn  <= {cs_data_q[43:2], 2'b00};
        end
        BSW_CTX_MENVCFG: begin
          sh_menv_adue  <= cs_data_q[BSW_ENVCFG_ADUE_BIT];
          sh_menv_pbmte <= cs_data_q[BSW_ENVCFG_PBMTE_BIT];
        end
        BSW_CTX_HENVCFG: begin
          sh_henv_adue  <= cs_data_q[BSW_ENVCFG_ADUE_BIT];
          sh_henv_pbmte <= cs_data_q[BSW_ENVCFG_PBMTE_BIT];
        end
        default: begin
        end
      endcase
    end
  end

  // Contexts of V=0 and V=1 requests
  // The henvcfg enables read as zero while the menvcfg ones are clear.
  wire vs_adue = sh_henv_adue && sh_menv_adue;
  wire vs_pbmte = sh_henv_pbmte && sh_menv_pbmte;
  wire [BSW_L1_CX_W-1:0] l1_ctx_v0 = {
    1'b0,
    1'b0,
    sh_menv_pbmte,
    sh_menv_adue,
    {BSW_VMID_W{1'b0}},
    {BSW_PPN_W{1'b0}},
    BSW_MODE_BARE,
    sh_satp_asid,
    sh_satp_ppn,
    sh_satp_mode
  };
  wire [BSW_L1_CX_W-1:0] l1_ctx_v1 = {
    sh_menv_pbmte,
    sh_menv_adue,
    vs_pbmte,
    vs_adue,
    sh_hgatp_vmid,
    sh_hgatp_ppn,
    sh_hgatp_mode,
    sh_vsatp_asid,
    sh_vsatp_ppn,
    sh_vsatp_mode
  };

  // Fence queue, count and history
  wire fq_valid;
  wire [BSW_FMSG_W-1:0] fq_msg;
  wire fq_applied;
  wire fq_take;
  wire [BSW_L1_RSP_COUNT_W-1:0] fq_target;
  wire [BSW_L1_RSP_COUNT_W-1:0] rsp_pop_count;
  wire [BSW_SEQ_W-1:0] fc_count;
  wire [BSW_L1_SEQ_HIGH_W-1:0] fc_high_prev;
  wire [BSW_L1_SEQ_HIGH_W-1:0] fc_high_next;
  wire [BSW_FENCE_HIST*BSW_L1_HIST_W-1:0] fc_hist;

  bsw_l1_fence #(
      .HART_INDEX(HART_INDEX)
  ) u_fence (
      .clk          (clk),
      .rst_n        (rst_n),
      .fence_valid  (fence_valid),
      .fence_msg    (fence_msg),
      .fence_ack    (fence_ack),
      .fq_valid     (fq_valid),
      .fq_msg       (fq_msg),
      .fq_applied   (fq_applied),
      .fq_take      (fq_take),
      .fq_target    (fq_target),
      .rsp_pop_count(rsp_pop_count),
      .fc_count     (fc_count),
      .fc_high_prev (fc_high_prev),
      .fc_high_next (fc_high_next),
      .fc_hist      (fc_hist)
  );

  // Miss slots
  wire                   al_valid;
  wire [BSW_L1_RQ_W-1:0] al_req;
  wire [BSW_L1_CX_W-1:0] al_ctx;
  wire                   sl_replay_empty;
  wire                   fo_valid;
  wire [ BSW_SLOT_W-1:0] fo_slot;
  wire [ BSW_FILL_W-1:0] fo_msg;
  wire [BSW_L1_RQ_W-1:0] fo_req;
  /* verilator lint_off UNUSEDSIGNAL */
  // The compare port uses only the tag fields of the fill's context.
  wire [BSW_L1_CX_W-1:0] fo_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   fo_drop;
  wire                   fo_install;
  wire                   fo_take;
  wire                   done_valid;
  wire                   done_resend;
  reg  [ BSW_SLOT_W-1:0] l1_slot_s1;
  wire [BSW_L1_RQ_W-1:0] rd_req;
  wire [BSW_L1_CX_W-1:0] rd_ctx;

  bsw_l1_slots #(
      .L1_INDEX(L1_INDEX)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .al_valid       (al_valid),
      .al_req         (al_req),
      .al_ctx         (al_ctx),
      .fc_count       (fc_count),
      .fc_high_prev   (fc_high_prev),
      .fc_high_next   (fc_high_next),
      .fc_hist        (fc_hist),
      .fn_take        (fq_take),
      .fn_applied     (fq_applied),
      .fn_msg         (fq_msg),
      .cur_ctx_v0     (l1_ctx_v0),
      .cur_ctx_v1     (l1_ctx_v1),
      .space          (space),
      .sl_replay_empty(sl_replay_empty),
      .fill_valid     (fill_valid),
      .fill_msg       (fill_msg),
      .fo_valid       (fo_valid),
      .fo_slot        (fo_slot),
      .fo_msg         (fo_msg),
      .fo_req         (fo_req),
      .fo_ctx         (fo_ctx),
      .fo_drop        (fo_drop),
      .fo_install     (fo_install),
      .fo_take        (fo_take),
      .done_valid     (done_valid),
      .done_slot      (l1_slot_s1),
      .done_resend    (done_resend),
      .rd_slot        (l1_slot_s1),
      .rd_req         (rd_req),
      .rd_ctx         (rd_ctx),
      .miss_valid     (miss_valid),
      .miss_ready     (miss_ready),
      .miss_msg       (miss_msg),
      .starve         (starve),
      .aged           (aged)
  );

  // Response buffer
  wire                    rsp_push;
  wire [BSW_L1_RSP_W-1:0] rsp_push_data;
  wire [BSW_L1_RSP_W-1:0] rsp_pop_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker, because reserved entries keep the buffer from overflowing.
  wire                    rsp_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    rsp_empty;
  wire [   RSP_CNT_W-1:0] rsp_count;
  wire                    rsp_pop = rsp_valid && rsp_ready;

  bsw_fifo #(
      .WIDTH(BSW_L1_RSP_W),
      .DEPTH(BSW_L1_RSP_DEPTH)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rsp_push),
      .push_data(rsp_push_data),
      .full     (rsp_full),
      .pop      (rsp_pop),
      .pop_data (rsp_pop_data),
      .empty    (rsp_empty),
      .count    (rsp_count)
  );

  assign rsp_valid          = !rsp_empty;
  assign rsp_id             = rsp_pop_data[BSW_L1_RSP_ID_LSB+:BSW_REQ_ID_W];
  assign rsp_pa             = rsp_pop_data[BSW_L1_RSP_PA_LSB+:BSW_PA_W];
  assign rsp_pbmt           = rsp_pop_data[BSW_L1_RSP_PBMT_LSB+:BSW_PBMT_W];
  assign rsp_fault          = rsp_pop_data[BSW_L1_RSP_FAULT_BIT];
  assign rsp_cause          = rsp_pop_data[BSW_L1_RSP_CAUSE_LSB+:BSW_CAUSE_W];
  assign rsp_gpa            = rsp_pop_data[BSW_L1_RSP_GPA_LSB+:BSW_GPA_W];
  assign rsp_implicit       = rsp_pop_data[BSW_L1_RSP_IMPL_BIT];
  assign rsp_implicit_write = rsp_pop_data[BSW_L1_RSP_IMPL_WRITE_BIT];

  // Count pushed and taken responses for the fence acknowledgment
  reg [BSW_L1_RSP_COUNT_W-1:0] rsp_push_count_q;
  reg [BSW_L1_RSP_COUNT_W-1:0] rsp_pop_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_push_count_q <= {BSW_L1_RSP_COUNT_W{1'b0}};
      rsp_pop_count_q  <= {BSW_L1_RSP_COUNT_W{1'b0}};
    end else begin
      rsp_push_count_q <= rsp_push_count_q + {{(BSW_L1_RSP_COUNT_W - 1) {1'b0}}, rsp_push};
      rsp_pop_count_q  <= rsp_pop_count_q + {{(BSW_L1_RSP_COUNT_W - 1) {1'b0}}, rsp_pop};
    end
  end

  assign rsp_pop_count = rsp_pop_count_q + {{(BSW_L1_RSP_COUNT_W - 1) {1'b0}}, rsp_pop};
  assign fq_target     = rsp_push_count_q + {{(BSW_L1_RSP_COUNT_W - 1) {1'b0}}, rsp_push};

  // Arbitrate the compare port: fences, then fills, then requests
  // Each operation that can answer reserves a response buffer entry, so the second stage never
  // stalls.
  reg [1:0] l1_kind_s1;
  wire l1_answers_s1 = (l1_kind_s1 == BSW_L1_OP_LOOKUP) || (l1_kind_s1 == BSW_L1_OP_FILL);
  wire [RSP_CNT_W:0] rsp_reserved = {1'b0, rsp_count} + {{RSP_CNT_W{1'b0}}, l1_answers_s1};
  wire rsp_room = (rsp_reserved < BSW_L1_RSP_DEPTH);

  assign fq_take = fq_valid;
  assign fo_take = !fq_valid && fo_valid && rsp_room;
  assign req_ready = l1_up_q && !fq_valid && !fo_valid && rsp_room && sl_replay_empty && !cs_valid_q;

  wire l1_lookup_s0 = req_valid && req_ready;
  wire l1_issue_s0 = fq_take || fo_take || l1_lookup_s0;
  wire [1:0] l1_op_s0 = fq_take ? BSW_L1_OP_FENCE : fo_take ? BSW_L1_OP_FILL : BSW_L1_OP_LOOKUP;

  // Drive the compare key
  wire [BSW_L1_IGN_W-1:0] fo_ign = size_ign(fo_msg[BSW_FILL_SIZE_LSB+:BSW_SIZE_W]);
  wire [BSW_L1_IGN_W-1:0] fo_vs_ign = size_ign(fo_msg[BSW_FILL_VS_SIZE_LSB+:BSW_SIZE_W]) | fo_ign;
  wire [BSW_MODE_W-1:0] fo_s1_mode = fo_ctx[BSW_L1_CX_S1_MODE_LSB+:BSW_MODE_W];
  wire fo_g = fo_msg[BSW_FILL_S1_G_BIT] || (fo_s1_mode == BSW_MODE_BARE);
  wire [5:0] fo_s1_perm = {
    fo_msg[BSW_FILL_S1_D_BIT],
    fo_msg[BSW_FILL_S1_A_BIT],
    fo_msg[BSW_FILL_S1_U_BIT],
    fo_msg[BSW_FILL_S1_X_BIT],
    fo_msg[BSW_FILL_S1_W_BIT],
    fo_msg[BSW_FILL_S1_R_BIT]
  };
  wire [3:0] fo_s2_perm = fo_msg[BSW_FILL_S2_R_BIT+:4];
  wire [BSW_VPN_W-1:0] l1_vpn_s0 =
      fq_take ? fq_msg[BSW_FMSG_VPN_LSB+:BSW_VPN_W] :
      fo_take ? fo_req[BSW_L1_RQ_VA_LSB+BSW_PAGE_SHIFT+:BSW_VPN_W] :
      req_va[BSW_PAGE_SHIFT+:BSW_VPN_W];

  // Second-stage registers
  reg [BSW_L1_RQ_W-1:0] l1_req_s1;
  reg [13:0] l1_va_hi_s1;
  reg [BSW_FILL_W-1:0] l1_fill_s1;

  // Fold the home slice at acceptance, so that the miss carries it from a flop and a resend keeps it
  wire [BSW_L1_RQ_W-1:0] l1_req_s0 = {
    home_fold(req_va[BSW_PAGE_SHIFT+:BSW_VPN_W]),
    req_va[BSW_VA_W-1],
    req_hlvx,
    req_vmxr,
    req_vsum,
    req_mxr,
    req_sum,
    req_virt,
    req_priv,
    req_acc,
    req_va[BSW_L1_RQ_VA_W-1:0],
    req_id
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_kind_s1 <= BSW_L1_OP_NONE;
      l1_slot_s1 <= {BSW_SLOT_W{1'b0}};
    end else begin
      l1_kind_s1 <= (l1_lookup_s0 && !fq_take && !fo_take) ? BSW_L1_OP_LOOKUP :
          (fo_take && !fo_drop) ? BSW_L1_OP_FILL : BSW_L1_OP_NONE;
      l1_slot_s1 <= fo_slot;
    end
  end

  always @(posedge clk) begin
    l1_req_s1   <= l1_req_s0;
    l1_va_hi_s1 <= req_va[BSW_VA_W-1:BSW_L1_RQ_VA_W];
    l1_fill_s1  <= fo_msg;
  end

  // Entry array
  wire                    arr_hit_s1;
  wire [   BSW_PPN_W-1:0] arr_ppn_s1;
  wire [BSW_L1_IGN_W-1:0] arr_ign_s1;
  wire [  BSW_PBMT_W-1:0] arr_pbmt_s1;
  wire [             5:0] arr_s1_perm_s1;
  wire [             3:0] arr_s2_perm_s1;

  bsw_l1_array #(
      .ENTRIES(ENTRIES)
  ) u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmp_issue        (l1_issue_s0),
      .cmp_op           (l1_op_s0),
      .cmp_vpn          (l1_vpn_s0),
      .cmp_fill_ign     (fo_ign),
      .cmp_virt         (fo_req[BSW_L1_RQ_VIRT_BIT]),
      .cmp_vmid         (fo_ctx[BSW_L1_CX_VMID_LSB+:BSW_VMID_W]),
      .cmp_asid         (fo_ctx[BSW_L1_CX_ASID_LSB+:BSW_ASID_W]),
      .cmp_g            (fo_g),
      .cmp_s1_mode      (fo_s1_mode),
      .cmp_s2_mode      (fo_ctx[BSW_L1_CX_S2_MODE_LSB+:BSW_MODE_W]),
      .cmp_fence_applied(fq_applied),
      .cmp_fmsg         (fq_msg),
      .wr_en            (fo_take && fo_install),
      .wr_ign           (fo_ign),
      .wr_vs_ign        (fo_vs_ign),
      .wr_ppn           (fo_msg[BSW_FILL_PPN_LSB+:BSW_PPN_W]),
      .wr_pbmt          (fo_msg[BSW_FILL_PBMT_LSB+:BSW_PBMT_W]),
      .wr_s1_perm       (fo_s1_perm),
      .wr_s2_perm       (fo_s2_perm),
      .ctx_satp_mode    (sh_satp_mode),
      .ctx_satp_asid    (sh_satp_asid),
      .ctx_vsatp_mode   (sh_vsatp_mode),
      .ctx_vsatp_asid   (sh_vsatp_asid),
      .ctx_hgatp_mode   (sh_hgatp_mode),
      .ctx_hgatp_vmid   (sh_hgatp_vmid),
      .s1_virt          (l1_req_s1[BSW_L1_RQ_VIRT_BIT]),
      .s1_hit           (arr_hit_s1),
      .s1_ppn           (arr_ppn_s1),
      .s1_ign           (arr_ign_s1),
      .s1_pbmt          (arr_pbmt_s1),
      .s1_s1_perm       (arr_s1_perm_s1),
      .s1_s2_perm       (arr_s2_perm_s1)
  );

  // Pick the request and context of the second stage
  wire is_lookup_s1 = (l1_kind_s1 == BSW_L1_OP_LOOKUP);
  wire is_fill_s1 = (l1_kind_s1 == BSW_L1_OP_FILL);
  wire [BSW_L1_RQ_W-1:0] rq_s1 = is_fill_s1 ? rd_req : l1_req_s1;
  wire [BSW_VA_W-1:0] va_s1 = {l1_va_hi_s1, l1_req_s1[BSW_L1_RQ_VA_LSB+:BSW_L1_RQ_VA_W]};
  wire [26:0] vpn_s1 = rq_s1[BSW_L1_RQ_VA_LSB+BSW_PAGE_SHIFT+:27];
  wire [BSW_PAGE_SHIFT-1:0] offset_s1 = rq_s1[BSW_L1_RQ_VA_LSB+:BSW_PAGE_SHIFT];
  wire virt_s1 = rq_s1[BSW_L1_RQ_VIRT_BIT];
  wire [BSW_PRIV_W-1:0] priv_s1 = rq_s1[BSW_L1_RQ_PRIV_LSB+:BSW_PRIV_W];

  // Classify the lookup
  wire lk_bypass = (priv_s1 == BSW_PRIV_M) || (!virt_s1 && (sh_satp_mode == BSW_MODE_BARE)) ||
      (virt_s1 && (sh_vsatp_mode == BSW_MODE_BARE) && (sh_hgatp_mode == BSW_MODE_BARE));
  wire [BSW_MODE_W-1:0] lk_s1_mode = virt_s1 ? sh_vsatp_mode : sh_satp_mode;
  wire lk_s1_on = (lk_s1_mode != BSW_MODE_BARE);
  wire lk_s2_on = virt_s1 && (sh_hgatp_mode != BSW_MODE_BARE);
  wire lk_bad_va = (lk_s1_mode == BSW_MODE_SV39) ?
      !((&va_s1[63:38]) || !(|va_s1[63:38])) : !((&va_s1[63:47]) || !(|va_s1[63:47]));
  wire lk_bad_gpa = (sh_hgatp_mode == BSW_MODE_SV39) ? (|va_s1[63:41]) : (|va_s1[63:50]);
  wire lk_va_fault = !lk_bypass && lk_s1_on && lk_bad_va;
  wire lk_gpa_fault = !lk_bypass && !lk_s1_on && lk_bad_gpa;
  wire lk_pa_fault = lk_bypass && (|va_s1[63:56]);

  // Fill answer context
  wire [BSW_MODE_W-1:0] fl_s1_mode = rd_ctx[BSW_L1_CX_S1_MODE_LSB+:BSW_MODE_W];
  wire [BSW_MODE_W-1:0] fl_s2_mode = rd_ctx[BSW_L1_CX_S2_MODE_LSB+:BSW_MODE_W];
  wire [1:0] fl_kind = l1_fill_s1[BSW_FILL_KIND_LSB+:2];
  wire [BSW_L1_IGN_W-1:0] fl_ign = size_ign(l1_fill_s1[BSW_FILL_SIZE_LSB+:BSW_SIZE_W]);
  wire [5:0] fl_s1_perm = {
    l1_fill_s1[BSW_FILL_S1_D_BIT],
    l1_fill_s1[BSW_FILL_S1_A_BIT],
    l1_fill_s1[BSW_FILL_S1_U_BIT],
    l1_fill_s1[BSW_FILL_S1_X_BIT],
    l1_fill_s1[BSW_FILL_S1_W_BIT],
    l1_fill_s1[BSW_FILL_S1_R_BIT]
  };

  // Check permissions of the hit entry or the fill
  wire [5:0] ck_s1_perm = is_fill_s1 ? fl_s1_perm : arr_s1_perm_s1;
  wire [3:0] ck_s2_perm = is_fill_s1 ? l1_fill_s1[BSW_FILL_S2_R_BIT+:4] : arr_s2_perm_s1;
  wire ck_s1_deny;
  wire ck_s2_deny;
  wire ck_s1_update;
  wire ck_s2_update;
  wire ck_qualify;
  wire [BSW_CAUSE_W-1:0] ck_cause_page;
  wire [BSW_CAUSE_W-1:0] ck_cause_guest;
  wire [BSW_CAUSE_W-1:0] ck_cause_access;

  bsw_chk u_chk (
      .chk_acc(rq_s1[BSW_L1_RQ_ACC_LSB+:BSW_ACC_W]),
      .chk_priv(priv_s1),
      .chk_virt(virt_s1),
      .chk_sum(rq_s1[BSW_L1_RQ_SUM_BIT]),
      .chk_mxr(rq_s1[BSW_L1_RQ_MXR_BIT]),
      .chk_vsum(rq_s1[BSW_L1_RQ_VSUM_BIT]),
      .chk_vmxr(rq_s1[BSW_L1_RQ_VMXR_BIT]),
      .chk_hlvx(rq_s1[BSW_L1_RQ_HLVX_BIT]),
      .chk_s1_on(is_fill_s1 ? (fl_s1_mode != BSW_MODE_BARE) : lk_s1_on),
      .chk_s2_on(is_fill_s1 ? (virt_s1 && (fl_s2_mode != BSW_MODE_BARE)) : lk_s2_on),
      .chk_s1_adue(is_fill_s1 ? rd_ctx[BSW_L1_CX_S1_ADUE_BIT] : (virt_s1 ? vs_adue : sh_menv_adue)),
      .chk_s2_adue(is_fill_s1 ? rd_ctx[BSW_L1_CX_S2_ADUE_BIT] : sh_menv_adue),
      .chk_s1_r(ck_s1_perm[0]),
      .chk_s1_w(ck_s1_perm[1]),
      .chk_s1_x(ck_s1_perm[2]),
      .chk_s1_u(ck_s1_perm[3]),
      .chk_s1_a(ck_s1_perm[4]),
      .chk_s1_d(ck_s1_perm[5]),
      .chk_s2_r(ck_s2_perm[0]),
      .chk_s2_w(ck_s2_perm[1]),
      .chk_s2_x(ck_s2_perm[2]),
      .chk_s2_u(1'b1),
      .chk_s2_a(1'b1),
      .chk_s2_d(ck_s2_perm[3]),
      .chk_s1_deny(ck_s1_deny),
      .chk_s2_deny(ck_s2_deny),
      .chk_s1_update(ck_s1_update),
      .chk_s2_update(ck_s2_update),
      .chk_qualify(ck_qualify),
      .chk_cause_page(ck_cause_page),
      .chk_cause_guest(ck_cause_guest),
      .chk_cause_access(ck_cause_access)
  );

  // Join the page numbers
  wire [BSW_PPN_W-1:0] hit_ppn_s1 = page_join(arr_ppn_s1, vpn_s1, arr_ign_s1);
  wire [BSW_PPN_W-1:0] fill_ppn_s1 = page_join(
      l1_fill_s1[BSW_FILL_PPN_LSB+:BSW_PPN_W], vpn_s1, fl_ign
  );

  // Add the page offset to the guest address of a final translation
  // The slice sees only the VPN, so it reports the page of the access. The address of an implicit
  // PTE access is complete and is passed on unchanged.
  wire [BSW_GPA_W-1:0] fill_gpa_s1 = l1_fill_s1[BSW_FILL_IMPL_BIT] ?
      l1_fill_s1[BSW_FILL_GPA_LSB+:BSW_GPA_W] :
      {l1_fill_s1[BSW_FILL_GPA_LSB+BSW_PAGE_SHIFT+:BSW_GPA_W-BSW_PAGE_SHIFT], offset_s1};

  // Decide the outcome of the second stage
  reg out_push;
  reg out_miss;
  reg out_resend;
  reg [BSW_PA_W-1:0] out_pa;
  reg [BSW_PBMT_W-1:0] out_pbmt;
  reg out_fault;
  reg [BSW_CAUSE_W-1:0] out_cause;
  reg [BSW_GPA_W-1:0] out_gpa;
  reg out_impl;
  reg out_impl_write;

  always @(*) begin
    out_push       = 1'b0;
    out_miss       = 1'b0;
    out_resend     = 1'b0;
    out_pa         = {BSW_PA_W{1'b0}};
    out_pbmt       = BSW_PBMT_PMA;
    out_fault      = 1'b0;
    out_cause      = {BSW_CAUSE_W{1'b0}};
    out_gpa        = {BSW_GPA_W{1'b0}};
    out_impl       = 1'b0;
    out_impl_write = 1'b0;
    if (is_lookup_s1) begin
      if (lk_bypass) begin
        out_push  = 1'b1;
        out_pa    = va_s1[BSW_PA_W-1:0];
        out_fault = lk_pa_fault;
        out_cause = lk_pa_fault ? ck_cause_access : {BSW_CAUSE_W{1'b0}};
      end else if (lk_va_fault) begin
        out_push  = 1'b1;
        out_fault = 1'b1;
        out_cause = ck_cause_page;
      end else if (lk_gpa_fault) begin
        out_push  = 1'b1;
        out_fault = 1'b1;
        out_cause = ck_cause_guest;
        out_gpa   = va_s1[BSW_GPA_W-1:0];
      end else if (arr_hit_s1 && ck_s1_deny) begin
        out_push  = 1'b1;
        out_fault = 1'b1;
        out_cause = ck_cause_page;
      end else if (arr_hit_s1 && ck_qualify) begin
        out_push = 1'b1;
        out_pa   = {hit_ppn_s1, offset_s1};
        out_pbmt = arr_pbmt_s1;
      end else begin
        out_miss = 1'b1;
      end
    end else if (is_fill_s1) begin
      if (fl_kind != BSW_FILL_ENTRY) begin
        out_push       = 1'b1;
        out_fault      = 1'b1;
        out_cause      = l1_fill_s1[BSW_FILL_CAUSE_LSB+:BSW_CAUSE_W];
        out_gpa        = fill_gpa_s1;
        out_impl       = l1_fill_s1[BSW_FILL_IMPL_BIT];
        out_impl_write = l1_fill_s1[BSW_FILL_IMPL_WRITE_BIT];
      end else if (ck_s1_deny) begin
        out_push  = 1'b1;
        out_fault = 1'b1;
        out_cause = ck_cause_page;
      end else if (ck_s2_deny) begin
        out_push  = 1'b1;
        out_fault = 1'b1;
        out_cause = ck_cause_guest;
        out_gpa   = fill_gpa_s1;
      end else if (ck_s1_update || ck_s2_update) begin
        out_resend = 1'b1;
      end else begin
        out_push = 1'b1;
        out_pa   = {fill_ppn_s1, offset_s1};
        out_pbmt = l1_fill_s1[BSW_FILL_PBMT_LSB+:BSW_PBMT_W];
      end
    end
  end

  assign rsp_push = out_push;
  assign rsp_push_data = {
    out_impl_write,
    out_impl,
    out_gpa,
    out_cause,
    out_fault,
    out_pbmt,
    out_pa,
    rq_s1[BSW_L1_RQ_ID_LSB+:BSW_REQ_ID_W]
  };

  // Hand misses and finished fills to the slots
  assign al_valid = out_miss;
  assign al_req = l1_req_s1;
  assign al_ctx = virt_s1 ? l1_ctx_v1 : l1_ctx_v0;
  assign done_valid = is_fill_s1;
  assign done_resend = out_resend;

endmodule

`default_nettype wire
