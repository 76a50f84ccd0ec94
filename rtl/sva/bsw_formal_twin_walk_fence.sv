// Walk unit fence twin checks
`default_nettype none

module bsw_formal_twin_walk_fence #(
    parameter NUM_WALK = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           walk_req_valid,
    input logic                           walk_req_ready,
    input logic [         BSW_WREQ_W-1:0] walk_req_msg,
    input logic                           walk_rsp_valid,
    input logic                           walk_rsp_ready,
    input logic [         BSW_WRSP_W-1:0] walk_rsp_msg,
    input logic                           sf_start_valid,
    input logic                           sf_finish_valid,
    input logic [         BSW_FMSG_W-1:0] sf_msg,
    input logic [          BSW_SEQ_W-1:0] sf_seq,
    input logic                           pwc_install_valid,
    input logic                           pwc_gnode_install_valid,
    input logic                           pwc_gleaf_install_valid,
    input logic [           NUM_WALK-1:0] eng_idle,
    input logic [NUM_WALK*BSW_WRSP_W-1:0] eng_rsp_msg,
    input logic [           NUM_WALK-1:0] eng_install_valid,
    input logic                           rsp_load,
    input logic [           NUM_WALK-1:0] rsp_grant,
    input logic [           NUM_WALK-1:0] disp_onehot,
    input logic [           NUM_WALK-1:0] mem_req_valid,
    input logic [           NUM_WALK-1:0] mem_req_ready
);

  `include "bsw_defs.vh"

  localparam SEQ_LSB = BSW_WRSP_FILL_LSB + BSW_FILL_SEQ_LSB;
  localparam KIND_LSB = BSW_WRSP_FILL_LSB + BSW_FILL_KIND_LSB;
  localparam NOCACHE_BIT = BSW_WRSP_FILL_LSB + BSW_FILL_NOCACHE_BIT;
  localparam VS_SIZE_LSB = BSW_WRSP_FILL_LSB + BSW_FILL_VS_SIZE_LSB;
  localparam GLOBAL_BIT = BSW_WRSP_FILL_LSB + BSW_FILL_S1_G_BIT;

  wire [BSW_SEQ_W-1:0] sf_msg_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
  wire                 fence_asid = sf_msg[BSW_FMSG_USE_ASID_BIT];
  wire                 disp_fire = walk_req_valid && walk_req_ready;

  // Judge a walk by a fence without an address, from the request alone
  // A fence with an ASID leaves global translations, so it is judged here without the G bit, and
  // a walk that is global when such a fence starts, or becomes global later, is left out for it.
  function automatic logic whole_cover(input logic [BSW_FMSG_W-1:0] fence,
                                       input logic [BSW_MISS_W-1:0] miss);
    logic virt;
    logic s1_on;
    logic same_vmid;
    logic same_asid;
    virt = miss[BSW_MISS_VIRT_BIT];
    s1_on = miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE;
    same_vmid = fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == miss[BSW_MISS_VMID_LSB+:BSW_VMID_W];
    same_asid = fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == miss[BSW_MISS_ASID_LSB+:BSW_ASID_W];
    return !fence[BSW_FMSG_NOP_BIT] && !fence[BSW_FMSG_USE_ADDR_BIT] &&
        (!fence[BSW_FMSG_USE_ASID_BIT] || same_asid) && (fence[BSW_FMSG_VIRT_BIT] == virt) &&
        (!virt || (fence[BSW_FMSG_GSTAGE_BIT] ? (fence[BSW_FMSG_ALL_VMID_BIT] || same_vmid) :
                   (same_vmid && s1_on)));
  endfunction

  // Read the global flag of each engine
  // A bind port list cannot loop over the engines, so the flag is named upward from here.
  logic [NUM_WALK-1:0] eng_global;

  for (genvar e = 0; e < NUM_WALK; e++) begin : g_global
    assign eng_global[e] = g_engine[e].u_engine.eng_global;
  end

  // Follow the marks of every fence on every engine
  // Every fence is watched. A mark of a fence without an ASID always counts. A mark of a fence
  // with an ASID counts until the walk is seen global, which exempts it as in the proof. Two
  // counted marks leave no stamp that meets both, so such a walk must answer RETRY.
  logic [BSW_MISS_W-1:0] miss_q      [NUM_WALK];
  logic [           1:0] plain_count [NUM_WALK];
  logic [ BSW_SEQ_W-1:0] plain_seq   [NUM_WALK];
  logic [           1:0] asid_count  [NUM_WALK];
  logic [ BSW_SEQ_W-1:0] asid_seq    [NUM_WALK];

  logic [  NUM_WALK-1:0] mark_now;
  logic [           1:0] before_count[NUM_WALK];
  logic [ BSW_SEQ_W-1:0] before_seq  [NUM_WALK];
  logic [           1:0] total_count [NUM_WALK];
  logic [ BSW_SEQ_W-1:0] total_seq   [NUM_WALK];

  function automatic logic [1:0] add_mark(input logic [1:0] count, input logic mark);
    return (count == 2'd2) ? 2'd2 : count + 2'(mark);
  endfunction

  always_comb begin
    for (int e = 0; e < NUM_WALK; e++) begin
      logic [1:0] asid_live;
      mark_now[e] = sf_start_valid && !eng_idle[e] && whole_cover(sf_msg, miss_q[e]) &&
          !(fence_asid && eng_global[e]);
      asid_live = eng_global[e] ? 2'd0 : asid_count[e];
      before_count[e] = ({1'b0, plain_count[e]} + {1'b0, asid_live} > 3'd2) ? 2'd2 :
          plain_count[e] + asid_live;
      before_seq[e] = (plain_count[e] != 2'd0) ? plain_seq[e] : asid_seq[e];
      total_count[e] = add_mark(before_count[e], mark_now[e]);
      total_seq[e] = (before_count[e] != 2'd0) ? before_seq[e] : sf_msg_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_WALK; e++) begin
        miss_q[e]      <= '0;
        plain_count[e] <= 2'd0;
        plain_seq[e]   <= '0;
        asid_count[e]  <= 2'd0;
        asid_seq[e]    <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_WALK; e++) begin
        if (disp_fire && disp_onehot[e]) begin
          miss_q[e]      <= walk_req_msg[BSW_WREQ_MISS_LSB+:BSW_MISS_W];
          plain_count[e] <= 2'd0;
          asid_count[e]  <= 2'd0;
        end else if (rsp_load && rsp_grant[e]) begin
          plain_count[e] <= 2'd0;
          asid_count[e]  <= 2'd0;
        end else begin
          plain_count[e] <= add_mark(plain_count[e], mark_now[e] && !fence_asid);
          if ((plain_count[e] == 2'd0) && mark_now[e] && !fence_asid) plain_seq[e] <= sf_msg_seq;
          if (eng_global[e]) begin
            asid_count[e] <= 2'd0;
          end else begin
            asid_count[e] <= add_mark(asid_count[e], mark_now[e] && fence_asid);
            if ((asid_count[e] == 2'd0) && mark_now[e] && fence_asid) asid_seq[e] <= sf_msg_seq;
          end
        end
      end
    end
  end

  // Carry the marks of the loaded walk with the output register
  logic [          1:0] grant_count;
  logic [BSW_SEQ_W-1:0] grant_seq;
  logic                 grant_found;
  logic                 install_marked;

  always_comb begin
    grant_count = 2'd0;
    grant_seq   = '0;
    grant_found = 1'b0;
    for (int e = 0; e < NUM_WALK; e++) begin
      if (rsp_grant[e]) begin
        grant_count = total_count[e];
        grant_seq   = total_seq[e];
        grant_found = before_count[e] != 2'd0;
      end
    end
    install_marked = 1'b0;
    for (int e = NUM_WALK - 1; e >= 0; e--) begin
      if (eng_install_valid[e]) install_marked = total_count[e] != 2'd0;
    end
  end

  logic [           1:0] out_count;
  logic [ BSW_SEQ_W-1:0] out_mark_seq;
  logic                  out_found;
  logic                  install_marked_q;
  logic                  loaded_q;
  logic [ BSW_SEQ_W-1:0] load_seq_q;
  logic                  held_q;
  logic [BSW_WRSP_W-1:0] held_msg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count        <= 2'd0;
      out_mark_seq     <= '0;
      out_found        <= 1'b0;
      install_marked_q <= 1'b0;
      loaded_q         <= 1'b0;
      load_seq_q       <= '0;
      held_q           <= 1'b0;
      held_msg_q       <= '0;
    end else begin
      if (rsp_load) begin
        out_count    <= grant_count;
        out_mark_seq <= grant_seq;
        out_found    <= grant_found;
      end else if (walk_rsp_ready) begin
        out_count <= 2'd0;
        out_found <= 1'b0;
      end
      install_marked_q <= install_marked;
      loaded_q         <= rsp_load;
      load_seq_q       <= sf_seq;
      held_q           <= walk_rsp_valid && !walk_rsp_ready;
      held_msg_q       <= walk_rsp_msg;
    end
  end

  wire [BSW_SEQ_W-1:0] out_seq = walk_rsp_msg[SEQ_LSB+:BSW_SEQ_W];
  wire out_answer = walk_rsp_valid && (walk_rsp_msg[KIND_LSB+:2] != BSW_FILL_RETRY);

  // Judge a walk by a VS-stage or single-stage fence with an address, from the request alone
  function automatic logic addr_cover(input logic [BSW_FMSG_W-1:0] fence,
                                      input logic [BSW_MISS_W-1:0] miss);
    logic virt;
    logic s1_on;
    logic same_vmid;
    logic same_asid;
    virt = miss[BSW_MISS_VIRT_BIT];
    s1_on = miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE;
    same_vmid = fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == miss[BSW_MISS_VMID_LSB+:BSW_VMID_W];
    same_asid = fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == miss[BSW_MISS_ASID_LSB+:BSW_ASID_W];
    return !fence[BSW_FMSG_NOP_BIT] && fence[BSW_FMSG_USE_ADDR_BIT] &&
        !fence[BSW_FMSG_GSTAGE_BIT] && (fence[BSW_FMSG_VIRT_BIT] == virt) &&
        (!virt || same_vmid) && s1_on && (!fence[BSW_FMSG_USE_ASID_BIT] || same_asid);
  endfunction

  function automatic logic page_hit(input logic [BSW_VPN_W-1:0] fence_vpn,
                                    input logic [BSW_VPN_W-1:0] vpn,
                                    input logic [BSW_SIZE_W-1:0] size);
    logic [BSW_VPN_W-1:0] mask;
    case (size)
      BSW_SIZE_4K: mask = {BSW_VPN_W{1'b1}};
      BSW_SIZE_64K: mask = {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
      BSW_SIZE_2M: mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
      BSW_SIZE_1G: mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
      default: mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
    endcase
    return ((fence_vpn ^ vpn) & mask) == '0;
  endfunction

  // Read the AtomicCompare loss of each engine
  logic [NUM_WALK-1:0] eng_ac_lost;

  for (genvar e = 0; e < NUM_WALK; e++) begin : g_lost
    assign eng_ac_lost[e] = g_engine[e].u_engine.eng_ac_lost;
  end

  // Mark a walk that has read memory when a fence with an address finishes
  // A walk keeps the last such fence that covered its context. A walk that loses its
  // AtomicCompare reads every PTE again after the finish, so its mark is cleared.
  logic                  finish_q;
  logic [BSW_FMSG_W-1:0] finish_msg_q;
  logic [  NUM_WALK-1:0] read_q;
  logic [  NUM_WALK-1:0] addr_mark_q;
  logic [BSW_FMSG_W-1:0] addr_fence_q [NUM_WALK];
  logic [  NUM_WALK-1:0] addr_now;

  always_comb begin
    for (int e = 0; e < NUM_WALK; e++) begin
      addr_now[e] = finish_q && !eng_idle[e] && read_q[e] && addr_cover(finish_msg_q, miss_q[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q     <= 1'b0;
      finish_msg_q <= '0;
      read_q       <= '0;
      addr_mark_q  <= '0;
      for (int e = 0; e < NUM_WALK; e++) addr_fence_q[e] <= '0;
    end else begin
      finish_q     <= sf_finish_valid;
      finish_msg_q <= sf_msg;
      for (int e = 0; e < NUM_WALK; e++) begin
        if (disp_fire && disp_onehot[e]) begin
          read_q[e]      <= 1'b0;
          addr_mark_q[e] <= 1'b0;
        end else begin
          if (mem_req_valid[e] && mem_req_ready[e]) read_q[e] <= 1'b1;
          if ((rsp_load && rsp_grant[e]) || eng_ac_lost[e]) addr_mark_q[e] <= 1'b0;
          else if (addr_now[e]) addr_mark_q[e] <= 1'b1;
        end
        if (addr_now[e]) addr_fence_q[e] <= finish_msg_q;
      end
    end
  end

  // Carry the address mark of the loaded walk with the output register
  logic                  out_addr_q;
  logic [BSW_FMSG_W-1:0] out_fence_q;
  logic [ BSW_VPN_W-1:0] out_vpn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_addr_q  <= 1'b0;
      out_fence_q <= '0;
      out_vpn_q   <= '0;
    end else if (rsp_load) begin
      out_addr_q <= 1'b0;
      for (int e = 0; e < NUM_WALK; e++) begin
        if (rsp_grant[e]) begin
          out_addr_q  <= addr_mark_q[e] || addr_now[e];
          out_fence_q <= addr_now[e] ? finish_msg_q : addr_fence_q[e];
          out_vpn_q   <= miss_q[e][BSW_MISS_VPN_LSB+:BSW_VPN_W];
        end
      end
    end else if (walk_rsp_ready) begin
      out_addr_q <= 1'b0;
    end
  end

  wire out_addr_hit = page_hit(
      out_fence_q[BSW_FMSG_VPN_LSB+:BSW_VPN_W], out_vpn_q, walk_rsp_msg[VS_SIZE_LSB+:BSW_SIZE_W]
  ) && !(out_fence_q[BSW_FMSG_USE_ASID_BIT] && walk_rsp_msg[GLOBAL_BIT]);

  // Check the engine stamps
  for (genvar e = 0; e < NUM_WALK; e++) begin : g_engine_stamp
    a_twin_walk_engine_stamp :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_idle[e] || sf_finish_valid ||
        (eng_rsp_msg[e*BSW_WRSP_W+SEQ_LSB+:BSW_SEQ_W] == sf_seq))
    else $error("bsw_walk: engine %0d stamp behind finished count %0d", e, sf_seq);
  end

  // Check the output register and the marked walks
  a_twin_walk_load_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk_rsp_valid && loaded_q) || (out_seq == load_seq_q))
  else $error("bsw_walk: result loaded with stamp %0d, finished count %0d", out_seq, load_seq_q);

  a_twin_walk_marked_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_answer || (out_count == 2'd0) ||
      ((out_count == 2'd1) && (out_seq == out_mark_seq - 1'b1)))
  else
    $error(
        "bsw_walk: walk covered by fence %0d (%0d marks) answered with stamp %0d",
        out_mark_seq,
        out_count,
        out_seq
    );

  a_twin_walk_marked_nocache :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_answer || !out_found || walk_rsp_msg[NOCACHE_BIT])
  else $error("bsw_walk: walk covered by a started fence answered without NOCACHE");

  a_twin_walk_marked_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pwc_install_valid || pwc_gnode_install_valid || pwc_gleaf_install_valid) ||
      !install_marked_q)
  else $error("bsw_walk: walk covered by a started fence wrote the walk caches");

  a_twin_walk_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !held_q || (walk_rsp_valid && (walk_rsp_msg == held_msg_q)))
  else $error("bsw_walk: waiting result dropped or changed");

  a_twin_walk_addr_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk_rsp_valid && out_addr_q && (walk_rsp_msg[KIND_LSB+:2] == BSW_FILL_ENTRY)) ||
      !out_addr_hit)
  else
    $error(
        "bsw_walk: walk that had read memory at the finish of fence %0d answered from its page",
        out_fence_q[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W]
    );

endmodule

`default_nettype wire
