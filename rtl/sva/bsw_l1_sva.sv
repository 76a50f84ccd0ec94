// L1 TLB checker
`default_nettype none

module bsw_l1_sva #(
    parameter ENTRIES = 32,
    parameter HART_INDEX = 0,
    // Cluster size, passed from the cluster top through the L1, and least figures of
    // the system limits of the answer bound
    parameter NUM_HARTS = 8,
    parameter NUM_WALK = 4,
    parameter LAT_READ = 120,
    parameter LAT_ATOMIC = 120,
    parameter LAT_PMP = 8,
    parameter CORE_STALL = 16,
    parameter FENCE_LATENCY = 128,
    parameter LOST_COMPARES = 0
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         req_valid,
    input wire                         req_ready,
    input wire [     BSW_REQ_ID_W-1:0] req_id,
    input wire [         BSW_VA_W-1:0] req_va,
    input wire [       BSW_PRIV_W-1:0] req_priv,
    input wire [        BSW_ACC_W-1:0] req_acc,
    input wire                         req_virt,
    input wire                         rsp_valid,
    input wire                         rsp_ready,
    input wire [     BSW_REQ_ID_W-1:0] rsp_id,
    input wire [         BSW_PA_W-1:0] rsp_pa,
    input wire                         rsp_fault,
    input wire [      BSW_CAUSE_W-1:0] rsp_cause,
    input wire                         miss_valid,
    input wire                         miss_ready,
    input wire [       BSW_MISS_W-1:0] miss_msg,
    input wire                         fill_valid,
    input wire [       BSW_FILL_W-1:0] fill_msg,
    input wire                         fence_valid,
    input wire                         fence_ack,
    input wire                         fq_take,
    input wire [       BSW_FMSG_W-1:0] fq_msg,
    input wire [        BSW_SEQ_W-1:0] fc_count,
    input wire [BSW_L1_SEQ_HIGH_W-1:0] fc_high_prev,
    input wire [BSW_L1_SEQ_HIGH_W-1:0] fc_high_next,
    input wire                         fq_full,
    input wire                         fq_empty,
    input wire                         aq_full,
    input wire                         aq_empty,
    input wire                         aq_pop,
    input wire                         rsp_push,
    input wire                         rsp_full,
    input wire                         issue_s0,
    input wire                         al_valid,
    input wire [                  1:0] replay_valid,
    input wire                         slots_free,
    input wire [       BSW_MODE_W-1:0] sh_satp_mode,
    input wire [       BSW_ASID_W-1:0] sh_satp_asid,
    input wire [       BSW_MODE_W-1:0] sh_vsatp_mode,
    input wire [       BSW_ASID_W-1:0] sh_vsatp_asid,
    input wire [       BSW_MODE_W-1:0] sh_hgatp_mode,
    input wire [       BSW_VMID_W-1:0] sh_hgatp_vmid,
    input wire [                  1:0] op_s1,
    input wire [        BSW_VPN_W-1:0] vpn_s1,
    input wire                         virt_s1,
    input wire [          ENTRIES-1:0] ent_valid,
    input wire [          ENTRIES-1:0] ent_write,
    input wire [        BSW_VPN_W-1:0] ent_vpn      [0:ENTRIES-1],
    input wire [     BSW_L1_IGN_W-1:0] ent_ign      [0:ENTRIES-1],
    input wire [     BSW_L1_IGN_W-1:0] ent_vs_ign   [0:ENTRIES-1],
    input wire [          ENTRIES-1:0] ent_virt,
    input wire [       BSW_VMID_W-1:0] ent_vmid     [0:ENTRIES-1],
    input wire [       BSW_ASID_W-1:0] ent_asid     [0:ENTRIES-1],
    input wire [          ENTRIES-1:0] ent_g,
    input wire [       BSW_MODE_W-1:0] ent_s1_mode  [0:ENTRIES-1],
    input wire [       BSW_MODE_W-1:0] ent_s2_mode  [0:ENTRIES-1]
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"
  `include "bsw_bound.vh"

  localparam NIDS = 1 << BSW_REQ_ID_W;
  localparam NSLOT = 1 << BSW_SLOT_W;

  // Size the bound for the largest MSHR that a walk request can name. The L1 does not know the
  // slices' MSHR size, and the bound only grows with it, so this is never below the bound of the
  // build.
  localparam MSHR_LIMIT = 1 << BSW_WREQ_MSHR_W;

  // Measure the core holds of this port and the round trips of its misses
  // A round trip runs from the miss handover to the fill of its slot and holds at least one whole
  // walk, so the longest one so far, counting those still open, stands in for the walk time.
  int unsigned run_clock;
  int unsigned hold_run;
  int unsigned longest_hold;
  int unsigned longest_trip;
  logic [NSLOT-1:0] trip_open;
  int unsigned trip_start[NSLOT];

  wire [BSW_SLOT_W-1:0] miss_slot = miss_msg[BSW_MISS_ID_LSB+:BSW_SLOT_W];
  wire [BSW_SLOT_W-1:0] fill_slot = fill_msg[BSW_FILL_ID_LSB+:BSW_SLOT_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_clock <= 0;
      hold_run <= 0;
      longest_hold <= 0;
      longest_trip <= 0;
      trip_open <= '0;
      for (int s = 0; s < NSLOT; s++) trip_start[s] <= 0;
    end else begin
      automatic int unsigned trip = longest_trip;
      run_clock <= run_clock + 1;
      hold_run  <= (rsp_valid && !rsp_ready) ? hold_run + 1 : 0;
      if (rsp_valid && !rsp_ready && (hold_run + 1 > longest_hold)) longest_hold <= hold_run + 1;
      for (int s = 0; s < NSLOT; s++) begin
        if (trip_open[s] && (run_clock - trip_start[s] > trip)) trip = run_clock - trip_start[s];
      end
      longest_trip <= trip;
      if (fill_valid) trip_open[fill_slot] <= 1'b0;
      if (miss_valid && miss_ready) begin
        trip_open[miss_slot]  <= 1'b1;
        trip_start[miss_slot] <= run_clock;
      end
    end
  end

  // The ID stays open until the response is taken, one core stall after the
  // interface bound, which counts to trsp_valid
  longint hold_limit;
  longint walk_limit;
  longint answer_limit;

  always_comb begin
    hold_limit = (longest_hold > CORE_STALL) ? longint'(longest_hold) : longint'(CORE_STALL);
    walk_limit = bsw_walk_bound(LAT_READ, LAT_ATOMIC, LAT_PMP, FENCE_LATENCY);
    if (longint'(longest_trip) > walk_limit) walk_limit = longint'(longest_trip);
    answer_limit = bsw_answer_walk_bound(NUM_HARTS, NUM_WALK, MSHR_LIMIT, walk_limit, hold_limit,
                                         LOST_COMPARES) + hold_limit;
  end

  // The checker samples rst_n synchronously in disable iff, while the design uses it as an
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Nothing is accepted or presented during reset
  // The check starts at the second edge in reset, because a simulation can begin with rst_n low
  // and no falling edge.
  /* verilator lint_off PROCASSINIT */
  // The checker flop starts at zero so that the first edge of a simulation is never checked.
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) reset_seen <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !req_ready && !rsp_valid && !miss_valid &&
                   !fence_ack)
  else $error("bsw_l1: a handshake is open during reset");

  // Compare a VPN under an ignore mask
  function automatic logic vpn_hit(input logic [BSW_VPN_W-1:0] a, input logic [BSW_VPN_W-1:0] b,
                                   input logic [BSW_L1_IGN_W-1:0] ign);
    vpn_hit = (a[37:27] == b[37:27]) && (ign[3] || (a[26:18] == b[26:18])) &&
        (ign[2] || (a[17:9] == b[17:9])) && (ign[1] || (a[8:4] == b[8:4])) &&
        (ign[0] || (a[3:0] == b[3:0]));
  endfunction

  // Decide whether a fence covers an entry
  // The entry index is an int, so its upper bits are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fence_covers(input logic [BSW_FMSG_W-1:0] f, input int e);
    logic use_asid_ok;
    logic use_addr_ok;
    use_asid_ok = !f[BSW_FMSG_USE_ASID_BIT] ||
        (!ent_g[e] && (ent_asid[e] == f[BSW_FMSG_ASID_LSB+:BSW_ASID_W]));
    use_addr_ok = !f[BSW_FMSG_USE_ADDR_BIT] || vpn_hit(
        f[BSW_FMSG_VPN_LSB+:BSW_VPN_W],
        ent_vpn[e],
        ent_virt[e] ? (ent_ign[e] | ent_vs_ign[e]) : ent_ign[e]
    );
    if (!f[BSW_FMSG_VIRT_BIT]) begin
      fence_covers = !ent_virt[e] && use_addr_ok && use_asid_ok;
    end else if (f[BSW_FMSG_GSTAGE_BIT]) begin
      fence_covers = ent_virt[e] &&
          (f[BSW_FMSG_ALL_VMID_BIT] || (ent_vmid[e] == f[BSW_FMSG_VMID_LSB+:BSW_VMID_W]));
    end else begin
      fence_covers = ent_virt[e] && (ent_vmid[e] == f[BSW_FMSG_VMID_LSB+:BSW_VMID_W]) &&
          use_addr_ok && use_asid_ok;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Handshakes hold until accepted
  property p_hold_req;
    @(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
        req_id
    ) && $stable(
        req_va
    ) && $stable(
        req_priv
    ) && $stable(
        req_acc
    ) && $stable(
        req_virt
    );
  endproperty
  a_hold_req :
  assert property (p_hold_req)
  else $error("bsw_l1: request changed before it was accepted");

  property p_hold_rsp;
    @(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
        rsp_id
    ) && $stable(
        rsp_pa
    ) && $stable(
        rsp_fault
    ) && $stable(
        rsp_cause
    );
  endproperty
  a_hold_rsp :
  assert property (p_hold_rsp)
  else $error("bsw_l1: response changed before it was taken");

  property p_hold_miss;
    @(posedge clk) disable iff (!rst_n) miss_valid && !miss_ready |=> miss_valid && $stable(
        miss_msg
    );
  endproperty
  a_hold_miss :
  assert property (p_hold_miss)
  else $error("bsw_l1: miss changed before it was taken");

  // Queues never overflow or underflow
  a_fence_queue_over :
  assert property (@(posedge clk) disable iff (!rst_n) !(fence_valid && fq_full && !fq_take))
  else $error("bsw_l1: fence queue overflow");
  a_fence_queue_under :
  assert property (@(posedge clk) disable iff (!rst_n) !(fq_take && fq_empty))
  else $error("bsw_l1: fence queue underflow");
  a_ack_queue_over :
  assert property (@(posedge clk) disable iff (!rst_n) !(fq_take && aq_full && !aq_pop))
  else $error("bsw_l1: acknowledgment queue overflow");
  a_ack_queue_under :
  assert property (@(posedge clk) disable iff (!rst_n) !(aq_pop && aq_empty))
  else $error("bsw_l1: acknowledgment queue underflow");
  a_rsp_over :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_push && rsp_full && !rsp_ready))
  else $error("bsw_l1: response buffer overflow");
  a_replay_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(al_valid && (replay_valid == 2'b11) && !slots_free))
  else $error("bsw_l1: replay overflow");

  // Corner cases
  c_slots_full_replay :
  cover property (@(posedge clk) disable iff (!rst_n) !slots_free && replay_valid != 2'b00);

  // No two entries match one lookup
  int lookup_matches;

  always_comb begin
    lookup_matches = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_valid[e] && vpn_hit(vpn_s1, ent_vpn[e], ent_ign[e])) begin
        if (!virt_s1 && !ent_virt[e] && (ent_s1_mode[e] == sh_satp_mode) &&
            (ent_s2_mode[e] == BSW_MODE_BARE) && (ent_g[e] || (ent_asid[e] == sh_satp_asid))) begin
          lookup_matches++;
        end
        if (virt_s1 && ent_virt[e] && (ent_vmid[e] == sh_hgatp_vmid) &&
            (ent_s1_mode[e] == sh_vsatp_mode) && (ent_s2_mode[e] == sh_hgatp_mode) &&
            (ent_g[e] || (ent_asid[e] == sh_vsatp_asid))) begin
          lookup_matches++;
        end
      end
    end
  end

  a_single_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_s1 == BSW_L1_OP_LOOKUP) |-> (lookup_matches <= 1))
  else $error("bsw_l1: %0d entries match one lookup", lookup_matches);

  // Every accepted request is answered once within the bound
  logic [NIDS-1:0] id_open;
  int id_age[NIDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_open <= '0;
      for (int n = 0; n < NIDS; n++) id_age[n] <= 0;
    end else begin
      for (int n = 0; n < NIDS; n++) begin
        if (id_open[n]) id_age[n] <= id_age[n] + 1;
      end
      if (rsp_valid && rsp_ready) begin
        id_open[rsp_id] <= 1'b0;
      end
      if (req_valid && req_ready) begin
        id_open[req_id] <= 1'b1;
        id_age[req_id]  <= 0;
      end
    end
  end

  a_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready |-> !id_open[req_id] || (rsp_valid && rsp_ready && rsp_id == req_id))
  else $error("bsw_l1: request ID %0d reused while outstanding", req_id);
  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_ready |-> id_open[rsp_id])
  else $error("bsw_l1: response for ID %0d that is not outstanding", rsp_id);

  logic bound_ok;

  always_comb begin
    bound_ok = 1'b1;
    for (int n = 0; n < NIDS; n++) begin
      if (id_open[n] && (longint'(id_age[n]) >= answer_limit)) bound_ok = 1'b0;
    end
  end

  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_ok)
  else $error("bsw_l1: a request waited %0d cycles", answer_limit);

  // Decide the scope of the fence at the compare port
  // The scope is taken from the message and this L1's hart rather than from fq_applied, so an L1
  // that skips a fence in its scope fails both fence checks below.
  logic fence_in_scope;

  assign fence_in_scope = (fq_msg[BSW_FMSG_BCAST_BIT] ||
      (fq_msg[BSW_FMSG_HART_LSB+:BSW_HART_W] == HART_INDEX[BSW_HART_W-1:0])) &&
      !fq_msg[BSW_FMSG_NOP_BIT];

  // Entries covered by a fence in scope are gone when it is acknowledged
  logic [ENTRIES-1:0] cover_now;
  logic [ENTRIES-1:0] cover_young;
  logic [ENTRIES-1:0] cover_old;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      cover_now[e] = fq_take && fence_in_scope && ent_valid[e] && fence_covers(fq_msg, e);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_young <= '0;
      cover_old   <= '0;
    end else begin
      cover_young <= cover_now;
      cover_old   <= (cover_old | cover_young) & ent_valid & ~ent_write;
    end
  end

  a_fence_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_ack |-> ((cover_old & ent_valid) == '0))
  else $error("bsw_l1: an entry covered by an acknowledged fence is still valid");

  // Keep the count's neighbours in step with the count
  logic [BSW_L1_SEQ_HIGH_W-1:0] count_high;

  assign count_high = fc_count[BSW_SEQ_W-1:BSW_L1_SEQ_LOW_W];

  a_count_neighbours :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fc_high_prev == count_high - 1'b1) && (fc_high_next == count_high + 1'b1))
  else $error("bsw_l1: the count's high part minus or plus one is out of step with the count");

  // No response computed before an acknowledged fence is presented after it
  logic [15:0] epoch_s0;
  logic [15:0] epoch_s1;
  logic [15:0] epoch_fifo      [$];
  logic [15:0] acked_applied;
  logic        ack_applied_fifo[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_s0 <= '0;
      epoch_s1 <= '0;
      acked_applied <= '0;
      epoch_fifo.delete();
      ack_applied_fifo.delete();
    end else begin
      if (fq_take) begin
        ack_applied_fifo.push_back(fence_in_scope);
        if (fence_in_scope) epoch_s0 <= epoch_s0 + 1'b1;
      end
      if (issue_s0) epoch_s1 <= epoch_s0;
      if (rsp_push) epoch_fifo.push_back(epoch_s1);
      if (rsp_valid && rsp_ready && epoch_fifo.size() > 0) void'(epoch_fifo.pop_front());
      if (fence_ack && ack_applied_fifo.size() > 0) begin
        if (ack_applied_fifo.pop_front()) acked_applied <= acked_applied + 1'b1;
      end
    end
  end

  logic [15:0] head_epoch;
  logic [15:0] acked_now;

  always_comb begin
    head_epoch = (epoch_fifo.size() > 0) ? epoch_fifo[0] : 16'hffff;
    acked_now  = acked_applied +
        ((fence_ack && ack_applied_fifo.size() > 0 && ack_applied_fifo[0]) ? 16'd1 : 16'd0);
  end

  a_no_stale_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_ready |-> (head_epoch >= acked_now))
  else $error("bsw_l1: a response computed before an acknowledged fence was presented after it");

  /* verilator lint_on SYNCASYNCNET */

endmodule

`default_nettype wire
