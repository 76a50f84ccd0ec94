// Miss status holding registers
`default_nettype none

module bsw_mshr #(
    parameter MSHR_ENTRIES = 16
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        mshr_look_valid,
    input  wire [      BSW_MISS_W-1:0] mshr_look_msg,
    input  wire                        mshr_alloc_valid,
    output wire                        mshr_alloc_ready,
    output wire [BSW_MSHR_COUNT_W-1:0] mshr_free_count,
    output wire                        mshr_fill_valid,
    input  wire                        mshr_fill_ready,
    output wire [      BSW_FILL_W-1:0] mshr_fill_msg,
    output wire [      BSW_MISS_W-1:0] mshr_fill_miss,
    output wire                        mshr_rsp_valid,
    input  wire                        mshr_rsp_ready,
    output wire [      BSW_FILL_W-1:0] mshr_rsp_msg,
    output wire                        walk_req_valid,
    input  wire                        walk_req_ready,
    output wire [      BSW_WREQ_W-1:0] walk_req_msg,
    input  wire                        walk_rsp_valid,
    output wire                        walk_rsp_ready,
    input  wire [      BSW_WRSP_W-1:0] walk_rsp_msg,
    input  wire                        sf_finish_valid,
    input  wire [      BSW_FMSG_W-1:0] sf_msg,
    input  wire [       BSW_SEQ_W-1:0] sf_seq,
    output wire                        mshr_aged
);

  `include "bsw_defs.vh"

  localparam N = MSHR_ENTRIES;
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam ATTR_W = BSW_MISS_S1_MODE_LSB - BSW_MISS_ACC_LSB;
  localparam [2:0] S_FREE = 3'd0;
  localparam [2:0] S_HOLD = 3'd1;
  localparam [2:0] S_WALK = 3'd2;
  localparam [2:0] S_JOIN = 3'd3;
  localparam [2:0] S_ANSWER = 3'd4;
  localparam [2:0] S_RETRY = 3'd5;
  localparam [2:0] S_DOOM = 3'd6;

  // Coalescing key: page and every context field that changes the walk
  function automatic same_walk;
    input [BSW_MISS_W-1:0] a;
    input [BSW_MISS_W-1:0] b;
    begin
      same_walk = (a[BSW_MISS_VPN_LSB+:BSW_VPN_W] == b[BSW_MISS_VPN_LSB+:BSW_VPN_W]) &&
          (a[BSW_MISS_VIRT_BIT] == b[BSW_MISS_VIRT_BIT]) &&
          (a[BSW_MISS_S1_MODE_LSB+:BSW_MISS_SPACE_LSB+BSW_SPACE_W-BSW_MISS_S1_MODE_LSB] ==
           b[BSW_MISS_S1_MODE_LSB+:BSW_MISS_SPACE_LSB+BSW_SPACE_W-BSW_MISS_S1_MODE_LSB]);
    end
  endfunction


  // Keep the lowest set bit, through a prefix OR of log depth
  function automatic [N-1:0] lowest;
    input [N-1:0] vec;
    reg [N-1:0] below;
    integer step;
    begin
      below = vec;
      for (step = 1; step < N; step = step * 2) below = below | (below << step);
      lowest = vec & ~(below << 1);
    end
  endfunction

  function automatic [IDX_W-1:0] encode;
    input [N-1:0] onehot;
    integer k;
    begin
      encode = {IDX_W{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        if (onehot[k]) encode = encode | k[IDX_W-1:0];
      end
    end
  endfunction

  // Entry state
  reg  [           2:0] ent_state [0:N-1];
  reg  [     IDX_W-1:0] ent_leader[0:N-1];
  reg  [BSW_MISS_W-1:0] ent_miss  [0:N-1];
  reg  [         N-1:0] free_ptr;

  wire [         N-1:0] is_free;
  wire [         N-1:0] is_hold;
  wire [         N-1:0] is_lead;
  wire [         N-1:0] is_retry;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_state
      assign is_free[g]  = (ent_state[g] == S_FREE);
      assign is_hold[g]  = (ent_state[g] == S_HOLD);
      assign is_lead[g]  = (ent_state[g] == S_HOLD) || (ent_state[g] == S_WALK);
      assign is_retry[g] = (ent_state[g] == S_RETRY);
    end
  endgenerate

  // Register the P1 miss at the boundary
  // The L2 sends the miss a stage early, and the compare runs from this copy in P2. A compare
  // straight from the port carries the input budget and the hold buffers that a unit layout puts
  // on the port, which is more than a cycle.
  reg                  look_valid_p2;
  reg [BSW_MISS_W-1:0] look_msg_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_p2 <= 1'b0;
    end else begin
      look_valid_p2 <= mshr_look_valid;
    end
  end

  always @(posedge clk) begin
    if (mshr_look_valid) look_msg_p2 <= mshr_look_msg;
  end

  // Register the fence at the boundary
  // The MSHR judges a finish in the cycle after it, together with the walk engines, so that no
  // abandon compare starts at an input port.
  reg                  sf_finish_q;
  reg [BSW_FMSG_W-1:0] sf_msg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_finish_q <= 1'b0;
      sf_msg_q    <= {BSW_FMSG_W{1'b0}};
    end else begin
      sf_finish_q <= sf_finish_valid;
      sf_msg_q    <= sf_msg;
    end
  end

  // P2 compare against the leaders and the op now in P3
  reg  [BSW_MISS_W-1:0] p3_msg;
  reg  [         N-1:0] p3_match;
  reg                   p3_match_prev;
  reg                   prev_alloc;
  reg  [     IDX_W-1:0] prev_leader;
  wire [         N-1:0] look_match;

  generate
    for (g = 0; g < N; g = g + 1) begin : g_match
      assign look_match[g] = is_lead[g] && same_walk(ent_miss[g], look_msg_p2);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_match <= {N{1'b0}};
      p3_match_prev <= 1'b0;
    end else begin
      p3_match <= look_valid_p2 ? look_match : {N{1'b0}};
      p3_match_prev <= look_valid_p2 && same_walk(p3_msg, look_msg_p2);
    end
  end

  always @(posedge clk) begin
    if (look_valid_p2) p3_msg <= look_msg_p2;
  end

  // Walk result capture
  reg                   eng_busy;
  reg  [         N-1:0] eng_mask;
  reg  [     IDX_W-1:0] eng_leader;
  reg  [BSW_FILL_W-1:0] eng_result;
  reg  [    ATTR_W-1:0] eng_lead_attr;
  wire [     IDX_W-1:0] rsp_index = walk_rsp_msg[BSW_WRSP_MSHR_LSB+:IDX_W];
  wire [BSW_FILL_W-1:0] rsp_fill = walk_rsp_msg[BSW_WRSP_FILL_LSB+:BSW_FILL_W];
  wire                  rsp_take = walk_rsp_valid && !eng_busy && mshr_fill_ready;
  wire [         N-1:0] rsp_waiters;

  generate
    for (g = 0; g < N; g = g + 1) begin : g_waiters
      assign rsp_waiters[g] = (rsp_index == g) ||
                              ((ent_state[g] == S_JOIN) && (ent_leader[g] == rsp_index));
    end
  endgenerate

  assign walk_rsp_ready = !eng_busy && mshr_fill_ready;

  // Fence judgment of entries that have no walk yet
  localparam [BSW_FMSG_W-1:0] ADDR_FLAG = {{(BSW_FMSG_W - 1) {1'b0}}, 1'b1} << BSW_FMSG_USE_ADDR_BIT;
  wire [BSW_FMSG_W-1:0] fence_context = sf_msg_q & ~ADDR_FLAG;
  wire [N-1:0] fence_reach;
  wire [N-1:0] fence_cover;
  wire [N-1:0] abandon;
  wire [N-1:0] doom;
  reg [N-1:0] shown_finish_q;
  reg [IDX_W-1:0] shown_index_q;

  generate
    for (g = 0; g < N; g = g + 1) begin : g_judge
      // Compare the context only, with the address flag cleared
      bsw_l2_cover_miss u_cover (
          .cov_fence(fence_context),
          .cov_virt (ent_miss[g][BSW_MISS_VIRT_BIT]),
          .cov_vmid (ent_miss[g][BSW_MISS_VMID_LSB+:BSW_VMID_W]),
          .cov_asid (ent_miss[g][BSW_MISS_ASID_LSB+:BSW_ASID_W]),
          .cov_hit  (fence_reach[g])
      );
      assign fence_cover[g] = fence_reach[g] && !sf_msg_q[BSW_FMSG_USE_ADDR_BIT];
      assign abandon[g] = sf_finish_q && fence_cover[g] &&
                          (is_hold[g] || ((ent_state[g] == S_JOIN) && is_hold[ent_leader[g]]));

      // The walk unit abandons this walk too, so later misses must not join it
      assign doom[g] = (ent_state[g] == S_WALK) &&
                       ((sf_finish_q && fence_cover[g]) || (shown_finish_q[g] && (shown_index_q == g)));
    end
  endgenerate

  // No fence judges a result that waits in the walk unit's output register, so a finish of any
  // fence form of its context marks its entry, whatever the fence's address. The mark is set a
  // cycle late from flops, which keeps it off the index bits that select the fill's miss. A miss
  // stamped with the fence reaches P3 two cycles after the judgement at the earliest, when the
  // mark is in the entry state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_finish_q <= {N{1'b0}};
    end else begin
      shown_finish_q <= (sf_finish_q && walk_rsp_valid) ? fence_reach : {N{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (walk_rsp_valid) shown_index_q <= rsp_index;
  end

  // P3 allocation: join a leader still walking, else lead a new walk
  wire [N-1:0] match_live = p3_match & is_lead;
  wire [IDX_W-1:0] match_leader = encode(lowest(match_live));
  wire use_prev = p3_match_prev && prev_alloc && is_lead[prev_leader];
  wire [IDX_W-1:0] join_leader = use_prev ? prev_leader : match_leader;
  wire join_ok = (use_prev || |match_live) && !(rsp_take && (rsp_index == join_leader));
  wire alloc = mshr_alloc_valid && |free_ptr;
  wire [IDX_W-1:0] alloc_index = encode(free_ptr);

  assign mshr_alloc_ready = |free_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_alloc  <= 1'b0;
      prev_leader <= {IDX_W{1'b0}};
    end else begin
      prev_alloc  <= alloc;
      prev_leader <= join_ok ? join_leader : alloc_index;
    end
  end

  // Engine: answer one waiter per cycle
  wire [N-1:0] eng_pick = lowest(eng_mask);
  wire [IDX_W-1:0] eng_index = encode(eng_pick);
  wire [BSW_MISS_W-1:0] eng_miss = ent_miss[eng_index];
  wire [1:0] result_kind = eng_result[BSW_FILL_KIND_LSB+:2];
  wire eng_is_leader = (eng_index == eng_leader);
  wire same_access = (eng_miss[BSW_MISS_ACC_LSB+:ATTR_W] == eng_lead_attr);
  wire [1:0] eng_acc = eng_miss[BSW_MISS_ACC_LSB+:BSW_ACC_W];
  wire eng_virt = eng_miss[BSW_MISS_VIRT_BIT];
  wire chk_s1_deny;
  wire chk_s2_deny;
  wire chk_s1_update;
  wire chk_s2_update;
  wire chk_qualify;
  wire [4:0] chk_cause_page;
  wire [4:0] chk_cause_guest;
  wire [4:0] chk_cause_access;

  bsw_chk u_chk (
      .chk_acc         (eng_acc),
      .chk_priv        (eng_miss[BSW_MISS_PRIV_LSB+:BSW_PRIV_W]),
      .chk_virt        (eng_virt),
      .chk_sum         (eng_miss[BSW_MISS_SUM_BIT]),
      .chk_mxr         (eng_miss[BSW_MISS_MXR_BIT]),
      .chk_vsum        (eng_miss[BSW_MISS_VSUM_BIT]),
      .chk_vmxr        (eng_miss[BSW_MISS_VMXR_BIT]),
      .chk_hlvx        (eng_miss[BSW_MISS_HLVX_BIT]),
      .chk_s1_on       (eng_miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE),
      .chk_s2_on       (eng_virt && (eng_miss[BSW_MISS_S2_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE)),
      .chk_s1_adue     (eng_miss[BSW_MISS_S1_ADUE_BIT]),
      .chk_s2_adue     (eng_miss[BSW_MISS_S2_ADUE_BIT]),
      .chk_s1_r        (eng_result[BSW_FILL_S1_R_BIT]),
      .chk_s1_w        (eng_result[BSW_FILL_S1_W_BIT]),
      .chk_s1_x        (eng_result[BSW_FILL_S1_X_BIT]),
      .chk_s1_u        (eng_result[BSW_FILL_S1_U_BIT]),
      .chk_s1_a        (eng_result[BSW_FILL_S1_A_BIT]),
      .chk_s1_d        (eng_result[BSW_FILL_S1_D_BIT]),
      .chk_s2_r        (eng_result[BSW_FILL_S2_R_BIT]),
      .chk_s2_w        (eng_result[BSW_FILL_S2_W_BIT]),
      .chk_s2_x        (eng_result[BSW_FILL_S2_X_BIT]),
      .chk_s2_u        (1'b1),
      .chk_s2_a        (1'b1),
      .chk_s2_d        (eng_result[BSW_FILL_S2_D_BIT]),
      .chk_s1_deny     (chk_s1_deny),
      .chk_s2_deny     (chk_s2_deny),
      .chk_s1_update   (chk_s1_update),
      .chk_s2_update   (chk_s2_update),
      .chk_qualify     (chk_qualify),
      .chk_cause_page  (chk_cause_page),
      .chk_cause_guest (chk_cause_guest),
      .chk_cause_access(chk_cause_access)
  );

  // A waiter the result does not serve walks again
  reg eng_rewalk;
  reg [BSW_FILL_W-1:0] eng_answer;
  always @(*) begin
    eng_rewalk = 1'b0;
    eng_answer = eng_result;
    eng_answer[BSW_FILL_ID_LSB+:BSW_MISS_ID_W] = eng_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
    if (!eng_is_leader) begin
      if (result_kind == BSW_FILL_ENTRY) begin
        if (chk_s1_deny) begin
          eng_answer = {BSW_FILL_W{1'b0}};
          eng_answer[BSW_FILL_ID_LSB+:BSW_MISS_ID_W] = eng_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
          eng_answer[BSW_FILL_KIND_LSB+:2] = BSW_FILL_FAULT;
          eng_answer[BSW_FILL_CAUSE_LSB+:BSW_CAUSE_W] = chk_cause_page;
          eng_answer[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] = eng_result[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
        end else if (!chk_qualify) begin
          eng_rewalk = 1'b1;
        end
      end else if (result_kind == BSW_FILL_FAULT) begin
        eng_rewalk = !same_access;
      end
    end
  end

  // Output register, engine first, then abandoned entries
  reg out_valid;
  reg [BSW_FILL_W-1:0] out_msg;
  wire out_free = !out_valid || mshr_rsp_ready;
  wire eng_answers = eng_busy && !eng_rewalk && out_free;
  wire eng_steps = eng_busy && (eng_rewalk || out_free);
  wire [N-1:0] retry_pick = lowest(is_retry);
  wire [IDX_W-1:0] retry_index = encode(retry_pick);
  wire retry_answers = out_free && !eng_answers && |is_retry;
  reg [BSW_FILL_W-1:0] retry_msg;
  always @(*) begin
    retry_msg = {BSW_FILL_W{1'b0}};
    retry_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W] =
        ent_miss[retry_index][BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
    retry_msg[BSW_FILL_KIND_LSB+:2] = BSW_FILL_RETRY;
    retry_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] = sf_seq;
  end

  assign mshr_rsp_valid = out_valid;
  assign mshr_rsp_msg   = out_msg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= eng_answers || retry_answers;
    end
  end

  always @(posedge clk) begin
    if (eng_answers) out_msg <= eng_answer;
    else if (retry_answers) out_msg <= retry_msg;
  end

  // Engine state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_busy   <= 1'b0;
      eng_mask   <= {N{1'b0}};
      eng_leader <= {IDX_W{1'b0}};
    end else if (rsp_take) begin
      eng_busy   <= 1'b1;
      eng_mask   <= rsp_waiters;
      eng_leader <= rsp_index;
    end else if (eng_steps) begin
      eng_mask <= eng_mask & ~eng_pick;
      eng_busy <= |(eng_mask & ~eng_pick);
    end
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      eng_result <= rsp_fill;
      eng_lead_attr <= ent_miss[rsp_index][BSW_MISS_ACC_LSB+:ATTR_W];
    end
  end

  // Flag a result or answer BSW_AGE_LIMIT or more fences behind the finished count
  wire [BSW_SEQ_W-1:0] eng_behind = sf_seq - eng_result[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] out_behind = sf_seq - out_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire eng_aged = eng_busy && !eng_behind[BSW_SEQ_W-1] && (eng_behind >= BSW_AGE_LIMIT);
  wire out_aged = out_valid && !out_behind[BSW_SEQ_W-1] && (out_behind >= BSW_AGE_LIMIT);
  reg aged_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_q <= 1'b0;
    end else begin
      aged_q <= eng_aged || out_aged;
    end
  end

  assign mshr_aged = aged_q;

  // Register installable results for the L2
  // A result is taken only while the fill queue has room and nothing else pushes into it, so the
  // queue still has room in the next cycle and the register is emptied there. The hold term
  // keeps the handshake correct on its own.
  wire rsp_install = rsp_take && (rsp_fill[BSW_FILL_KIND_LSB+:2] == BSW_FILL_ENTRY) &&
                     !rsp_fill[BSW_FILL_NOCACHE_BIT];
  reg fill_valid_q;
  reg [BSW_FILL_W-1:0] fill_msg_q;
  reg [BSW_MISS_W-1:0] fill_miss_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= rsp_install || (fill_valid_q && !mshr_fill_ready);
    end
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      fill_msg_q  <= rsp_fill;
      fill_miss_q <= ent_miss[rsp_index];
    end
  end

  assign mshr_fill_valid = fill_valid_q;
  assign mshr_fill_msg   = fill_msg_q;
  assign mshr_fill_miss  = fill_miss_q;

  // Walk requests, withheld while a finish is judged
  // The held grant is kept one-hot beside its index, so walk_req_valid needs no index decode.
  reg issue_valid;
  reg [IDX_W-1:0] issue_index;
  reg [N-1:0] issue_onehot;
  reg [BSW_MISS_W-1:0] issue_miss;
  wire issue_live = issue_valid && |(issue_onehot & is_hold);
  wire issue_fire = issue_live && walk_req_ready;
  wire [N-1:0] hold_req = is_hold & ~(issue_live ? issue_onehot : {N{1'b0}});
  wire [N-1:0] hold_grant;
  wire issue_load = (!issue_live || issue_fire) && !sf_finish_q;

  bsw_rr_arb #(
      .N(N)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (hold_req),
      .grant  (hold_grant),
      .advance(issue_load)
  );

  assign walk_req_valid = issue_live;
  /* verilator lint_off UNUSEDSIGNAL */  // the index field is wider than a reduced MSHR needs
  wire [BSW_WREQ_MSHR_W+IDX_W-1:0] issue_wide = {{BSW_WREQ_MSHR_W{1'b0}}, issue_index};
  /* verilator lint_on UNUSEDSIGNAL */
  assign walk_req_msg = {issue_miss, issue_wide[BSW_WREQ_MSHR_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid  <= 1'b0;
      issue_index  <= {IDX_W{1'b0}};
      issue_onehot <= {N{1'b0}};
    end else if (issue_load) begin
      issue_valid  <= |hold_req;
      issue_index  <= encode(hold_grant);
      issue_onehot <= hold_grant;
    end else if (!issue_live) begin
      issue_valid <= 1'b0;
    end
  end

  // Keep the miss of the presented request
  // The request is loaded again or dropped in the first cycle in which its entry is out of HOLD,
  // and a held entry's miss does not change, so this copy equals ent_miss[issue_index] while the
  // request is presented. It keeps the entry select off walk_req_msg.
  always @(posedge clk) begin
    if (issue_load) issue_miss <= ent_miss[encode(hold_grant)];
  end

  // Count free entries, of which at most one is taken and one freed per cycle
  localparam [BSW_MSHR_COUNT_W-1:0] ALL_FREE = N;
  reg  [BSW_MSHR_COUNT_W-1:0] free_count;
  wire                        entry_freed = eng_answers || retry_answers;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_count <= ALL_FREE;
    else if (entry_freed && !alloc) free_count <= free_count + 1'b1;
    else if (alloc && !entry_freed) free_count <= free_count - 1'b1;
  end

  assign mshr_free_count = free_count;

  // Next state of every entry
  reg [  2:0] state_next[0:N-1];
  reg [N-1:0] free_next;
  always @(*) begin : next_state
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      state_next[i] = ent_state[i];
      if (abandon[i]) state_next[i] = S_RETRY;
      if (doom[i]) state_next[i] = S_DOOM;
      if (issue_fire && issue_onehot[i]) state_next[i] = S_WALK;
      if (rsp_take && rsp_waiters[i]) state_next[i] = S_ANSWER;
      if (eng_steps && eng_pick[i]) state_next[i] = eng_rewalk ? S_HOLD : S_FREE;
      if (retry_answers && retry_pick[i]) state_next[i] = S_FREE;
      if (alloc && free_ptr[i]) begin
        if (!join_ok) state_next[i] = S_HOLD;
        else if (abandon[join_leader]) state_next[i] = S_RETRY;
        else state_next[i] = S_JOIN;
      end
      free_next[i] = (state_next[i] == S_FREE);
    end
  end

  always @(posedge clk or negedge rst_n) begin : update_state
    integer i;
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) begin
        ent_state[i]  <= S_FREE;
        ent_leader[i] <= {IDX_W{1'b0}};
      end
      free_ptr <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        ent_state[i] <= state_next[i];
        if (alloc && free_ptr[i]) ent_leader[i] <= join_ok ? join_leader : i[IDX_W-1:0];
        if (eng_steps && eng_pick[i] && eng_rewalk) ent_leader[i] <= i[IDX_W-1:0];
      end
      free_ptr <= lowest(free_next);
    end
  end

  // Write the P3 miss into the entry the free pointer names, whether or not it is allocated
  // No free entry's miss is read, and leaving mshr_alloc_valid off the write enables keeps that
  // late P3 input off the enable tree of every miss flop.
  always @(posedge clk) begin : write_miss
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      if (free_ptr[i]) ent_miss[i] <= p3_msg;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // outputs of the shared check the MSHR does not use
  wire unused_signals = &{1'b0, walk_rsp_msg[BSW_WRSP_MSHR_LSB+:BSW_WREQ_MSHR_W], chk_s2_deny, chk_s1_update, chk_s2_update,
                          chk_cause_guest, chk_cause_access, is_free};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

`default_nettype wire
