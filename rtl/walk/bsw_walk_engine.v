// Page walk engine
`default_nettype none

module bsw_walk_engine (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      eng_start,
    input  wire [    BSW_WREQ_W-1:0] eng_start_msg,
    input  wire [     BSW_SEQ_W-1:0] eng_start_seq,
    output wire                      eng_idle,
    output wire [ BSW_PWC_KEY_W-1:0] eng_key,
    input  wire                      eng_lookup_valid,
    input  wire                      eng_lookup_hit,
    input  wire [   BSW_LEVEL_W-1:0] eng_lookup_level,
    input  wire [     BSW_PPN_W-1:0] eng_lookup_ppn,
    input  wire                      eng_lookup_global,
    input  wire                      sf_start_valid,
    input  wire                      sf_start_q,
    input  wire                      sf_finish_q,
    input  wire [    BSW_FMSG_W-1:0] sf_msg_q,
    output wire                      eng_read_valid,
    input  wire                      eng_read_ready,
    output wire [      BSW_PA_W-1:0] eng_read_addr,
    output wire                      eng_read_atomic,
    output wire                      eng_read_set_d,
    output wire [BSW_AXI_DATA_W-1:0] eng_read_pte,
    output wire                      eng_read_abandon,
    input  wire                      eng_read_rsp_valid,
    input  wire                      eng_read_rsp_fault,
    input  wire [BSW_AXI_DATA_W-1:0] eng_read_rsp_data,
    output wire                      eng_ac_lost,
    output wire                      eng_glookup_req,
    output wire [ BSW_PWC_KEY_W-1:0] eng_glookup_key,
    input  wire                      eng_glookup_grant,
    input  wire                      eng_glookup_valid,
    input  wire                      eng_gleaf_hit,
    input  wire [    BSW_SIZE_W-1:0] eng_gleaf_size,
    input  wire [     BSW_PPN_W-1:0] eng_gleaf_ppn,
    input  wire                      eng_gnode_hit,
    input  wire [   BSW_LEVEL_W-1:0] eng_gnode_level,
    input  wire [     BSW_PPN_W-1:0] eng_gnode_ppn,
    output wire                      eng_install_valid,
    output wire [BSW_PWC_KIND_W-1:0] eng_install_kind,
    output wire [ BSW_PWC_KEY_W-1:0] eng_install_key,
    output wire [   BSW_LEVEL_W-1:0] eng_install_level,
    output wire [    BSW_SIZE_W-1:0] eng_install_size,
    output wire [     BSW_PPN_W-1:0] eng_install_ppn,
    output wire                      eng_install_global,
    output wire                      eng_rsp_valid,
    input  wire                      eng_rsp_ready,
    output wire [    BSW_WRSP_W-1:0] eng_rsp_msg
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  localparam G_RECORDS = 6;

  // Largest page a read at this level can return
  function automatic [BSW_SIZE_W-1:0] level_size;
    input [BSW_LEVEL_W-1:0] level;
    begin
      case (level)
        2'd0: level_size = BSW_SIZE_64K;
        2'd1: level_size = BSW_SIZE_2M;
        2'd2: level_size = BSW_SIZE_1G;
        default: level_size = BSW_SIZE_512G;
      endcase
    end
  endfunction

  // Request fields
  wire [BSW_WREQ_MSHR_W-1:0] eng_mshr;
  wire [BSW_VPN_W-1:0] eng_vpn;
  wire [BSW_ACC_W-1:0] eng_acc;
  wire [BSW_PRIV_W-1:0] eng_priv;
  wire eng_virt;
  wire eng_sum;
  wire eng_mxr;
  wire eng_vsum;
  wire eng_vmxr;
  wire eng_hlvx;
  wire [BSW_MODE_W-1:0] eng_s1_mode;
  wire [BSW_PPN_W-1:0] eng_s1_root;
  wire [BSW_ASID_W-1:0] eng_asid;
  wire [BSW_MODE_W-1:0] eng_s2_mode;
  wire [BSW_PPN_W-1:0] eng_s2_root;
  wire [BSW_VMID_W-1:0] eng_vmid;
  wire eng_s1_pbmte;
  wire eng_s2_pbmte;
  wire eng_s1_adue;
  wire eng_s2_adue;
  wire [BSW_PWC_KEY_W-1:0] eng_gkey;

  // Walk state
  wire eng_busy;
  wire eng_in_lookup;
  wire eng_reading;
  wire eng_checking;
  wire eng_done;
  wire eng_pte_read;
  wire eng_used_pwc;
  wire eng_global;
  wire eng_phase_g;
  wire eng_g_final;
  wire eng_g_write;
  wire [BSW_LEVEL_W-1:0] eng_vs_level;
  wire [BSW_LEVEL_W-1:0] eng_g_level;
  wire [BSW_VPN_W-1:0] eng_target_vpn;
  wire [BSW_PA_W-1:0] eng_pte_addr;
  wire [BSW_AXI_DATA_W-1:0] eng_pte;
  wire eng_pte_error;
  reg [BSW_SEQ_W-1:0] eng_stamp;
  reg eng_taint;

  // VS-stage or single-stage leaf
  wire eng_vs_done;
  wire [BSW_SIZE_W-1:0] eng_vs_size;
  wire eng_vs_r;
  wire eng_vs_w;
  wire eng_vs_x;
  wire eng_vs_u;
  wire eng_vs_a;
  wire eng_vs_d;

  // G-stage leaves used
  wire [G_RECORDS-1:0] eng_g_rec_valid;
  wire [G_RECORDS*BSW_VPN_W-1:0] eng_g_rec_page;
  wire [G_RECORDS*BSW_SIZE_W-1:0] eng_g_rec_size;

  // Result
  wire [1:0] eng_kind;
  wire [BSW_SIZE_W-1:0] eng_size;
  wire [BSW_PPN_W-1:0] eng_ppn;
  wire [BSW_PBMT_W-1:0] eng_pbmt;
  wire eng_g_r;
  wire eng_g_w;
  wire eng_g_x;
  wire eng_g_d;
  wire [BSW_CAUSE_W-1:0] eng_cause;
  wire [BSW_GPA_W-1:0] eng_gpa;
  wire eng_implicit;
  wire eng_impl_write;

  // Stage modes
  wire eng_s1_on = (eng_s1_mode != BSW_MODE_BARE);
  wire eng_s2_on = eng_virt && (eng_s2_mode != BSW_MODE_BARE);
  wire [BSW_LEVEL_W-1:0] eng_g_top = (eng_s2_mode == BSW_MODE_SV48) ? 2'd3 : 2'd2;

  // Causes by original access type
  wire [BSW_CAUSE_W-1:0] eng_cause_page;
  wire [BSW_CAUSE_W-1:0] eng_cause_guest;
  wire [BSW_CAUSE_W-1:0] eng_cause_access;

  bsw_walk_req u_req (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_load        (eng_start && !eng_busy),
      .req_msg         (eng_start_msg),
      .req_target_vpn  (eng_target_vpn),
      .req_mshr        (eng_mshr),
      .req_vpn         (eng_vpn),
      .req_acc         (eng_acc),
      .req_priv        (eng_priv),
      .req_virt        (eng_virt),
      .req_sum         (eng_sum),
      .req_mxr         (eng_mxr),
      .req_vsum        (eng_vsum),
      .req_vmxr        (eng_vmxr),
      .req_hlvx        (eng_hlvx),
      .req_s1_mode     (eng_s1_mode),
      .req_s1_root     (eng_s1_root),
      .req_asid        (eng_asid),
      .req_s2_mode     (eng_s2_mode),
      .req_s2_root     (eng_s2_root),
      .req_vmid        (eng_vmid),
      .req_s1_pbmte    (eng_s1_pbmte),
      .req_s2_pbmte    (eng_s2_pbmte),
      .req_s1_adue     (eng_s1_adue),
      .req_s2_adue     (eng_s2_adue),
      .req_key         (eng_key),
      .req_gkey        (eng_gkey),
      .req_cause_page  (eng_cause_page),
      .req_cause_guest (eng_cause_guest),
      .req_cause_access(eng_cause_access)
  );

  // Check the PTE read last
  wire [BSW_LEVEL_W-1:0] pte_level = eng_phase_g ? eng_g_level : eng_vs_level;
  wire pte_fault;
  wire pte_update;
  wire pte_set_d;
  wire pte_leaf;
  wire [BSW_SIZE_W-1:0] pte_size;
  wire [BSW_PPN_W-1:0] pte_ppn;

  bsw_walk_pte u_pte (
      .pte_data          (eng_pte),
      .pte_level         (pte_level),
      .pte_gstage        (eng_phase_g),
      .pte_implicit      (eng_phase_g && !eng_g_final),
      .pte_implicit_write(eng_g_write),
      .pte_pbmte         (eng_phase_g ? eng_s2_pbmte : eng_s1_pbmte),
      .pte_s1_adue       (eng_s1_adue),
      .pte_s2_adue       (eng_s2_adue),
      .pte_acc           (eng_acc),
      .pte_priv          (eng_priv),
      .pte_virt          (eng_virt),
      .pte_sum           (eng_sum),
      .pte_mxr           (eng_mxr),
      .pte_vsum          (eng_vsum),
      .pte_vmxr          (eng_vmxr),
      .pte_hlvx          (eng_hlvx),
      .pte_fault         (pte_fault),
      .pte_update        (pte_update),
      .pte_set_d         (pte_set_d),
      .pte_leaf          (pte_leaf),
      .pte_size          (pte_size),
      .pte_ppn           (pte_ppn)
  );

  // Fence coverage
  // A walk that stopped at a G-stage PTE keeps that PTE's region, since the PTE acts as its leaf
  wire eng_g_stopped = eng_done && (eng_kind == BSW_FILL_FAULT);
  wire [BSW_SIZE_W-1:0] cover_vs_size = eng_vs_done ? eng_vs_size : level_size(eng_vs_level);
  wire cover_g_pend_valid = eng_phase_g && (eng_reading || eng_g_stopped);
  wire [BSW_SIZE_W-1:0] cover_g_pend_size = level_size(eng_g_level);
  wire cover_hit;

  bsw_walk_cover #(
      .G_RECORDS(G_RECORDS)
  ) u_cover (
      .cover_msg         (sf_msg_q),
      .cover_active      (eng_busy),
      .cover_virt        (eng_virt),
      .cover_vmid        (eng_vmid),
      .cover_asid        (eng_asid),
      .cover_global      (eng_global),
      .cover_s1_on       (eng_s1_on),
      .cover_s2_on       (eng_s2_on),
      .cover_used_pwc    (eng_used_pwc || eng_in_lookup),
      .cover_vpn         (eng_vpn),
      .cover_vs_valid    (!eng_in_lookup),
      .cover_vs_size     (cover_vs_size),
      .cover_g_pend_valid(cover_g_pend_valid),
      .cover_g_pend_page (eng_target_vpn),
      .cover_g_pend_size (cover_g_pend_size),
      .cover_g_rec_valid (eng_g_rec_valid),
      .cover_g_rec_page  (eng_g_rec_page),
      .cover_g_rec_size  (eng_g_rec_size),
      .cover_hit         (cover_hit)
  );

  // Keep the last judgement for a finished walk. The copy of the fence is the same from the cycle
  // after its start through the cycle after its finish, and a walk only loses coverage as it ends,
  // so the registered judgement is never narrower.
  reg eng_cover_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_cover_q <= 1'b0;
    end else begin
      eng_cover_q <= cover_hit;
    end
  end

  // Judge every walk in the engine at a finish, a finished one included
  // The result leaves the engine only into the output register of bsw_walk, so a finish judged in
  // the cycle it is loaded is in the loaded message.
  wire judge_hit = eng_done ? eng_cover_q : cover_hit;
  wire eng_judged = sf_finish_q;
  wire eng_abandon = eng_judged && judge_hit;

  // Start an A/D update from the leaf check, or from the write check of a held VS-stage leaf
  wire check_leaf = eng_checking && !eng_pte_error && !pte_fault && pte_leaf;
  wire ad_start_leaf = check_leaf && pte_update && !(!eng_phase_g && eng_s2_on);
  wire ad_start_write = check_leaf && !pte_update && eng_phase_g && eng_g_write;
  wire ad_read_valid;
  wire ad_read_set_d;
  wire ad_check;
  wire ad_error;
  wire ad_match;
  wire ad_lost;
  wire [BSW_AXI_DATA_W-1:0] ad_new_pte;

  bsw_walk_ad u_ad (
      .clk           (clk),
      .rst_n         (rst_n),
      .ad_start      (ad_start_leaf || ad_start_write),
      .ad_start_set_d(ad_start_leaf ? pte_set_d : (eng_acc == BSW_ACC_WRITE)),
      .ad_cancel     (eng_abandon),
      .ad_pte        (eng_pte),
      .ad_read_valid (ad_read_valid),
      .ad_read_ready (eng_read_ready),
      .ad_read_set_d (ad_read_set_d),
      .ad_rsp_valid  (eng_read_rsp_valid),
      .ad_rsp_fault  (eng_read_rsp_fault),
      .ad_rsp_data   (eng_read_rsp_data),
      .ad_check      (ad_check),
      .ad_error      (ad_error),
      .ad_match      (ad_match),
      .ad_lost       (ad_lost),
      .ad_new_pte    (ad_new_pte)
  );

  // Taint a covered walk in the cycle after a start
  // The judgement takes effect in that cycle, so NOCACHE and the walk-cache installs see it from
  // the edge after the start.
  wire start_hit = sf_start_q && cover_hit;
  wire eng_tainted = eng_taint || start_hit;

  // Judge the walk on fence events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_stamp <= {BSW_SEQ_W{1'b0}};
      eng_taint <= 1'b0;
    end else begin
      if (eng_start && !eng_busy) begin
        eng_stamp <= eng_start_seq;
        eng_taint <= 1'b0;
      end
      if (eng_busy && start_hit) begin
        eng_taint <= 1'b1;
      end
      // Stamp with every finished fence, so a RETRY names the fence that caused it
      if (eng_busy && eng_judged) begin
        eng_stamp <= sf_msg_q[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      end
    end
  end

  // Step the walk
  bsw_walk_step #(
      .G_RECORDS(G_RECORDS)
  ) u_step (
      .clk               (clk),
      .rst_n             (rst_n),
      .eng_start         (eng_start),
      .eng_start_miss    (eng_start_msg[BSW_WREQ_MISS_LSB+:BSW_MISS_W]),
      .eng_vpn           (eng_vpn),
      .eng_s1_mode       (eng_s1_mode),
      .eng_s1_root       (eng_s1_root),
      .eng_s2_root       (eng_s2_root),
      .eng_s1_on         (eng_s1_on),
      .eng_s2_on         (eng_s2_on),
      .eng_g_top         (eng_g_top),
      .eng_cause_page    (eng_cause_page),
      .eng_cause_guest   (eng_cause_guest),
      .eng_cause_access  (eng_cause_access),
      .eng_key           (eng_key),
      .eng_gkey          (eng_gkey),
      .eng_lookup_valid  (eng_lookup_valid),
      .eng_lookup_hit    (eng_lookup_hit),
      .eng_lookup_level  (eng_lookup_level),
      .eng_lookup_ppn    (eng_lookup_ppn),
      .eng_lookup_global (eng_lookup_global),
      .eng_glookup_req   (eng_glookup_req),
      .eng_glookup_grant (eng_glookup_grant),
      .eng_glookup_valid (eng_glookup_valid),
      .eng_gleaf_hit     (eng_gleaf_hit),
      .eng_gleaf_size    (eng_gleaf_size),
      .eng_gleaf_ppn     (eng_gleaf_ppn),
      .eng_gnode_hit     (eng_gnode_hit),
      .eng_gnode_level   (eng_gnode_level),
      .eng_gnode_ppn     (eng_gnode_ppn),
      .eng_install_valid (eng_install_valid),
      .eng_install_kind  (eng_install_kind),
      .eng_install_key   (eng_install_key),
      .eng_install_level (eng_install_level),
      .eng_install_size  (eng_install_size),
      .eng_install_ppn   (eng_install_ppn),
      .eng_install_global(eng_install_global),
      .eng_pte_read      (eng_pte_read),
      .eng_read_ready    (eng_read_ready),
      .eng_read_rsp_valid(eng_read_rsp_valid),
      .eng_read_rsp_fault(eng_read_rsp_fault),
      .eng_read_rsp_data (eng_read_rsp_data),
      .pte_fault         (pte_fault),
      .pte_update        (pte_update),
      .pte_leaf          (pte_leaf),
      .pte_size          (pte_size),
      .pte_ppn           (pte_ppn),
      .ad_check          (ad_check),
      .ad_error          (ad_error),
      .ad_match          (ad_match),
      .ad_new_pte        (ad_new_pte),
      .sf_start_valid    (sf_start_valid),
      .eng_taint         (eng_tainted),
      .eng_abandon       (eng_abandon),
      .eng_rsp_ready     (eng_rsp_ready),
      .eng_busy          (eng_busy),
      .eng_in_lookup     (eng_in_lookup),
      .eng_reading       (eng_reading),
      .eng_checking      (eng_checking),
      .eng_done          (eng_done),
      .eng_used_pwc      (eng_used_pwc),
      .eng_global        (eng_global),
      .eng_phase_g       (eng_phase_g),
      .eng_g_final       (eng_g_final),
      .eng_g_write       (eng_g_write),
      .eng_vs_level      (eng_vs_level),
      .eng_g_level       (eng_g_level),
      .eng_target_vpn    (eng_target_vpn),
      .eng_pte_addr      (eng_pte_addr),
      .eng_pte           (eng_pte),
      .eng_pte_error     (eng_pte_error),
      .eng_vs_done       (eng_vs_done),
      .eng_vs_size       (eng_vs_size),
      .eng_vs_r          (eng_vs_r),
      .eng_vs_w          (eng_vs_w),
      .eng_vs_x          (eng_vs_x),
      .eng_vs_u          (eng_vs_u),
      .eng_vs_a          (eng_vs_a),
      .eng_vs_d          (eng_vs_d),
      .eng_g_rec_valid   (eng_g_rec_valid),
      .eng_g_rec_page    (eng_g_rec_page),
      .eng_g_rec_size    (eng_g_rec_size),
      .eng_kind          (eng_kind),
      .eng_size          (eng_size),
      .eng_ppn           (eng_ppn),
      .eng_pbmt          (eng_pbmt),
      .eng_g_r           (eng_g_r),
      .eng_g_w           (eng_g_w),
      .eng_g_x           (eng_g_x),
      .eng_g_d           (eng_g_d),
      .eng_cause         (eng_cause),
      .eng_gpa           (eng_gpa),
      .eng_implicit      (eng_implicit),
      .eng_impl_write    (eng_impl_write)
  );

  assign eng_idle = !eng_busy;
  assign eng_glookup_key = eng_gkey;

  assign eng_read_valid = eng_pte_read || ad_read_valid;
  assign eng_read_addr = eng_pte_addr;
  assign eng_read_atomic = ad_read_valid;
  assign eng_read_set_d = ad_read_set_d;
  assign eng_read_pte = eng_pte;
  assign eng_ac_lost = ad_lost;
  assign eng_read_abandon = eng_busy && eng_abandon;

  // Result, judged again in a fence finish cycle
  reg [BSW_FILL_W-1:0] rsp_fill;
  always @(*) begin
    rsp_fill = {BSW_FILL_W{1'b0}};
    rsp_fill[BSW_FILL_KIND_LSB+:2] = eng_abandon ? BSW_FILL_RETRY : eng_kind;
    rsp_fill[BSW_FILL_SIZE_LSB+:BSW_SIZE_W] = eng_size;
    rsp_fill[BSW_FILL_VS_SIZE_LSB+:BSW_SIZE_W] = eng_vs_size;
    rsp_fill[BSW_FILL_PPN_LSB+:BSW_PPN_W] = eng_ppn;
    rsp_fill[BSW_FILL_PBMT_LSB+:BSW_PBMT_W] = eng_pbmt;
    rsp_fill[BSW_FILL_S1_R_BIT] = eng_vs_r;
    rsp_fill[BSW_FILL_S1_W_BIT] = eng_vs_w;
    rsp_fill[BSW_FILL_S1_X_BIT] = eng_vs_x;
    rsp_fill[BSW_FILL_S1_U_BIT] = eng_vs_u;
    rsp_fill[BSW_FILL_S1_G_BIT] = eng_global && eng_s1_on;
    rsp_fill[BSW_FILL_S1_A_BIT] = eng_vs_a;
    rsp_fill[BSW_FILL_S1_D_BIT] = eng_vs_d;
    rsp_fill[BSW_FILL_S2_R_BIT] = eng_g_r;
    rsp_fill[BSW_FILL_S2_W_BIT] = eng_g_w;
    rsp_fill[BSW_FILL_S2_X_BIT] = eng_g_x;
    rsp_fill[BSW_FILL_S2_D_BIT] = eng_g_d;
    rsp_fill[BSW_FILL_CAUSE_LSB+:BSW_CAUSE_W] = eng_cause;
    rsp_fill[BSW_FILL_GPA_LSB+:BSW_GPA_W] = eng_gpa;
    rsp_fill[BSW_FILL_IMPL_BIT] = eng_implicit;
    rsp_fill[BSW_FILL_IMPL_WRITE_BIT] = eng_impl_write;
    rsp_fill[BSW_FILL_NOCACHE_BIT] = eng_tainted;
    rsp_fill[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] = eng_judged ?
        sf_msg_q[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] : eng_stamp;
  end

  assign eng_rsp_valid = eng_done;
  assign eng_rsp_msg   = {rsp_fill, eng_mshr};

endmodule

`default_nettype wire
