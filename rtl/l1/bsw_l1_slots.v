// L1 miss slots, fill buffers and replay entries
`default_nettype none

module bsw_l1_slots #(
    parameter L1_INDEX = 0
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    al_valid,
    input  wire [                 BSW_L1_RQ_W-1:0] al_req,
    input  wire [                 BSW_L1_CX_W-1:0] al_ctx,
    input  wire [                   BSW_SEQ_W-1:0] fc_count,
    input  wire [           BSW_L1_SEQ_HIGH_W-1:0] fc_high_prev,
    input  wire [           BSW_L1_SEQ_HIGH_W-1:0] fc_high_next,
    input  wire [BSW_FENCE_HIST*BSW_L1_HIST_W-1:0] fc_hist,
    input  wire                                    fn_take,
    input  wire                                    fn_applied,
    input  wire [                  BSW_FMSG_W-1:0] fn_msg,
    input  wire [                 BSW_L1_CX_W-1:0] cur_ctx_v0,
    input  wire [                 BSW_L1_CX_W-1:0] cur_ctx_v1,
    input  wire [                 BSW_SPACE_W-1:0] space,
    output wire                                    sl_replay_empty,
    input  wire                                    fill_valid,
    input  wire [                  BSW_FILL_W-1:0] fill_msg,
    output wire                                    fo_valid,
    output reg  [                  BSW_SLOT_W-1:0] fo_slot,
    output wire [                  BSW_FILL_W-1:0] fo_msg,
    output wire [                 BSW_L1_RQ_W-1:0] fo_req,
    output wire [                 BSW_L1_CX_W-1:0] fo_ctx,
    output wire                                    fo_drop,
    output wire                                    fo_install,
    input  wire                                    fo_take,
    input  wire                                    done_valid,
    input  wire [                  BSW_SLOT_W-1:0] done_slot,
    input  wire                                    done_resend,
    input  wire [                  BSW_SLOT_W-1:0] rd_slot,
    output wire [                 BSW_L1_RQ_W-1:0] rd_req,
    output wire [                 BSW_L1_CX_W-1:0] rd_ctx,
    output wire                                    miss_valid,
    input  wire                                    miss_ready,
    output wire [                  BSW_MISS_W-1:0] miss_msg,
    output wire                                    starve,
    output wire                                    aged
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  localparam NSLOT = BSW_L1_SLOTS;
  localparam [BSW_L1_AGE_W-1:0] AGE_MAX = BSW_FENCE_HIST + 1;

  integer i;
  integer j;
  integer k;
  integer m;
  integer n;
  integer p;
  integer q;
  integer r;
  integer t;
  integer u;
  integer v;
  genvar g;

  // Build a miss message
  function [BSW_MISS_W-1:0] miss_pack;
    input [BSW_SLOT_W-1:0] slot;
    input [BSW_L1_RQ_W-1:0] req;
    input [BSW_L1_CX_W-1:0] ctx;
    input [BSW_SEQ_W-1:0] seq;
    input [BSW_SPACE_W-1:0] spc;
    begin
      miss_pack = {BSW_MISS_W{1'b0}};
      miss_pack[BSW_MISS_ID_LSB+:BSW_MISS_ID_W] = {L1_INDEX[BSW_L1_IDX_W-1:0], slot};
      miss_pack[BSW_MISS_VPN_LSB+:BSW_VPN_W] = req[BSW_L1_RQ_VA_LSB+BSW_PAGE_SHIFT+:BSW_VPN_W];
      miss_pack[BSW_MISS_ACC_LSB+:BSW_ACC_W] = req[BSW_L1_RQ_ACC_LSB+:BSW_ACC_W];
      miss_pack[BSW_MISS_PRIV_LSB+:BSW_PRIV_W] = req[BSW_L1_RQ_PRIV_LSB+:BSW_PRIV_W];
      miss_pack[BSW_MISS_VIRT_BIT] = req[BSW_L1_RQ_VIRT_BIT];
      miss_pack[BSW_MISS_SUM_BIT] = req[BSW_L1_RQ_SUM_BIT];
      miss_pack[BSW_MISS_MXR_BIT] = req[BSW_L1_RQ_MXR_BIT];
      miss_pack[BSW_MISS_VSUM_BIT] = req[BSW_L1_RQ_VSUM_BIT];
      miss_pack[BSW_MISS_VMXR_BIT] = req[BSW_L1_RQ_VMXR_BIT];
      miss_pack[BSW_MISS_HLVX_BIT] = req[BSW_L1_RQ_HLVX_BIT];
      miss_pack[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] = ctx[BSW_L1_CX_S1_MODE_LSB+:BSW_MODE_W];
      miss_pack[BSW_MISS_S1_PPN_LSB+:BSW_PPN_W] = ctx[BSW_L1_CX_S1_PPN_LSB+:BSW_PPN_W];
      miss_pack[BSW_MISS_ASID_LSB+:BSW_ASID_W] = ctx[BSW_L1_CX_ASID_LSB+:BSW_ASID_W];
      miss_pack[BSW_MISS_S2_MODE_LSB+:BSW_MODE_W] = ctx[BSW_L1_CX_S2_MODE_LSB+:BSW_MODE_W];
      miss_pack[BSW_MISS_S2_PPN_LSB+:BSW_PPN_W] = ctx[BSW_L1_CX_S2_PPN_LSB+:BSW_PPN_W];
      miss_pack[BSW_MISS_VMID_LSB+:BSW_VMID_W] = ctx[BSW_L1_CX_VMID_LSB+:BSW_VMID_W];
      miss_pack[BSW_MISS_S1_ADUE_BIT] = ctx[BSW_L1_CX_S1_ADUE_BIT];
      miss_pack[BSW_MISS_S1_PBMTE_BIT] = ctx[BSW_L1_CX_S1_PBMTE_BIT];
      miss_pack[BSW_MISS_S2_ADUE_BIT] = ctx[BSW_L1_CX_S2_ADUE_BIT];
      miss_pack[BSW_MISS_S2_PBMTE_BIT] = ctx[BSW_L1_CX_S2_PBMTE_BIT];
      miss_pack[BSW_MISS_SPACE_LSB+:BSW_SPACE_W] = spc;
      miss_pack[BSW_MISS_SEQ_LSB+:BSW_SEQ_W] = seq;
      miss_pack[BSW_MISS_HOME_LSB+:BSW_HOME_W] = req[BSW_L1_RQ_HOME_LSB+:BSW_HOME_W];
    end
  endfunction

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

  // Slot state
  reg [         NSLOT-1:0] sl_busy;
  reg [         NSLOT-1:0] sl_sent;
  reg [   BSW_L1_RQ_W-1:0] sl_req      [        0:NSLOT-1];
  reg [   BSW_L1_CX_W-1:0] sl_ctx      [        0:NSLOT-1];
  reg [     BSW_SEQ_W-1:0] sl_seq      [        0:NSLOT-1];
  reg [  BSW_L1_AGE_W-1:0] sl_age      [        0:NSLOT-1];
  reg [BSW_L1_RETRY_W-1:0] sl_retry    [        0:NSLOT-1];

  // Fill buffers with their fence judgement
  reg [         NSLOT-1:0] fb_valid;
  reg [    BSW_FILL_W-1:0] fb_msg      [        0:NSLOT-1];
  reg [         NSLOT-1:0] fb_r1_cover;
  reg [         NSLOT-1:0] fb_r1_gap;
  reg [         NSLOT-1:0] fb_r2_cover;
  reg [         NSLOT-1:0] fb_r2_gap;

  // Replay entries, oldest first
  reg [ BSW_L1_REPLAY-1:0] rp_valid;
  reg [   BSW_L1_RQ_W-1:0] rp_req      [0:BSW_L1_REPLAY-1];
  reg [   BSW_L1_CX_W-1:0] rp_ctx      [0:BSW_L1_REPLAY-1];
  reg [     BSW_SEQ_W-1:0] rp_seq      [0:BSW_L1_REPLAY-1];
  reg [  BSW_L1_AGE_W-1:0] rp_age      [0:BSW_L1_REPLAY-1];

  // Miss output register
  reg                      mo_valid_q;
  reg [    BSW_MISS_W-1:0] mo_msg_q;

  assign sl_replay_empty = !rp_valid[0];

  // Find the lowest free slot
  reg [NSLOT-1:0] sl_free_onehot;
  reg             sl_free_any;

  always @(*) begin
    sl_free_onehot = {NSLOT{1'b0}};
    sl_free_any    = 1'b0;
    for (i = 0; i < NSLOT; i = i + 1) begin
      if (!sl_busy[i] && !sl_free_any) begin
        sl_free_onehot[i] = 1'b1;
        sl_free_any       = 1'b1;
      end
    end
  end

  // Route a new miss to a slot or to the replay entries
  wire                  al_to_slot = al_valid && !rp_valid[0] && sl_free_any;
  wire                  al_to_replay = al_valid && !al_to_slot;
  wire                  rp_pop = rp_valid[0] && sl_free_any;

  // Pick the lowest slot that waits to send
  wire [     NSLOT-1:0] sl_pend = sl_busy & ~sl_sent;
  reg  [BSW_SLOT_W-1:0] mo_pick;
  reg                   mo_pick_any;

  always @(*) begin
    mo_pick     = {BSW_SLOT_W{1'b0}};
    mo_pick_any = 1'b0;
    for (j = NSLOT - 1; j >= 0; j = j - 1) begin
      if (sl_pend[j]) begin
        mo_pick     = j[BSW_SLOT_W-1:0];
        mo_pick_any = 1'b1;
      end
    end
  end

  reg [BSW_SLOT_W-1:0] sl_free_idx;

  always @(*) begin
    sl_free_idx = {BSW_SLOT_W{1'b0}};
    for (k = 0; k < NSLOT; k = k + 1) begin
      if (sl_free_onehot[k]) begin
        sl_free_idx = k[BSW_SLOT_W-1:0];
      end
    end
  end

  // Load the miss register from a waiting slot, or straight from a new miss
  wire mo_free = !mo_valid_q || miss_ready;
  wire mo_load_slot = mo_free && mo_pick_any;
  wire mo_load_bypass = mo_free && !mo_pick_any && al_to_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_valid_q <= 1'b0;
      mo_msg_q   <= {BSW_MISS_W{1'b0}};
    end else if (mo_load_slot) begin
      mo_valid_q <= 1'b1;
      mo_msg_q   <= miss_pack(mo_pick, sl_req[mo_pick], sl_ctx[mo_pick], sl_seq[mo_pick], space);
    end else if (mo_load_bypass) begin
      mo_valid_q <= 1'b1;
      mo_msg_q   <= miss_pack(sl_free_idx, al_req, al_ctx, fc_count, space);
    end else if (miss_ready) begin
      mo_valid_q <= 1'b0;
    end
  end

  assign miss_valid = mo_valid_q;
  assign miss_msg   = mo_msg_q;

  // Hold a retry until this L1 has applied the fence that caused it
  // A RETRY carries the sequence number of that fence. Resending earlier would only meet the same
  // fence again at the slice, and each bounce would count toward the starvation guard.
  wire [NSLOT-1:0] fb_ready;

  generate
    for (g = 0; g < NSLOT; g = g + 1) begin : g_hold
      wire beyond;
      wire exact;
      /* verilator lint_off UNUSEDSIGNAL */
      // The hold needs only the direction of the fill's number.
      wire [BSW_L1_SEQ_LOW_W-1:0] low;
      /* verilator lint_on UNUSEDSIGNAL */

      bsw_l1_seq_place u_place (
          .place_count (fc_count),
          .place_prev  (fc_high_prev),
          .place_next  (fc_high_next),
          .place_number(fb_msg[g][BSW_FILL_SEQ_LSB+:BSW_SEQ_W]),
          .place_beyond(beyond),
          .place_exact (exact),
          .place_low   (low)
      );

      wire retry = (fb_msg[g][BSW_FILL_KIND_LSB+:2] == BSW_FILL_RETRY);
      assign fb_ready[g] = fb_valid[g] && !(retry && !beyond && !exact);
    end
  endgenerate

  // Offer the lowest ready fill to the compare port
  always @(*) begin
    fo_slot = {BSW_SLOT_W{1'b0}};
    for (m = NSLOT - 1; m >= 0; m = m - 1) begin
      if (fb_ready[m]) begin
        fo_slot = m[BSW_SLOT_W-1:0];
      end
    end
  end

  wire [1:0] fo_kind = fb_msg[fo_slot][BSW_FILL_KIND_LSB+:2];

  assign fo_valid = |fb_ready;
  assign fo_msg = fb_msg[fo_slot];
  assign fo_req = sl_req[fo_slot];
  assign fo_ctx = sl_ctx[fo_slot];
  assign fo_drop = (fo_kind == BSW_FILL_RETRY) || fb_r1_cover[fo_slot] || fb_r1_gap[fo_slot];
  assign fo_install = (fo_kind == BSW_FILL_ENTRY) && !fo_drop &&
      !fb_msg[fo_slot][BSW_FILL_NOCACHE_BIT] && !fb_r2_cover[fo_slot] && !fb_r2_gap[fo_slot];

  assign rd_req = sl_req[rd_slot];
  assign rd_ctx = sl_ctx[rd_slot];

  // Judge an arriving fill against the fence history
  wire [BSW_SLOT_W-1:0] ar_slot = fill_msg[BSW_FILL_ID_LSB+:BSW_SLOT_W];
  wire [BSW_SEQ_W-1:0] ar_seq = fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire ar_fault = (fill_msg[BSW_FILL_KIND_LSB+:2] != BSW_FILL_ENTRY);
  wire [BSW_L1_RQ_W-1:0] ar_req = sl_req[ar_slot];
  wire [BSW_L1_AGE_W-1:0] ar_age = sl_age[ar_slot];
  wire [BSW_L1_IGN_W-1:0] ar_ign = ar_fault ? BSW_L1_IGN_512G : size_ign(
      fill_msg[BSW_FILL_SIZE_LSB+:BSW_SIZE_W]
  );
  wire [BSW_L1_IGN_W-1:0] ar_vs_ign = ar_fault ? BSW_L1_IGN_512G : size_ign(
      fill_msg[BSW_FILL_VS_SIZE_LSB+:BSW_SIZE_W]
  );
  wire ar_g = fill_msg[BSW_FILL_S1_G_BIT] ||
      (sl_ctx[ar_slot][BSW_L1_CX_S1_MODE_LSB+:BSW_MODE_W] == BSW_MODE_BARE);

  // Place the fill's number against the count and the fence applied now
  // Only the low part is subtracted. The high part is matched against the reference's high part
  // and its neighbours, which come from flops, so fill_msg drives no 25-bit carry chain.
  wire ar_beyond;
  wire ar_exact;
  wire [BSW_L1_SEQ_LOW_W-1:0] ar_low;

  bsw_l1_seq_place u_ar_place (
      .place_count (fc_count),
      .place_prev  (fc_high_prev),
      .place_next  (fc_high_next),
      .place_number(ar_seq),
      .place_beyond(ar_beyond),
      .place_exact (ar_exact),
      .place_low   (ar_low)
  );

  wire [BSW_SEQ_W-1:0] fn_seq = fn_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_L1_SEQ_HIGH_W-1:0] fn_high = fn_seq[BSW_SEQ_W-1:BSW_L1_SEQ_LOW_W];
  wire [BSW_L1_SEQ_HIGH_W-1:0] fn_high_prev = fn_high - 1'b1;
  wire [BSW_L1_SEQ_HIGH_W-1:0] fn_high_next = fn_high + 1'b1;
  wire ar_next_beyond;
  wire ar_next_exact;
  wire [BSW_L1_SEQ_LOW_W-1:0] ar_next_low;

  bsw_l1_seq_place u_ar_next_place (
      .place_count (fn_seq),
      .place_prev  (fn_high_prev),
      .place_next  (fn_high_next),
      .place_number(ar_seq),
      .place_beyond(ar_next_beyond),
      .place_exact (ar_next_exact),
      .place_low   (ar_next_low)
  );

  wire ar_gap = ar_beyond || (ar_exact && (ar_low > BSW_FENCE_HIST));
  wire ar_older_next = ar_next_beyond ||
      (ar_next_exact && (ar_next_low != {BSW_L1_SEQ_LOW_W{1'b0}}));

  wire [BSW_FENCE_HIST-1:0] ar_cov_hist;
  wire ar_cov_now;

  generate
    for (g = 0; g < BSW_FENCE_HIST; g = g + 1) begin : g_ar_hist
      bsw_l1_cover u_cover (
          .cov_applied(fc_hist[g*BSW_L1_HIST_W+BSW_FMSG_W]),
          .cov_fmsg   (fc_hist[g*BSW_L1_HIST_W+:BSW_FMSG_W]),
          .cov_virt   (ar_req[BSW_L1_RQ_VIRT_BIT]),
          .cov_vmid   (sl_ctx[ar_slot][BSW_L1_CX_VMID_LSB+:BSW_VMID_W]),
          .cov_asid   (sl_ctx[ar_slot][BSW_L1_CX_ASID_LSB+:BSW_ASID_W]),
          .cov_g      (ar_g),
          .cov_vpn    (ar_req[BSW_L1_RQ_VA_LSB+BSW_PAGE_SHIFT+:BSW_VPN_W]),
          .cov_ign    (ar_ign),
          .cov_vs_ign (ar_vs_ign),
          .cov_hit    (ar_cov_hist[g])
      );
    end
  endgenerate

  bsw_l1_cover u_ar_now (
      .cov_applied(fn_take && fn_applied),
      .cov_fmsg   (fn_msg),
      .cov_virt   (ar_req[BSW_L1_RQ_VIRT_BIT]),
      .cov_vmid   (sl_ctx[ar_slot][BSW_L1_CX_VMID_LSB+:BSW_VMID_W]),
      .cov_asid   (sl_ctx[ar_slot][BSW_L1_CX_ASID_LSB+:BSW_ASID_W]),
      .cov_g      (ar_g),
      .cov_vpn    (ar_req[BSW_L1_RQ_VA_LSB+BSW_PAGE_SHIFT+:BSW_VPN_W]),
      .cov_ign    (ar_ign),
      .cov_vs_ign (ar_vs_ign),
      .cov_hit    (ar_cov_now)
  );

  // Keep the fences since the fill's count and since the request's count
  reg [BSW_FENCE_HIST-1:0] ar_in_r1;
  reg [BSW_FENCE_HIST-1:0] ar_in_r2;

  always @(*) begin
    for (n = 0; n < BSW_FENCE_HIST; n = n + 1) begin
      ar_in_r1[n] = ar_beyond || (ar_exact && (ar_low > n[BSW_L1_SEQ_LOW_W-1:0]));
      ar_in_r2[n] = (ar_age > n[BSW_L1_AGE_W-1:0]);
    end
  end

  wire ar_r1_cover = |(ar_cov_hist & ar_in_r1) || (ar_cov_now && ar_older_next);
  wire ar_r2_cover = |(ar_cov_hist & ar_in_r2) || ar_cov_now;
  wire ar_r2_gap = (ar_age > BSW_FENCE_HIST);

  // Judge buffered fills against the fence applied now
  wire [NSLOT-1:0] fb_cov_now;
  wire [NSLOT-1:0] fb_older_next;

  generate
    for (g = 0; g < NSLOT; g = g + 1) begin : g_fb
      wire fault = (fb_msg[g][BSW_FILL_KIND_LSB+:2] != BSW_FILL_ENTRY);
      wire [BSW_L1_IGN_W-1:0] ign = fault ? BSW_L1_IGN_512G : size_ign(
          fb_msg[g][BSW_FILL_SIZE_LSB+:BSW_SIZE_W]
      );
      wire [BSW_L1_IGN_W-1:0] vs_ign = fault ? BSW_L1_IGN_512G : size_ign(
          fb_msg[g][BSW_FILL_VS_SIZE_LSB+:BSW_SIZE_W]
      );
      wire gbit = fb_msg[g][BSW_FILL_S1_G_BIT] ||
          (sl_ctx[g][BSW_L1_CX_S1_MODE_LSB+:BSW_MODE_W] == BSW_MODE_BARE);
      wire [BSW_SEQ_W-1:0] dist_next =
          fn_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] - fb_msg[g][BSW_FILL_SEQ_LSB+:BSW_SEQ_W];

      assign fb_older_next[g] = (dist_next != {BSW_SEQ_W{1'b0}}) && !dist_next[BSW_SEQ_W-1];

      bsw_l1_cover u_cover (
          .cov_applied(fn_take && fn_applied),
          .cov_fmsg   (fn_msg),
          .cov_virt   (sl_req[g][BSW_L1_RQ_VIRT_BIT]),
          .cov_vmid   (sl_ctx[g][BSW_L1_CX_VMID_LSB+:BSW_VMID_W]),
          .cov_asid   (sl_ctx[g][BSW_L1_CX_ASID_LSB+:BSW_ASID_W]),
          .cov_g      (gbit),
          .cov_vpn    (sl_req[g][BSW_L1_RQ_VA_LSB+BSW_PAGE_SHIFT+:BSW_VPN_W]),
          .cov_ign    (ign),
          .cov_vs_ign (vs_ign),
          .cov_hit    (fb_cov_now[g])
      );
    end
  endgenerate

  // Decide which slots are resent this cycle
  wire [NSLOT-1:0] sl_resend;
  wire [NSLOT-1:0] sl_done;

  generate
    for (g = 0; g < NSLOT; g = g + 1) begin : g_resend
      assign sl_resend[g] = (fo_take && fo_drop && (fo_slot == g)) ||
          (done_valid && done_resend && (done_slot == g));
      assign sl_done[g] = done_valid && !done_resend && (done_slot == g);
    end
  endgenerate

  wire [BSW_L1_AGE_W-1:0] age_start = fn_take ? 1 : 0;

  // Check a resent address under the current context
  // A resend takes the context in force now. If that context is Bare or puts the address out of
  // range, the slot answers itself through its own fill buffer instead of sending the miss: an
  // entry that maps the page to itself (never installed), or the fault.
  wire [NSLOT-1:0] rs_bad;
  wire [BSW_FILL_W-1:0] rs_fault[0:NSLOT-1];

  generate
    for (g = 0; g < NSLOT; g = g + 1) begin : g_recheck
      wire virt = sl_req[g][BSW_L1_RQ_VIRT_BIT];
      wire [BSW_MODE_W-1:0] s1_mode = virt ? cur_ctx_v1[BSW_L1_CX_S1_MODE_LSB+:BSW_MODE_W] :
          cur_ctx_v0[BSW_L1_CX_S1_MODE_LSB+:BSW_MODE_W];
      wire [BSW_MODE_W-1:0] s2_mode = virt ? cur_ctx_v1[BSW_L1_CX_S2_MODE_LSB+:BSW_MODE_W] :
          cur_ctx_v0[BSW_L1_CX_S2_MODE_LSB+:BSW_MODE_W];
      wire [BSW_GPA_W-1:0] va = sl_req[g][BSW_L1_RQ_VA_LSB+:BSW_GPA_W];
      wire high = sl_req[g][BSW_L1_RQ_HIGH_BIT];
      wire [1:0] acc = sl_req[g][BSW_L1_RQ_ACC_LSB+:BSW_ACC_W];

      // Bits 63 to 50 of an accepted address are all equal, so bit 63 stands for them.
      wire bad_sv39 = !((&{high, va[49:38]}) || !(|{high, va[49:38]}));
      wire bad_sv48 = !((&{high, va[49:47]}) || !(|{high, va[49:47]}));
      wire bad_x4 = high || ((s2_mode == BSW_MODE_SV39) && (|va[49:41]));
      wire gonly = virt && (s1_mode == BSW_MODE_BARE) && (s2_mode != BSW_MODE_BARE);
      wire bare = (s1_mode == BSW_MODE_BARE) && (s2_mode == BSW_MODE_BARE);
      wire [4:0] cause_page = (acc == BSW_ACC_EXEC) ? BSW_CAUSE_INST_PAGE :
          (acc == BSW_ACC_WRITE) ? BSW_CAUSE_STORE_PAGE : BSW_CAUSE_LOAD_PAGE;
      wire [4:0] cause_guest = (acc == BSW_ACC_EXEC) ? BSW_CAUSE_INST_GUEST :
          (acc == BSW_ACC_WRITE) ? BSW_CAUSE_STORE_GUEST : BSW_CAUSE_LOAD_GUEST;
      wire [4:0] cause_access = (acc == BSW_ACC_EXEC) ? BSW_CAUSE_INST_ACCESS :
          (acc == BSW_ACC_WRITE) ? BSW_CAUSE_STORE_ACCESS : BSW_CAUSE_LOAD_ACCESS;

      assign rs_bad[g] = bare || ((s1_mode == BSW_MODE_SV39) && bad_sv39) ||
          ((s1_mode == BSW_MODE_SV48) && bad_sv48) || (gonly && bad_x4);

      reg [BSW_FILL_W-1:0] fault_msg;

      always @(*) begin
        fault_msg = {BSW_FILL_W{1'b0}};
        fault_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] = fc_count;
        if (bare && !high) begin
          fault_msg[BSW_FILL_KIND_LSB+:2] = BSW_FILL_ENTRY;
          fault_msg[BSW_FILL_PPN_LSB+:BSW_PPN_W] = {
            {(BSW_PPN_W - BSW_VPN_W) {1'b0}}, va[BSW_GPA_W-1:BSW_PAGE_SHIFT]
          };
          fault_msg[BSW_FILL_NOCACHE_BIT] = 1'b1;
        end else begin
          fault_msg[BSW_FILL_KIND_LSB+:2] = BSW_FILL_FAULT;
          fault_msg[BSW_FILL_CAUSE_LSB+:BSW_CAUSE_W] =
              bare ? cause_access : gonly ? cause_guest : cause_page;
          fault_msg[BSW_FILL_GPA_LSB+:BSW_GPA_W] = gonly ? va : {BSW_GPA_W{1'b0}};
        end
      end

      assign rs_fault[g] = fault_msg;
    end
  endgenerate

  wire [NSLOT-1:0] rs_answer = sl_resend & rs_bad;

  // Update the slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_busy <= {NSLOT{1'b0}};
      sl_sent <= {NSLOT{1'b0}};
      for (p = 0; p < NSLOT; p = p + 1) begin
        sl_seq[p]   <= {BSW_SEQ_W{1'b0}};
        sl_age[p]   <= {BSW_L1_AGE_W{1'b0}};
        sl_retry[p] <= {BSW_L1_RETRY_W{1'b0}};
      end
    end else begin
      for (p = 0; p < NSLOT; p = p + 1) begin
        if (fn_take && (sl_age[p] != AGE_MAX)) begin
          sl_age[p] <= sl_age[p] + 1'b1;
        end

        if (mo_load_slot && (mo_pick == p[BSW_SLOT_W-1:0])) begin
          sl_sent[p] <= 1'b1;
        end

        if (sl_resend[p]) begin
          sl_sent[p] <= rs_answer[p];
          sl_seq[p]  <= fc_count;
          sl_age[p]  <= age_start;
          if (sl_retry[p] != {BSW_L1_RETRY_W{1'b1}}) begin
            sl_retry[p] <= sl_retry[p] + 1'b1;
          end
        end else if (sl_done[p]) begin
          sl_busy[p] <= 1'b0;
          sl_sent[p] <= 1'b0;
        end else if (rp_pop && sl_free_onehot[p]) begin
          sl_busy[p]  <= 1'b1;
          sl_sent[p]  <= 1'b0;
          sl_seq[p]   <= rp_seq[0];
          sl_age[p]   <= (fn_take && (rp_age[0] != AGE_MAX)) ? rp_age[0] + 1'b1 : rp_age[0];
          sl_retry[p] <= {BSW_L1_RETRY_W{1'b0}};
        end else if (al_to_slot && sl_free_onehot[p]) begin
          sl_busy[p]  <= 1'b1;
          sl_sent[p]  <= mo_load_bypass;
          sl_seq[p]   <= fc_count;
          sl_age[p]   <= age_start;
          sl_retry[p] <= {BSW_L1_RETRY_W{1'b0}};
        end
      end
    end
  end

  // Take the request and context of a new or replayed miss, or the current context on a resend
  always @(posedge clk) begin
    for (q = 0; q < NSLOT; q = q + 1) begin
      if (sl_resend[q]) begin
        sl_ctx[q] <= sl_req[q][BSW_L1_RQ_VIRT_BIT] ? cur_ctx_v1 : cur_ctx_v0;
      end else if (rp_pop && sl_free_onehot[q]) begin
        sl_req[q] <= rp_req[0];
        sl_ctx[q] <= rp_ctx[0];
      end else if (al_to_slot && sl_free_onehot[q]) begin
        sl_req[q] <= al_req;
        sl_ctx[q] <= al_ctx;
      end
    end
  end

  // Buffer fills and keep their judgement current
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid    <= {NSLOT{1'b0}};
      fb_r1_cover <= {NSLOT{1'b0}};
      fb_r1_gap   <= {NSLOT{1'b0}};
      fb_r2_cover <= {NSLOT{1'b0}};
      fb_r2_gap   <= {NSLOT{1'b0}};
    end else begin
      for (r = 0; r < NSLOT; r = r + 1) begin
        if (fill_valid && (ar_slot == r[BSW_SLOT_W-1:0])) begin
          fb_valid[r]    <= 1'b1;
          fb_r1_cover[r] <= ar_r1_cover;
          fb_r1_gap[r]   <= ar_gap;
          fb_r2_cover[r] <= ar_r2_cover;
          fb_r2_gap[r]   <= ar_r2_gap;
        end else begin
          if (fo_take && (fo_slot == r[BSW_SLOT_W-1:0])) begin
            fb_valid[r] <= 1'b0;
          end
          if (fb_cov_now[r]) begin
            fb_r2_cover[r] <= 1'b1;
            if (fb_older_next[r]) begin
              fb_r1_cover[r] <= 1'b1;
            end
          end
          if (rs_answer[r]) begin
            fb_valid[r]    <= 1'b1;
            fb_r1_cover[r] <= 1'b0;
            fb_r1_gap[r]   <= 1'b0;
            fb_r2_cover[r] <= 1'b0;
            fb_r2_gap[r]   <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (v = 0; v < NSLOT; v = v + 1) begin
      if (fill_valid && (ar_slot == v[BSW_SLOT_W-1:0])) begin
        fb_msg[v] <= fill_msg;
      end else if (rs_answer[v]) begin
        fb_msg[v] <= rs_fault[v];
      end
    end
  end

  // Shift the replay entries
  wire [BSW_L1_AGE_W-1:0] rp_age_inc0 =
      (fn_take && (rp_age[0] != AGE_MAX)) ? rp_age[0] + 1'b1 : rp_age[0];
  wire [BSW_L1_AGE_W-1:0] rp_age_inc1 =
      (fn_take && (rp_age[1] != AGE_MAX)) ? rp_age[1] + 1'b1 : rp_age[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_valid <= {BSW_L1_REPLAY{1'b0}};
      for (t = 0; t < BSW_L1_REPLAY; t = t + 1) begin
        rp_seq[t] <= {BSW_SEQ_W{1'b0}};
        rp_age[t] <= {BSW_L1_AGE_W{1'b0}};
      end
    end else begin
      if (rp_pop) begin
        rp_valid[0] <= rp_valid[1] || al_to_replay;
        rp_valid[1] <= rp_valid[1] && al_to_replay;
        rp_seq[0]   <= rp_valid[1] ? rp_seq[1] : fc_count;
        rp_age[0]   <= rp_valid[1] ? rp_age_inc1 : age_start;
        rp_seq[1]   <= fc_count;
        rp_age[1]   <= age_start;
      end else begin
        rp_age[0] <= rp_age_inc0;
        rp_age[1] <= rp_age_inc1;
        if (al_to_replay) begin
          if (!rp_valid[0]) begin
            rp_valid[0] <= 1'b1;
            rp_seq[0]   <= fc_count;
            rp_age[0]   <= age_start;
          end else begin
            rp_valid[1] <= 1'b1;
            rp_seq[1]   <= fc_count;
            rp_age[1]   <= age_start;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rp_pop) begin
      if (rp_valid[1]) begin
        rp_req[0] <= rp_req[1];
        rp_ctx[0] <= rp_ctx[1];
      end else begin
        rp_req[0] <= al_req;
        rp_ctx[0] <= al_ctx;
      end
      rp_req[1] <= al_req;
      rp_ctx[1] <= al_ctx;
    end else if (al_to_replay) begin
      if (!rp_valid[0]) begin
        rp_req[0] <= al_req;
        rp_ctx[0] <= al_ctx;
      end else begin
        rp_req[1] <= al_req;
        rp_ctx[1] <= al_ctx;
      end
    end
  end

  // Flag a stamp that is BSW_AGE_LIMIT or more fences behind the applied count. A busy slot
  // counts until its answer, so no miss is outstanding long enough for its stamp to wrap.
  function automatic stamp_aged;
    input [BSW_SEQ_W-1:0] count;
    input [BSW_SEQ_W-1:0] stamp;
    reg [BSW_SEQ_W-1:0] behind;
    begin
      behind = count - stamp;
      stamp_aged = !behind[BSW_SEQ_W-1] && (behind >= BSW_AGE_LIMIT);
    end
  endfunction

  reg sl_aged_s0;
  reg sl_aged_q;

  always @(*) begin : p_aged
    integer e;
    sl_aged_s0 = mo_valid_q && stamp_aged(fc_count, mo_msg_q[BSW_MISS_SEQ_LSB+:BSW_SEQ_W]);
    for (e = 0; e < NSLOT; e = e + 1) begin
      if (sl_busy[e] && stamp_aged(fc_count, sl_seq[e])) begin
        sl_aged_s0 = 1'b1;
      end
      if (fb_valid[e] && stamp_aged(fc_count, fb_msg[e][BSW_FILL_SEQ_LSB+:BSW_SEQ_W])) begin
        sl_aged_s0 = 1'b1;
      end
    end
    for (e = 0; e < BSW_L1_REPLAY; e = e + 1) begin
      if (rp_valid[e] && stamp_aged(fc_count, rp_seq[e])) begin
        sl_aged_s0 = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_aged_q <= 1'b0;
    end else begin
      sl_aged_q <= sl_aged_s0;
    end
  end

  assign aged = sl_aged_q;

  // Raise the starvation guard
  reg [NSLOT-1:0] sl_starved;

  always @(*) begin
    for (u = 0; u < NSLOT; u = u + 1) begin
      sl_starved[u] = sl_busy[u] && (sl_retry[u] >= BSW_RETRY_LIMIT);
    end
  end

  assign starve = |sl_starved;

endmodule

`default_nettype wire
