// L1 TLB formal checks
`default_nettype none

`ifndef BSW_FORMAL_ANSWER_BOUND
`define BSW_FORMAL_ANSWER_BOUND 64
`endif
`ifndef BSW_FORMAL_STALL_LIMIT
`define BSW_FORMAL_STALL_LIMIT 2
`endif

module bsw_formal_l1 #(
    parameter ENTRIES = 2,
    parameter NSLOT = 4,
    parameter L1_INDEX = 0,
    parameter HART_INDEX = 0,
    parameter NUM_SLICES = 4,
    parameter FILL_LATENCY = 4,
    parameter STALL_LIMIT = `BSW_FORMAL_STALL_LIMIT,
    parameter ANSWER_BOUND = `BSW_FORMAL_ANSWER_BOUND
) (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    req_valid,
    input wire                                    req_ready,
    input wire [                BSW_REQ_ID_W-1:0] req_id,
    input wire [                    BSW_VA_W-1:0] req_va,
    input wire [                  BSW_PRIV_W-1:0] req_priv,
    input wire [                   BSW_ACC_W-1:0] req_acc,
    input wire                                    req_virt,
    input wire                                    rsp_valid,
    input wire                                    rsp_ready,
    input wire [                BSW_REQ_ID_W-1:0] rsp_id,
    input wire                                    miss_valid,
    input wire                                    miss_ready,
    input wire [                  BSW_MISS_W-1:0] miss_msg,
    input wire                                    fill_valid,
    input wire [                  BSW_FILL_W-1:0] fill_msg,
    input wire                                    fence_valid,
    input wire [                  BSW_FMSG_W-1:0] fence_msg,
    input wire                                    fence_ack,
    input wire                                    aged,
    input wire                                    fq_take,
    input wire [                  BSW_FMSG_W-1:0] fq_msg,
    input wire                                    aq_done,
    input wire [                             2:0] aq_count,
    input wire                                    rsp_push,
    input wire [                             1:0] rsp_count,
    input wire [                             1:0] rsp_rd_ptr,
    input wire [                             1:0] rsp_wr_ptr,
    input wire [          BSW_L1_RSP_COUNT_W-1:0] rsp_push_total,
    input wire [          BSW_L1_RSP_COUNT_W-1:0] rsp_pop_total,
    input wire [                             2:0] fq_count,
    input wire [                             1:0] fq_rd_ptr,
    input wire [                             1:0] fq_wr_ptr,
    input wire [                             1:0] aq_rd_ptr,
    input wire [                             1:0] aq_wr_ptr,
    input wire [          BSW_L1_RSP_COUNT_W-1:0] aq_target     [        0:3],
    input wire [                BSW_L1_RSP_W-1:0] rsp_entry     [        0:2],
    input wire [                             1:0] kind_s1,
    input wire [                 BSW_L1_RQ_W-1:0] req_s1,
    input wire [                  BSW_SLOT_W-1:0] slot_s1,
    input wire [                       NSLOT-1:0] sl_busy,
    input wire [                       NSLOT-1:0] sl_sent,
    input wire [                 BSW_L1_RQ_W-1:0] sl_req        [  0:NSLOT-1],
    input wire [                       NSLOT-1:0] fb_valid,
    input wire [                             1:0] rp_valid,
    input wire                                    fo_take,
    input wire [                  BSW_SLOT_W-1:0] fo_slot,
    input wire [                  BSW_FILL_W-1:0] fo_msg,
    input wire [                 BSW_L1_RQ_W-1:0] fo_req,
    input wire [                 BSW_L1_CX_W-1:0] fo_ctx,
    input wire [                   BSW_SEQ_W-1:0] fc_count,
    input wire [           BSW_L1_SEQ_HIGH_W-1:0] fc_high_prev,
    input wire [           BSW_L1_SEQ_HIGH_W-1:0] fc_high_next,
    input wire [BSW_FENCE_HIST*BSW_L1_HIST_W-1:0] fc_hist,
    input wire [                  BSW_FILL_W-1:0] fb_msg        [  0:NSLOT-1],
    input wire [                 BSW_L1_CX_W-1:0] sl_ctx        [  0:NSLOT-1],
    input wire [                       NSLOT-1:0] fb_r1_cover,
    input wire [                       NSLOT-1:0] fb_r1_gap,
    input wire [                       NSLOT-1:0] rs_answer,
    input wire [                       NSLOT-1:0] sl_resend,
    input wire [                   BSW_SEQ_W-1:0] sl_seq        [  0:NSLOT-1],
    input wire [                BSW_L1_AGE_W-1:0] sl_age        [  0:NSLOT-1],
    input wire [                   BSW_SEQ_W-1:0] rp_seq        [        0:1],
    input wire [                BSW_L1_AGE_W-1:0] rp_age        [        0:1],
    input wire [                       NSLOT-1:0] fb_r2_cover,
    input wire [                       NSLOT-1:0] fb_r2_gap,
    input wire                                    wr_en,
    input wire [                  BSW_FMSG_W-1:0] fq_entry      [        0:3],
    input wire [                 BSW_L1_RQ_W-1:0] rp_req        [        0:1],
    input wire [                     ENTRIES-1:0] ent_valid,
    input wire [                     ENTRIES-1:0] ent_write,
    input wire [                   BSW_VPN_W-1:0] ent_vpn       [0:ENTRIES-1],
    input wire [                BSW_L1_IGN_W-1:0] ent_ign       [0:ENTRIES-1],
    input wire [                BSW_L1_IGN_W-1:0] ent_vs_ign    [0:ENTRIES-1],
    input wire [                     ENTRIES-1:0] ent_virt,
    input wire [                  BSW_VMID_W-1:0] ent_vmid      [0:ENTRIES-1],
    input wire [                  BSW_ASID_W-1:0] ent_asid      [0:ENTRIES-1],
    input wire [                     ENTRIES-1:0] ent_g,
    input wire [                  BSW_MODE_W-1:0] ent_s1_mode   [0:ENTRIES-1],
    input wire [                  BSW_MODE_W-1:0] ent_s2_mode   [0:ENTRIES-1]
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  localparam [BSW_SEQ_W-1:0] HALF = BSW_SEQ_W'(1 << (BSW_SEQ_W - 1));
  localparam [BSW_SEQ_W-1:0] LIMIT_OPEN = BSW_SEQ_W'(BSW_AGE_LIMIT + 4);

  integer i;
  integer j;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Keep the count's neighbours in step with the count
  // Every task asserts this, because induction could otherwise start from neighbours that no run
  // reaches and judge a fill against them.
  wire [BSW_L1_SEQ_HIGH_W-1:0] count_high = fc_count[BSW_SEQ_W-1:BSW_L1_SEQ_LOW_W];

  always @(*) begin
    if (rst_n) begin
      assert (fc_high_prev == count_high - 1'b1);
      assert (fc_high_next == count_high + 1'b1);
    end
  end

  // Compare a VPN under an ignore mask
  function automatic vpn_hit(input [BSW_VPN_W-1:0] a, input [BSW_VPN_W-1:0] b,
                             input [BSW_L1_IGN_W-1:0] ign);
    vpn_hit = (a[37:27] == b[37:27]) && (ign[3] || (a[26:18] == b[26:18])) &&
        (ign[2] || (a[17:9] == b[17:9])) && (ign[1] || (a[8:4] == b[8:4])) &&
        (ign[0] || (a[3:0] == b[3:0]));
  endfunction

  // Decide whether an applied fence covers an entry
  function automatic fence_covers(input [BSW_FMSG_W-1:0] f, input integer e);
    reg asid_ok;
    reg addr_ok;
    begin
      asid_ok = !f[BSW_FMSG_USE_ASID_BIT] ||
          (!ent_g[e] && (ent_asid[e] == f[BSW_FMSG_ASID_LSB+:BSW_ASID_W]));
      addr_ok = !f[BSW_FMSG_USE_ADDR_BIT] || vpn_hit(
          f[BSW_FMSG_VPN_LSB+:BSW_VPN_W],
          ent_vpn[e],
          ent_virt[e] ? (ent_ign[e] | ent_vs_ign[e]) : ent_ign[e]
      );
      if (!f[BSW_FMSG_VIRT_BIT]) begin
        fence_covers = !ent_virt[e] && addr_ok && asid_ok;
      end else if (f[BSW_FMSG_GSTAGE_BIT]) begin
        fence_covers = ent_virt[e] &&
            (f[BSW_FMSG_ALL_VMID_BIT] || (ent_vmid[e] == f[BSW_FMSG_VMID_LSB+:BSW_VMID_W]));
      end else begin
        fence_covers = ent_virt[e] && (ent_vmid[e] == f[BSW_FMSG_VMID_LSB+:BSW_VMID_W]) &&
            addr_ok && asid_ok;
      end
    end
  endfunction

  // Constrain the core
  reg                    req_wait_q;
  reg [BSW_REQ_ID_W-1:0] req_id_q;
  reg [    BSW_VA_W-1:0] req_va_q;
  reg [  BSW_PRIV_W-1:0] req_priv_q;
  reg [   BSW_ACC_W-1:0] req_acc_q;
  reg                    req_virt_q;
  reg [             3:0] rsp_stall_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q  <= 1'b0;
      rsp_stall_q <= 4'd0;
    end else begin
      req_wait_q  <= req_valid && !req_ready;
      rsp_stall_q <= (rsp_valid && !rsp_ready) ? rsp_stall_q + 4'd1 : 4'd0;
    end
  end

  always @(posedge clk) begin
    req_id_q   <= req_id;
    req_va_q   <= req_va;
    req_priv_q <= req_priv;
    req_acc_q  <= req_acc;
    req_virt_q <= req_virt;
  end

  always @(*) begin
    if (rst_n) begin
      if (req_wait_q) begin
        assume (req_valid && (req_id == req_id_q) && (req_va == req_va_q) &&
                (req_priv == req_priv_q) && (req_acc == req_acc_q) && (req_virt == req_virt_q));
      end
      assume (req_priv != 2'd2);
      assume (req_acc != 2'd3);
    end
  end

  // Contract with the network
  // The fence task takes the L1 side as an assumption, because abc pdr did not finish in six
  // minutes with it asserted. Every other task proves that side.
`ifdef BSW_ASSUME_L1_SIDE
  localparam L1_SIDE_ASSERT = 0;
`else
  localparam L1_SIDE_ASSERT = 1;
`endif

  wire [          NSLOT-1:0] slot_open;
  wire [NSLOT*BSW_SEQ_W-1:0] slot_open_seq;
  wire [      BSW_SEQ_W-1:0] fence_seq_q;

  bsw_contract_l1 #(
      .L1_ASSERT (L1_SIDE_ASSERT),
      .NET_ASSERT(0),
      .L1_INDEX  (L1_INDEX),
      .NUM_SLICES(NUM_SLICES)
  ) u_contract (
      .clk          (clk),
      .rst_n        (rst_n),
      .miss_valid   (miss_valid),
      .miss_ready   (miss_ready),
      .miss_msg     (miss_msg),
      .fill_valid   (fill_valid),
      .fill_msg     (fill_msg),
      .fence_valid  (fence_valid),
      .fence_msg    (fence_msg),
      .miss_open    (slot_open),
      .miss_open_seq(slot_open_seq),
      .fence_last   (fence_seq_q)
  );

  // Contract with the shootdown unit
  wire [2:0] fence_open_q;

  bsw_contract_fence #(
      .SHOOT_ASSERT (0),
      .TARGET_ASSERT(1),
      .SLICE        (0)
  ) u_contract_fence (
      .clk        (clk),
      .rst_n      (rst_n),
      .fence_valid(fence_valid),
      .fence_msg  (fence_msg),
      .fence_ack  (fence_ack),
      .aged       (aged),
      .ac_hold    (1'b1),
      .ac_issued  (1'b0),
      .ac_waiting (1'b0),
      .last_seq   (),
      .open_count (fence_open_q),
      .acked_seq  ()
  );

  // Restrict the slice for the answer bound
  // The fill comes within FILL_LATENCY cycles and needs no A/D update, the core and the slice
  // stall at most STALL_LIMIT cycles, and no fence arrives. A stream of fences or retries can
  // delay an answer far beyond any depth that a bounded check reaches.
  reg  [           3:0] slot_age_q                                        [0:NSLOT-1];
  reg  [           3:0] miss_stall_q;

  wire                  miss_fire = miss_valid && miss_ready;
  wire [BSW_SLOT_W-1:0] miss_slot = miss_msg[BSW_MISS_ID_LSB+:BSW_SLOT_W];
  wire [BSW_SLOT_W-1:0] fill_slot = fill_msg[BSW_FILL_ID_LSB+:BSW_SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_stall_q <= 4'd0;
      for (i = 0; i < NSLOT; i = i + 1) begin
        slot_age_q[i] <= 4'd0;
      end
    end else begin
      miss_stall_q <= (miss_valid && !miss_ready) ? miss_stall_q + 4'd1 : 4'd0;
      for (i = 0; i < NSLOT; i = i + 1) begin
        if (miss_fire && (miss_slot == i)) begin
          slot_age_q[i] <= 4'd0;
        end else if (slot_open[i]) begin
          slot_age_q[i] <= slot_age_q[i] + 4'd1;
        end
      end
    end
  end

  always @(*) begin
`ifdef BSW_CHECK_BOUND
    if (rst_n) begin
      for (j = 0; j < NSLOT; j = j + 1) begin
        if (slot_open[j] && (slot_age_q[j] >= FILL_LATENCY)) begin
          assume (fill_valid && (fill_slot == j));
        end
      end
      if (miss_stall_q >= STALL_LIMIT) assume (miss_ready);
      if (rsp_stall_q >= STALL_LIMIT) assume (rsp_ready);
      assume (!fence_valid);
      if (fill_valid) begin
        assume (fill_msg[BSW_FILL_KIND_LSB+:2] != BSW_FILL_RETRY);
        assume (fill_msg[BSW_FILL_S1_A_BIT] && fill_msg[BSW_FILL_S1_D_BIT]);
        assume (fill_msg[BSW_FILL_S2_D_BIT]);

        // With no fence since reset no walk result is older than its miss, so keep the count
        // from trailing the last fence, which the L1 would drop as past its filter history.
        assume (fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] - fence_seq_q <= 3'd4);
      end
    end
`endif
  end

  // Decide the scope of the fence at the compare port
  // The scope is taken from the message and the hart, not from the L1, so an L1 that skips a
  // fence in its scope fails the fence checks.
  wire fence_in_scope = (fq_msg[BSW_FMSG_BCAST_BIT] ||
      (fq_msg[BSW_FMSG_HART_LSB+:BSW_HART_W] == HART_INDEX[BSW_HART_W-1:0])) &&
      !fq_msg[BSW_FMSG_NOP_BIT];

  // Covered entries are gone when the fence is acknowledged
  reg [ENTRIES-1:0] cover_now;
  reg [ENTRIES-1:0] cover_young_q;
  reg [ENTRIES-1:0] cover_old_q;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      cover_now[i] = fq_take && fence_in_scope && ent_valid[i] && fence_covers(fq_msg, i);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_young_q <= {ENTRIES{1'b0}};
      cover_old_q   <= {ENTRIES{1'b0}};
    end else begin
      cover_young_q <= cover_now;
      cover_old_q   <= (cover_old_q | cover_young_q) & ent_valid & ~ent_write;
    end
  end

  always @(*) begin
`ifdef BSW_CHECK_FENCE
    if (rst_n) begin
      assert (!fence_ack || ((cover_old_q & ent_valid) == {ENTRIES{1'b0}}));
    end
`endif
  end

  // No response computed before a fence is presented after its acknowledgment
  // The fence with an arbitrary sequence number is watched. Its place in the acknowledgment queue
  // and the responses buffered ahead of it are counted down until its acknowledgment. The
  // sequence number is a free constant, so every fence is covered.
  wire [31:0] watch_seq_free;
  wire [BSW_SEQ_W-1:0] watch_seq = watch_seq_free[BSW_SEQ_W-1:0];

  bsw_formal_anyconst u_watch_seq (.value(watch_seq_free));

  reg        watch_armed_q;
  reg        watch_acked_q;
  reg  [2:0] watch_ahead_q;
  reg  [2:0] watch_old_q;

  wire       rsp_pop = rsp_valid && rsp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed_q <= 1'b0;
      watch_acked_q <= 1'b0;
      watch_ahead_q <= 3'd0;
      watch_old_q   <= 3'd0;
    end else begin
      watch_acked_q <= 1'b0;
      if (!watch_armed_q) begin
        if (fq_take && (fq_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq)) begin
          watch_armed_q <= 1'b1;
          watch_ahead_q <= aq_count - {2'd0, aq_done};
          watch_old_q   <= {1'b0, rsp_count} + {2'd0, rsp_push} - {2'd0, rsp_pop};
        end
      end else begin
        if (rsp_pop && (watch_old_q != 3'd0)) watch_old_q <= watch_old_q - 3'd1;
        if (aq_done) begin
          if (watch_ahead_q == 3'd0) begin
            watch_armed_q <= 1'b0;
            watch_acked_q <= 1'b1;
          end else begin
            watch_ahead_q <= watch_ahead_q - 3'd1;
          end
        end
      end
    end
  end

  // Find the acknowledgment of the watched fence at the port
  // The acknowledgments still owed for earlier fences are counted from the contract, so an L1
  // that acknowledges before its queue does is caught.
  reg watch_port_q;
  reg [2:0] watch_port_ahead_q;

  wire watch_port_ack = watch_port_q && fence_ack && (watch_port_ahead_q == 3'd0);
  wire watch_port_take = fq_take && (fq_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq) &&
      (!watch_port_q || watch_port_ack);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_port_q       <= 1'b0;
      watch_port_ahead_q <= 3'd0;
    end else if (watch_port_take) begin
      watch_port_q       <= 1'b1;
      watch_port_ahead_q <= fence_open_q - fq_count - {2'd0, fence_ack};
    end else if (watch_port_q && fence_ack) begin
      if (watch_port_ahead_q == 3'd0) watch_port_q <= 1'b0;
      else watch_port_ahead_q <= watch_port_ahead_q - 3'd1;
    end
  end

  always @(*) begin
`ifdef BSW_CHECK_STALE
    if (rst_n) begin
      assert (!watch_port_ack || (watch_old_q == 3'd0));
    end
`endif
  end

  // Queue and counter lemmas that make the fence checks inductive
  reg [BSW_L1_RSP_COUNT_W-1:0] target_ahead[0:3];
  reg [BSW_L1_RSP_COUNT_W-1:0] target_step [0:3];

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      target_ahead[i] = aq_target[aq_rd_ptr+i[1:0]] - rsp_pop_total;
      target_step[i]  = aq_target[aq_rd_ptr+i[1:0]+2'd1] - aq_target[aq_rd_ptr+i[1:0]];
    end
  end

  wire [3:0] fence_held = {1'b0, fq_count} + {1'b0, aq_count} + {3'd0, fence_ack};

  always @(*) begin
`ifdef BSW_CHECK_LEMMA
    if (rst_n) begin
      assert (rsp_count <= 2'd3 && rsp_rd_ptr <= 2'd2 && rsp_wr_ptr <= 2'd2);
      assert (rsp_wr_ptr == ((rsp_rd_ptr + rsp_count >= 3'd3) ?
              rsp_rd_ptr + rsp_count - 2'd3 : rsp_rd_ptr + rsp_count));
      assert (rsp_push_total - rsp_pop_total == {{(BSW_L1_RSP_COUNT_W - 2) {1'b0}}, rsp_count});
      for (i = 0; i < 4; i = i + 1) begin
        if (i < aq_count) begin
          assert (!target_ahead[i][BSW_L1_RSP_COUNT_W-1] ?
                  (target_ahead[i] <= {{(BSW_L1_RSP_COUNT_W - 2) {1'b0}}, rsp_count}) :
                  ((i < 3) && (target_ahead[i] >= 8'hfd + i[BSW_L1_RSP_COUNT_W-1:0])));
          if (i + 1 < aq_count) assert (!target_step[i][BSW_L1_RSP_COUNT_W-1]);
        end
      end
      if (watch_armed_q) begin
        assert (watch_ahead_q < aq_count);
        assert (watch_old_q <= {1'b0, rsp_count});
        if (watch_old_q != 3'd0) begin
          assert (target_ahead[watch_ahead_q] == {{(BSW_L1_RSP_COUNT_W - 3) {1'b0}}, watch_old_q});
        end else begin
          assert (target_ahead[watch_ahead_q][BSW_L1_RSP_COUNT_W-1] || (target_ahead[watch_ahead_q] == 0));
        end
      end
      if (watch_acked_q) assert (watch_old_q == 3'd0);
      if (watch_armed_q) begin
        assert (watch_port_q && (watch_port_ahead_q == watch_ahead_q + {2'd0, fence_ack}));
      end else if (watch_acked_q) begin
        assert (watch_port_q && fence_ack && (watch_port_ahead_q == 3'd0));
      end else begin
        assert (!watch_port_q);
      end
    end
`endif
  end

  // No fill older than an applied fence that covers it is answered or installed
  // The watched fence is recorded when it takes the compare port. A fill whose count is older
  // than the fence and that the fence covers must be dropped from then on, because its walk may
  // have read the page tables before the fence.
  function automatic [BSW_L1_IGN_W-1:0] size_ign(input [BSW_SIZE_W-1:0] size);
    case (size)
      BSW_SIZE_64K: size_ign = BSW_L1_IGN_64K;
      BSW_SIZE_2M: size_ign = BSW_L1_IGN_2M;
      BSW_SIZE_1G: size_ign = BSW_L1_IGN_1G;
      BSW_SIZE_512G: size_ign = BSW_L1_IGN_512G;
      default: size_ign = BSW_L1_IGN_4K;
    endcase
  endfunction

  // Decide whether a fence covers the translation of a fill
  function automatic fill_covered(input [BSW_FMSG_W-1:0] f, input [BSW_FILL_W-1:0] fill,
                                  input [BSW_L1_RQ_W-1:0] req, input [BSW_L1_CX_W-1:0] ctx);
    reg fault;
    reg virt;
    reg gbit;
    reg [BSW_L1_IGN_W-1:0] ign;
    reg asid_ok;
    reg addr_ok;
    begin
      fault = (fill[BSW_FILL_KIND_LSB+:2] != BSW_FILL_ENTRY);
      virt = req[BSW_L1_RQ_VIRT_BIT];
      gbit = fill[BSW_FILL_S1_G_BIT] || (ctx[BSW_L1_CX_S1_MODE_LSB+:BSW_MODE_W] == BSW_MODE_BARE);
      ign = fault ? BSW_L1_IGN_512G : (virt ? (size_ign(fill[BSW_FILL_SIZE_LSB+:BSW_SIZE_W]) |
                                               size_ign(fill[BSW_FILL_VS_SIZE_LSB+:BSW_SIZE_W])) :
                                       size_ign(fill[BSW_FILL_SIZE_LSB+:BSW_SIZE_W]));
      asid_ok = !f[BSW_FMSG_USE_ASID_BIT] ||
          (!gbit && (ctx[BSW_L1_CX_ASID_LSB+:BSW_ASID_W] == f[BSW_FMSG_ASID_LSB+:BSW_ASID_W]));
      addr_ok = !f[BSW_FMSG_USE_ADDR_BIT] || vpn_hit(
          f[BSW_FMSG_VPN_LSB+:BSW_VPN_W], req[BSW_L1_RQ_VA_LSB+BSW_PAGE_SHIFT+:BSW_VPN_W], ign);
      if (!f[BSW_FMSG_VIRT_BIT]) begin
        fill_covered = !virt && addr_ok && asid_ok;
      end else if (f[BSW_FMSG_GSTAGE_BIT]) begin
        fill_covered = virt && (f[BSW_FMSG_ALL_VMID_BIT] ||
            (ctx[BSW_L1_CX_VMID_LSB+:BSW_VMID_W] == f[BSW_FMSG_VMID_LSB+:BSW_VMID_W]));
      end else begin
        fill_covered = virt &&
            (ctx[BSW_L1_CX_VMID_LSB+:BSW_VMID_W] == f[BSW_FMSG_VMID_LSB+:BSW_VMID_W]) &&
            addr_ok && asid_ok;
      end
    end
  endfunction

  // Decide whether a count is older than the watched fence
  // Counts compare modulo 2**BSW_SEQ_W from the L1 count, and half that or more behind is taken as
  // ahead, as in the fill judgement.
  function automatic older_than_watch(input [BSW_SEQ_W-1:0] count);
    reg [BSW_SEQ_W-1:0] behind;
    begin
      behind = fc_count - count;
      older_than_watch = !behind[BSW_SEQ_W-1] && (behind > fc_count - watch_seq);
    end
  endfunction

  // A slot that answers itself after a resend uses only the context, never a PTE, so only fills
  // from the slice are judged.
  reg                  fence_taken_q;
  reg [BSW_FMSG_W-1:0] fence_msg_q;
  reg                  stale_fill_q;
  reg [     NSLOT-1:0] from_slice_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_slice_q <= {NSLOT{1'b0}};
    end else begin
      for (i = 0; i < NSLOT; i = i + 1) begin
        if (fill_valid && (fill_slot == i)) begin
          from_slice_q[i] <= 1'b1;
        end else if (rs_answer[i]) begin
          from_slice_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_taken_q <= 1'b0;
      fence_msg_q   <= {BSW_FMSG_W{1'b0}};
      stale_fill_q  <= 1'b0;
    end else begin
      if (fq_take && (fq_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq)) begin
        fence_taken_q <= fence_in_scope;
        fence_msg_q   <= fq_msg;
      end else if (fq_take && (fq_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq + HALF)) begin
        fence_taken_q <= 1'b0;
      end
      stale_fill_q <= fo_take && from_slice_q[fo_slot] && fence_taken_q && older_than_watch(
          fo_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W]
      ) && fill_covered(
          fence_msg_q, fo_msg, fo_req, fo_ctx
      );
    end
  end

  always @(*) begin
`ifdef BSW_CHECK_FILL
    if (rst_n) begin
      assert (!(stale_fill_q && (kind_s1 == BSW_L1_OP_FILL)));
    end
`endif
  end

  // History and fill-buffer lemmas that make the fill check inductive
  wire [BSW_SEQ_W-1:0] watch_depth = fc_count - watch_seq;

  always @(*) begin
`ifdef BSW_CHECK_FILL_LEMMA
    if (rst_n && fence_taken_q) begin
      assert (!watch_depth[BSW_SEQ_W-1]);
      if (watch_depth < BSW_FENCE_HIST) begin
        assert (fc_hist[watch_depth[2:0]*BSW_L1_HIST_W+:BSW_L1_HIST_W] == {1'b1, fence_msg_q});
      end
      for (i = 0; i < NSLOT; i = i + 1) begin
        if (fb_valid[i] && from_slice_q[i] && older_than_watch(
                fb_msg[i][BSW_FILL_SEQ_LSB+:BSW_SEQ_W]
            ) && fill_covered(
                fence_msg_q, fb_msg[i], sl_req[i], sl_ctx[i]
            )) begin
          assert (fb_r1_cover[i] || fb_r1_gap[i] ||
                  (fb_msg[i][BSW_FILL_KIND_LSB+:2] == BSW_FILL_RETRY));
        end
      end
    end
`endif
  end

  // No fill of a request accepted before an applied fence that covers it is installed
  // The request count is the L1 count when the request was accepted or last resent. A request
  // half the number range or more old is left out, as its count can no longer be compared.
  function automatic request_before_watch(input [BSW_SEQ_W-1:0] count);
    reg [BSW_SEQ_W-1:0] behind;
    begin
      behind = fc_count - count;
      request_before_watch = !behind[BSW_SEQ_W-1] && (behind > fc_count - watch_seq);
    end
  endfunction

  reg covered_install_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covered_install_q <= 1'b0;
    end else begin
      covered_install_q <= wr_en && fence_taken_q && request_before_watch(sl_seq[fo_slot]) &&
          fill_covered(fence_msg_q, fo_msg, fo_req, fo_ctx);
    end
  end

  always @(*) begin
`ifdef BSW_CHECK_INSTALL
    if (rst_n) begin
      assert (!covered_install_q);
    end
`endif
  end

  // Age and fill-buffer lemmas that make the install check inductive
  reg [BSW_SEQ_W-1:0] slot_behind;
  reg [BSW_SEQ_W-1:0] replay_behind;

  always @(*) begin
`ifdef BSW_CHECK_INSTALL_LEMMA
    if (rst_n) begin
      for (i = 0; i < 2; i = i + 1) begin
        replay_behind = fc_count - rp_seq[i];
        if (rp_valid[i]) begin
          assert (rp_age[i] <= BSW_FENCE_HIST + 1);
          if (rp_age[i] <= BSW_FENCE_HIST) begin
            assert (replay_behind == {{(BSW_SEQ_W - BSW_L1_AGE_W) {1'b0}}, rp_age[i]});
          end
        end
      end
      for (i = 0; i < NSLOT; i = i + 1) begin
        slot_behind = fc_count - sl_seq[i];
        if (sl_busy[i]) begin
          assert (sl_age[i] <= BSW_FENCE_HIST + 1);
          if (sl_age[i] <= BSW_FENCE_HIST) begin
            assert (slot_behind == {{(BSW_SEQ_W - BSW_L1_AGE_W) {1'b0}}, sl_age[i]});
          end
        end
        if (fence_taken_q && fb_valid[i] && request_before_watch(
                sl_seq[i]
            ) && fill_covered(
                fence_msg_q, fb_msg[i], sl_req[i], sl_ctx[i]
            )) begin
          assert (fb_r2_cover[i] || fb_r2_gap[i] ||
                  (fb_msg[i][BSW_FILL_KIND_LSB+:2] != BSW_FILL_ENTRY) || fb_msg[i][BSW_FILL_NOCACHE_BIT]);
        end
      end
    end
`endif
  end

  // Every request is answered exactly once
  // One request ID is watched from acceptance to response.
  wire [31:0] watch_id_free;
  wire [BSW_REQ_ID_W-1:0] watch_id = watch_id_free[BSW_REQ_ID_W-1:0];

  bsw_formal_anyconst u_watch_id (.value(watch_id_free));

  reg        id_open_q;
  reg  [7:0] id_age_q;

  wire       req_fire = req_valid && req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_open_q <= 1'b0;
      id_age_q  <= 8'd0;
    end else begin
      if (req_fire && (req_id == watch_id)) begin
        id_open_q <= 1'b1;
        id_age_q  <= 8'd0;
      end else if (rsp_pop && (rsp_id == watch_id)) begin
        id_open_q <= 1'b0;
      end else if (id_open_q && (id_age_q != 8'hff)) begin
        id_age_q <= id_age_q + 8'd1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (req_valid && (req_id == watch_id) && id_open_q) assume (rsp_pop && (rsp_id == watch_id));
`ifdef BSW_CHECK_ONCE
      assert (!(rsp_valid && (rsp_id == watch_id)) || id_open_q);
`endif
`ifdef BSW_CHECK_BOUND
      assert (!id_open_q || (id_age_q < ANSWER_BOUND));
`endif
`ifdef BSW_COVER_BOUND
      cover (id_open_q && (id_age_q == 8'd6) && rsp_pop && (rsp_id == watch_id));
      cover (id_open_q && (id_age_q == 8'd8) && rsp_pop && (rsp_id == watch_id));
      cover (id_open_q && (id_age_q == 8'd9) && rsp_pop && (rsp_id == watch_id));
`endif
    end
  end

  // Count the copies of the watched request in the L1
  reg [3:0] id_copies;
  reg [1:0] rsp_slot;

  always @(*) begin
    id_copies = 4'd0;
    if ((kind_s1 == BSW_L1_OP_LOOKUP) && (req_s1[BSW_L1_RQ_ID_LSB+:BSW_REQ_ID_W] == watch_id)) begin
      id_copies = id_copies + 4'd1;
    end
    for (i = 0; i < NSLOT; i = i + 1) begin
      if (sl_busy[i] && (sl_req[i][BSW_L1_RQ_ID_LSB+:BSW_REQ_ID_W] == watch_id)) begin
        id_copies = id_copies + 4'd1;
      end
    end
    for (i = 0; i < 2; i = i + 1) begin
      if (rp_valid[i] && (rp_req[i][BSW_L1_RQ_ID_LSB+:BSW_REQ_ID_W] == watch_id)) begin
        id_copies = id_copies + 4'd1;
      end
    end
    for (i = 0; i < 3; i = i + 1) begin
      rsp_slot = ({1'b0, rsp_rd_ptr} + i[2:0] >= 3'd3) ? rsp_rd_ptr + i[1:0] - 2'd3 :
          rsp_rd_ptr + i[1:0];
      if ((i < rsp_count) && (rsp_entry[rsp_slot][BSW_L1_RSP_ID_LSB+:BSW_REQ_ID_W] == watch_id)) begin
        id_copies = id_copies + 4'd1;
      end
    end
  end

  // Second-stage operations that answer
  wire answers_s1 = (kind_s1 == BSW_L1_OP_LOOKUP) || (kind_s1 == BSW_L1_OP_FILL);

  // Answer of a fill within three cycles and one per fill taken first
  // The fill of the watched request is followed from its arrival while no fence is pending and
  // the core takes every response. Its delay counts the cycles since the fill, except those in
  // which a fill of another slot takes the compare port before it. The watch ends when the
  // response is presented, or when the slot is resent because the fill was dropped or needs an
  // A/D update.
  reg fill_watch_q;
  reg fill_taken_q;
  reg [BSW_SLOT_W-1:0] fill_watch_slot_q;
  reg [2:0] fill_delay_q;
  reg [2:0] fill_behind_q;

  wire fill_watch_start = fill_valid && sl_busy[fill_slot] &&
      (sl_req[fill_slot][BSW_L1_RQ_ID_LSB+:BSW_REQ_ID_W] == watch_id) &&
      (fill_msg[BSW_FILL_KIND_LSB+:2] != BSW_FILL_RETRY) && (fq_count == 3'd0);
  wire fill_watch_end = (rsp_valid && (rsp_id == watch_id)) || sl_resend[fill_watch_slot_q];
  wire fill_watch_take = fo_take && (fo_slot == fill_watch_slot_q);
  wire fill_watch_behind = !fill_taken_q && fo_take && (fo_slot != fill_watch_slot_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_watch_q      <= 1'b0;
      fill_taken_q      <= 1'b0;
      fill_watch_slot_q <= {BSW_SLOT_W{1'b0}};
      fill_delay_q      <= 3'd0;
      fill_behind_q     <= 3'd0;
    end else if (fill_watch_q) begin
      if (fill_watch_end) begin
        fill_watch_q <= 1'b0;
      end else begin
        if (fill_watch_take) fill_taken_q <= 1'b1;
        if (!fill_watch_behind && (fill_delay_q != 3'd7)) fill_delay_q <= fill_delay_q + 3'd1;
        if (fill_watch_behind && (fill_behind_q != 3'd7)) fill_behind_q <= fill_behind_q + 3'd1;
      end
    end else if (fill_watch_start) begin
      fill_watch_q      <= 1'b1;
      fill_taken_q      <= 1'b0;
      fill_watch_slot_q <= fill_slot;
      fill_delay_q      <= 3'd1;
      fill_behind_q     <= 3'd0;
    end
  end

  // Count the cycles since each slot last handed over a miss, up to FILL_GAP_MIN
  // The network and the slice take at least 7 cycles from the handover of a miss to its fill at
  // the L1 (network 1, slice P0 to its response register 4, fill buffer and L1 fill register 2).
  // The check lets a fill come 6 cycles after its miss at the earliest, which is enough to keep
  // a slot whose fill took the compare port from filling again before the watched fill.
  localparam [2:0] FILL_GAP_MIN = 3'd5;
  reg [2:0] fill_gap_q[0:NSLOT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NSLOT; i = i + 1) fill_gap_q[i] <= FILL_GAP_MIN;
    end else begin
      for (i = 0; i < NSLOT; i = i + 1) begin
        if (miss_fire && (miss_slot == i)) fill_gap_q[i] <= 3'd0;
        else if (fill_gap_q[i] != FILL_GAP_MIN) fill_gap_q[i] <= fill_gap_q[i] + 3'd1;
      end
    end
  end

  always @(*) begin
`ifdef BSW_CHECK_ANSWER
    if (rst_n) begin
      if (fill_watch_start || fill_watch_q) assume (rsp_ready && !fence_valid);
      if (fill_valid) assume (fill_gap_q[fill_slot] == FILL_GAP_MIN);
      assert (!fill_watch_q || (fill_delay_q <= 3'd3));

      // Each lower-numbered slot takes the port at most twice: its fill and its own answer
      assert (!fill_watch_q || (fill_behind_q <= {fill_watch_slot_q, 1'b0}));
    end
`endif
  end

  // Pipeline lemmas that make the fill answer check inductive
  // Until the watched fill takes the compare port it waits in its buffer with the fence queue
  // empty and room in the response buffer. It then spends one cycle in the second stage and is
  // presented at the head of the response buffer in the next.
  wire [BSW_SLOT_W-1:0] watch_slot = fill_watch_slot_q;

  always @(*) begin
`ifdef BSW_CHECK_ANSWER_LEMMA
    if (rst_n && fill_watch_q) begin
      assert (fq_count == 3'd0);
      if (fill_delay_q <= 3'd2) begin
        assert (sl_busy[watch_slot]);
        assert (sl_req[watch_slot][BSW_L1_RQ_ID_LSB+:BSW_REQ_ID_W] == watch_id);
      end
      if (!fill_taken_q) begin
        assert (fill_delay_q == 3'd1);
        assert (fb_valid[watch_slot]);
        assert (fb_msg[watch_slot][BSW_FILL_KIND_LSB+:2] != BSW_FILL_RETRY);
        assert ({1'b0, rsp_count} + {2'd0, answers_s1} <= 3'd2);
      end else if (fill_delay_q == 3'd2) begin
        assert ((kind_s1 == BSW_L1_OP_FILL) && (slot_s1 == watch_slot));
        assert (rsp_count <= 2'd1);
      end else begin
        assert (fill_delay_q == 3'd3);
        assert (rsp_valid && (rsp_id == watch_id));
      end
    end
`endif
  end

  // Request lemmas that make the answer check inductive

  always @(*) begin
`ifdef BSW_CHECK_REQ_LEMMA
    if (rst_n) begin
      assert (id_copies == {3'd0, id_open_q});
      assert ({1'b0, rsp_count} + {2'd0, answers_s1} <= 3'd3);
      assert (!rp_valid[1] || rp_valid[0]);
      assert (!(rp_valid[0] && (kind_s1 == BSW_L1_OP_LOOKUP)) || !rp_valid[1]);
    end
`endif
  end

  // Phase and stamp lemmas that make the miss port rules inductive
  // Every busy, sent slot is in exactly one phase. A stamp that the L1 holds trails the last fence
  // received by at most BSW_AGE_LIMIT + 4 fences while the aged flag is low, and by one more for each cycle of
  // the two that the hold takes to close the broadcast.
  reg aged_prev_q;
  reg aged_past_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_prev_q <= 1'b0;
      aged_past_q <= 1'b0;
    end else begin
      aged_prev_q <= aged;
      aged_past_q <= aged_prev_q;
    end
  end

  wire [BSW_SEQ_W-1:0] stamp_limit = !aged ? LIMIT_OPEN : !aged_prev_q ? LIMIT_OPEN + 1'b1 :
      !aged_past_q ? LIMIT_OPEN + 2'd2 : LIMIT_OPEN + 2'd3;

  function automatic stamp_fresh(input [BSW_SEQ_W-1:0] stamp);
    reg [BSW_SEQ_W-1:0] applied_behind;
    reg [BSW_SEQ_W-1:0] received_behind;
    begin
      applied_behind = fc_count - stamp;
      received_behind = fence_seq_q - stamp;
      stamp_fresh = (applied_behind <= received_behind) && (received_behind <= stamp_limit);
    end
  endfunction

  // Fold VA bits 49:21 into the home slice
  localparam GROUP_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  function automatic [BSW_HOME_W-1:0] home_of(input [BSW_L1_RQ_W-1:0] req);
    integer b;
    begin
      home_of = {BSW_HOME_W{1'b0}};
      if (NUM_SLICES > 1) begin
        for (b = 21; b <= 49; b = b + 1) begin
          home_of[(b-21)%GROUP_W] = home_of[(b-21)%GROUP_W] ^ req[BSW_L1_RQ_VA_LSB+b];
        end
      end
    end
  endfunction

  function automatic req_homed(input [BSW_L1_RQ_W-1:0] req);
    req_homed = (req[BSW_L1_RQ_HOME_LSB+:BSW_HOME_W] == home_of(req));
  endfunction

  always @(*) begin
`ifdef BSW_CHECK_MISS_LEMMA
    if (rst_n) begin
      // Carried home slice of every held request
      if (kind_s1 == BSW_L1_OP_LOOKUP) assert (req_homed(req_s1));
      for (i = 0; i < NSLOT; i = i + 1) begin
        if (sl_busy[i]) assert (req_homed(sl_req[i]));
      end
      for (i = 0; i < 2; i = i + 1) begin
        if (rp_valid[i]) assert (req_homed(rp_req[i]));
      end

      assert (fq_wr_ptr == fq_rd_ptr + fq_count[1:0]);
      assert (aq_wr_ptr == aq_rd_ptr + aq_count[1:0]);
      assert (fq_count <= 3'd4 && aq_count <= 3'd4);
      assert ({1'b0, fence_open_q} == fence_held);
      assert (fence_held <= 4'd4);
      assert (fence_seq_q == fc_count + {{(BSW_SEQ_W - 3) {1'b0}}, fq_count});
      for (i = 0; i < 4; i = i + 1) begin
        if (i < fq_count) begin
          assert (fq_entry[fq_rd_ptr+i[1:0]][BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] ==
                  fc_count + i[BSW_SEQ_W-1:0] + 1'b1);
        end
      end
      assert ((kind_s1 != BSW_L1_OP_FILL) || sl_busy[slot_s1]);
      assert ((fb_valid & ~sl_busy) == {NSLOT{1'b0}});
      for (i = 0; i < NSLOT; i = i + 1) begin
        assert ({1'b0, miss_valid && (miss_slot == i)} + {1'b0, slot_open[i]} +
                {1'b0, fb_valid[i]} + {1'b0, (kind_s1 == BSW_L1_OP_FILL) && (slot_s1 == i)} ==
                {1'b0, sl_busy[i] && sl_sent[i]});
        if (sl_busy[i]) assert (stamp_fresh(sl_seq[i]));
        if (slot_open[i]) assert (slot_open_seq[i*BSW_SEQ_W+:BSW_SEQ_W] == sl_seq[i]);
      end
      for (i = 0; i < 2; i = i + 1) begin
        if (rp_valid[i]) assert (stamp_fresh(rp_seq[i]));
      end
      if (miss_valid) assert (stamp_fresh(miss_msg[BSW_MISS_SEQ_LSB+:BSW_SEQ_W]));
      if (miss_valid) assert (miss_msg[BSW_MISS_SEQ_LSB+:BSW_SEQ_W] == sl_seq[miss_slot]);
    end
`endif
  end

  // Reach the guarded behaviours
  reg fence_cleared_q;
  reg watch_old_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_cleared_q  <= 1'b0;
      watch_old_seen_q <= 1'b0;
    end else begin
      if (cover_young_q != {ENTRIES{1'b0}}) fence_cleared_q <= 1'b1;
      if (watch_armed_q && (watch_old_q != 3'd0)) watch_old_seen_q <= 1'b1;
    end
  end

  wire covered_fill_taken = fo_take && fence_taken_q && request_before_watch(
      sl_seq[fo_slot]
  ) && fill_covered(
      fence_msg_q, fo_msg, fo_req, fo_ctx
  );

  always @(*) begin
`ifdef BSW_COVER_L1
    if (rst_n) begin
      cover (wr_en);
      cover (fq_take && fence_in_scope && (cover_now != {ENTRIES{1'b0}}));
      cover (fence_ack && fence_cleared_q);
      cover (watch_acked_q && watch_old_seen_q);
      cover (stale_fill_q);
      cover (covered_fill_taken);
      cover (rsp_pop && (rsp_id == watch_id) && id_open_q);
      cover (req_fire && (req_id == watch_id) && id_open_q);
    end
`endif
`ifdef BSW_COVER_ANSWER
    if (rst_n) begin
      cover (fill_watch_q && (fill_delay_q == 3'd3));
      cover (fill_watch_q && fill_taken_q && (fill_delay_q == 3'd2) && !fill_watch_end);
      cover (fill_watch_q && sl_resend[fill_watch_slot_q]);
      cover (fill_watch_q && (fill_behind_q == 3'd6));
    end
`endif
  end

endmodule

`default_nettype wire
