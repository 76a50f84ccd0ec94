// Walk unit fence formal checks
`default_nettype none

module bsw_formal_walk_fence #(
    parameter NUM_WALK = 1
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           walk_req_valid,
    input wire                           walk_req_ready,
    input wire [         BSW_WREQ_W-1:0] walk_req_msg,
    input wire                           walk_rsp_valid,
    input wire                           walk_rsp_ready,
    input wire [         BSW_WRSP_W-1:0] walk_rsp_msg,
    input wire                           sf_start_valid,
    input wire                           sf_finish_valid,
    input wire [         BSW_FMSG_W-1:0] sf_msg,
    input wire [          BSW_SEQ_W-1:0] sf_seq,
    input wire                           pwc_install_valid,
    input wire                           pwc_gnode_install_valid,
    input wire                           pwc_gleaf_install_valid,
    input wire [           NUM_WALK-1:0] eng_idle,
    input wire [           NUM_WALK-1:0] eng_rsp_valid,
    input wire [NUM_WALK*BSW_WRSP_W-1:0] eng_rsp_msg,
    input wire                           rsp_load,
    input wire                           ins_found,
    input wire [         BSW_FMSG_W-1:0] sf_msg_q,
    input wire                           sf_start_q,
    input wire                           sf_finish_q,
    input wire [                    3:0] eng_state,
    input wire                           eng_virt,
    input wire [         BSW_VMID_W-1:0] eng_vmid,
    input wire [         BSW_MODE_W-1:0] eng_s1_mode,
    input wire [         BSW_ASID_W-1:0] eng_asid,
    input wire                           eng_global,
    input wire                           mem_req_valid,
    input wire                           mem_req_ready,
    input wire                           eng_in_lookup,
    input wire                           eng_vs_done,
    input wire [         BSW_SIZE_W-1:0] eng_vs_size,
    input wire [        BSW_LEVEL_W-1:0] eng_vs_level,
    input wire [          BSW_VPN_W-1:0] eng_vpn,
    input wire                           eng_phase_g,
    input wire                           eng_s1_on,
    input wire                           eng_s2_on,
    input wire                           walk_ac_lost,
    input wire                           eng_g_final,
    input wire [         BSW_SIZE_W-1:0] pte_size,
    input wire                           eng_g_write,
    input wire [                    1:0] ad_state
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  localparam SEQ_LSB = BSW_WRSP_FILL_LSB + BSW_FILL_SEQ_LSB;
  localparam KIND_LSB = BSW_WRSP_FILL_LSB + BSW_FILL_KIND_LSB;
  localparam NOCACHE_BIT = BSW_WRSP_FILL_LSB + BSW_FILL_NOCACHE_BIT;
  localparam VS_SIZE_LSB = BSW_WRSP_FILL_LSB + BSW_FILL_VS_SIZE_LSB;
  localparam GLOBAL_BIT = BSW_WRSP_FILL_LSB + BSW_FILL_S1_G_BIT;

  // The ghost marks below follow one engine
  generate
    if (NUM_WALK != 1) begin : g_one_engine
      bsw_formal_walk_fence_needs_one_engine u_engines ();
    end
  endgenerate

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Pick the watched fence
  wire [31:0] watch_value;
  bsw_formal_anyconst u_watch (.value(watch_value));
  wire [ BSW_SEQ_W-1:0] watch_seq = watch_value[BSW_SEQ_W-1:0];

  // Take the fence events under the sequencer contract, which slice_fence seq asserts
  wire                  fence_busy_q;
  wire                  fence_start_q;
  wire                  fence_finish_q;
  wire [BSW_FMSG_W-1:0] fence_msg_q;
  wire [ BSW_SEQ_W-1:0] finished_q;

  wire [ BSW_SEQ_W-1:0] sf_msg_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  bsw_contract_seq #(
      .SEQ_ASSERT(0)
  ) u_contract_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .sf_start_valid (sf_start_valid),
      .sf_finish_valid(sf_finish_valid),
      .sf_msg         (sf_msg),
      .sf_seq         (sf_seq),
      .seq_busy       (fence_busy_q),
      .seq_start      (fence_start_q),
      .seq_finish     (fence_finish_q),
      .seq_msg        (fence_msg_q),
      .seq_finished   (finished_q)
  );

  // Judge a walk by a fence without an address, from the request alone
  // A fence with an ASID leaves global translations, so it is judged here without the G bit, and
  // the checks below leave out a walk that is global when the fence starts or when it ends.
  function automatic whole_cover(input [BSW_FMSG_W-1:0] fence, input [BSW_MISS_W-1:0] miss);
    reg virt;
    reg s1_on;
    reg same_vmid;
    reg same_asid;
    begin
      virt = miss[BSW_MISS_VIRT_BIT];
      s1_on = miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE;
      same_vmid = fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == miss[BSW_MISS_VMID_LSB+:BSW_VMID_W];
      same_asid = fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == miss[BSW_MISS_ASID_LSB+:BSW_ASID_W];
      whole_cover = !fence[BSW_FMSG_NOP_BIT] && !fence[BSW_FMSG_USE_ADDR_BIT] &&
          (!fence[BSW_FMSG_USE_ASID_BIT] || same_asid) && (fence[BSW_FMSG_VIRT_BIT] == virt) &&
          (!virt || (fence[BSW_FMSG_GSTAGE_BIT] ? (fence[BSW_FMSG_ALL_VMID_BIT] || same_vmid) :
                     (same_vmid && s1_on)));
    end
  endfunction

  // Mark a walk that the watched fence covers when it starts
  reg [BSW_MISS_W-1:0] walk_miss_q;
  reg walk_mark_q;
  reg out_mark_q;
  reg out_found_q;
  reg install_mark_q;
  reg out_loaded_q;
  reg [BSW_SEQ_W-1:0] load_seq_q;
  reg [BSW_FMSG_W-1:0] walk_fence_q;
  reg out_global_q;
  reg walk_global_q;

  wire watch_start = sf_start_valid && (sf_msg_seq == watch_seq);
  wire mark_now = watch_start && !eng_idle[0] && whole_cover(
      sf_msg, walk_miss_q
  ) && !(sf_msg[BSW_FMSG_USE_ASID_BIT] && eng_global);
  wire walk_marked = walk_mark_q || mark_now;
  wire walk_asid = mark_now ? sf_msg[BSW_FMSG_USE_ASID_BIT] : walk_fence_q[BSW_FMSG_USE_ASID_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_miss_q    <= {BSW_MISS_W{1'b0}};
      walk_mark_q    <= 1'b0;
      out_mark_q     <= 1'b0;
      out_found_q    <= 1'b0;
      install_mark_q <= 1'b0;
      out_loaded_q   <= 1'b0;
      load_seq_q     <= {BSW_SEQ_W{1'b0}};
      walk_fence_q   <= {BSW_FMSG_W{1'b0}};
      out_global_q   <= 1'b0;
      walk_global_q  <= 1'b0;
    end else begin
      if (mark_now) walk_fence_q <= sf_msg;
      if (walk_req_valid && walk_req_ready) begin
        walk_miss_q <= walk_req_msg[BSW_WREQ_MISS_LSB+:BSW_MISS_W];
        walk_mark_q <= 1'b0;
      end else if (rsp_load) begin
        walk_mark_q <= 1'b0;
      end else if (mark_now) begin
        walk_mark_q <= 1'b1;
      end
      if (rsp_load) out_global_q <= walk_asid && (walk_global_q || eng_global);
      if ((walk_req_valid && walk_req_ready) || rsp_load) walk_global_q <= 1'b0;
      else if (walk_mark_q && eng_global) walk_global_q <= 1'b1;
      if (rsp_load) begin
        out_mark_q <= walk_marked;
        out_found_q <= walk_mark_q && !(walk_fence_q[BSW_FMSG_USE_ASID_BIT] && (walk_global_q || eng_global));
      end else if (walk_rsp_ready) begin
        out_mark_q  <= 1'b0;
        out_found_q <= 1'b0;
      end
      if (ins_found) begin
        install_mark_q <= walk_marked && !(walk_asid && (walk_global_q || eng_global));
      end
      out_loaded_q <= rsp_load;
      load_seq_q   <= sf_seq;
    end
  end

  // Judge a walk by a VS-stage or single-stage fence with an address, from the request alone
  // The page is judged later, at the VS-stage leaf size of the result that leaves.
  function automatic addr_cover(input [BSW_FMSG_W-1:0] fence, input [BSW_MISS_W-1:0] miss);
    reg virt;
    reg s1_on;
    reg same_vmid;
    reg same_asid;
    begin
      virt = miss[BSW_MISS_VIRT_BIT];
      s1_on = miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE;
      same_vmid = fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == miss[BSW_MISS_VMID_LSB+:BSW_VMID_W];
      same_asid = fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == miss[BSW_MISS_ASID_LSB+:BSW_ASID_W];
      addr_cover = !fence[BSW_FMSG_NOP_BIT] && fence[BSW_FMSG_USE_ADDR_BIT] &&
          !fence[BSW_FMSG_GSTAGE_BIT] && (fence[BSW_FMSG_VIRT_BIT] == virt) &&
          (!virt || same_vmid) && s1_on && (!fence[BSW_FMSG_USE_ASID_BIT] || same_asid);
    end
  endfunction

  function automatic [BSW_SIZE_W-1:0] level_size(input [BSW_LEVEL_W-1:0] level);
    begin
      case (level)
        2'd0: level_size = BSW_SIZE_64K;
        2'd1: level_size = BSW_SIZE_2M;
        2'd2: level_size = BSW_SIZE_1G;
        default: level_size = BSW_SIZE_512G;
      endcase
    end
  endfunction

  function automatic [BSW_SIZE_W-1:0] leaf_size(input [BSW_LEVEL_W-1:0] level, input napot);
    begin
      case (level)
        2'd0: leaf_size = napot ? BSW_SIZE_64K : BSW_SIZE_4K;
        2'd1: leaf_size = BSW_SIZE_2M;
        2'd2: leaf_size = BSW_SIZE_1G;
        default: leaf_size = BSW_SIZE_512G;
      endcase
    end
  endfunction

  function automatic page_hit(input [BSW_VPN_W-1:0] fence_vpn, input [BSW_VPN_W-1:0] vpn,
                              input [BSW_SIZE_W-1:0] size);
    reg [BSW_VPN_W-1:0] mask;
    begin
      case (size)
        BSW_SIZE_4K: mask = {BSW_VPN_W{1'b1}};
        BSW_SIZE_64K: mask = {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
        BSW_SIZE_2M: mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
        BSW_SIZE_1G: mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
        default: mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
      endcase
      page_hit = ((fence_vpn ^ vpn) & mask) == {BSW_VPN_W{1'b0}};
    end
  endfunction

  // Mark a walk that has read memory when the watched address fence finishes
  // A walk that has read nothing yet reads its leaf after the finish, so it is left out. A walk
  // that loses its AtomicCompare reads every PTE again from its root, so its mark is cleared.
  reg walk_read_q;
  reg addr_mark_q;
  reg [BSW_FMSG_W-1:0] addr_fence_q;
  reg out_addr_q;
  reg [BSW_FMSG_W-1:0] out_fence_q;
  reg [BSW_VPN_W-1:0] out_vpn_q;

  wire watch_finish = fence_finish_q && (fence_msg_q[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq);
  wire addr_now = watch_finish && !eng_idle[0] && walk_read_q && addr_cover(
      fence_msg_q, walk_miss_q
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_read_q  <= 1'b0;
      addr_mark_q  <= 1'b0;
      addr_fence_q <= {BSW_FMSG_W{1'b0}};
      out_addr_q   <= 1'b0;
      out_fence_q  <= {BSW_FMSG_W{1'b0}};
      out_vpn_q    <= {BSW_VPN_W{1'b0}};
    end else begin
      if (walk_req_valid && walk_req_ready) begin
        walk_read_q <= 1'b0;
        addr_mark_q <= 1'b0;
      end else begin
        if (mem_req_valid && mem_req_ready) walk_read_q <= 1'b1;
        if (rsp_load || walk_ac_lost) addr_mark_q <= 1'b0;
        else if (addr_now) addr_mark_q <= 1'b1;
      end
      if (addr_now) addr_fence_q <= fence_msg_q;
      if (rsp_load) begin
        out_addr_q  <= addr_mark_q || addr_now;
        out_fence_q <= addr_now ? fence_msg_q : addr_fence_q;
        out_vpn_q   <= walk_miss_q[BSW_MISS_VPN_LSB+:BSW_VPN_W];
      end else if (walk_rsp_ready) begin
        out_addr_q <= 1'b0;
      end
    end
  end

  wire out_addr_hit = page_hit(
      out_fence_q[BSW_FMSG_VPN_LSB+:BSW_VPN_W], out_vpn_q, walk_rsp_msg[VS_SIZE_LSB+:BSW_SIZE_W]
  ) && !(out_fence_q[BSW_FMSG_USE_ASID_BIT] && walk_rsp_msg[GLOBAL_BIT]);

  wire [BSW_SEQ_W-1:0] eng_seq = eng_rsp_msg[SEQ_LSB+:BSW_SEQ_W];
  wire [1:0] eng_kind = eng_rsp_msg[KIND_LSB+:2];
  wire [BSW_SEQ_W-1:0] out_seq = walk_rsp_msg[SEQ_LSB+:BSW_SEQ_W];
  wire [1:0] out_kind = walk_rsp_msg[KIND_LSB+:2];

  // Check the stamps and the marked walk
  always @(*) begin
    if (rst_n) begin
      p_engine_stamp : assert (eng_idle[0] || sf_finish_valid || (eng_seq == sf_seq));
      p_load_stamp : assert (!(walk_rsp_valid && out_loaded_q) || (out_seq == load_seq_q));
      if (walk_rsp_valid && (out_kind != BSW_FILL_RETRY)) begin
        p_marked_stamp : assert (!out_mark_q || (out_seq == watch_seq - 1'b1) || out_global_q);
        p_marked_nocache : assert (!out_found_q || walk_rsp_msg[NOCACHE_BIT]);
      end
      p_addr_abandoned :
      assert (!(walk_rsp_valid && out_addr_q && (out_kind == BSW_FILL_ENTRY)) || !out_addr_hit);
      p_marked_install :
      assert (!(pwc_install_valid || pwc_gnode_install_valid || pwc_gleaf_install_valid) ||
              !install_mark_q);
    end
  end

  // Check that a held result does not change
  reg                  held_q;
  reg [BSW_WRSP_W-1:0] held_msg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      held_msg_q <= {BSW_WRSP_W{1'b0}};
    end else begin
      held_q     <= walk_rsp_valid && !walk_rsp_ready;
      held_msg_q <= walk_rsp_msg;
    end
  end

  always @(*) begin
    if (rst_n && held_q) begin
      p_held_stable : assert (walk_rsp_valid && (walk_rsp_msg == held_msg_q));
    end
  end

`ifdef BSW_CHECK_LEMMA
  // Relate the marks to the engine
  localparam [3:0] ST_CHECK = 4'd6;
  localparam [3:0] ST_DONE = 4'd7;
  localparam [3:0] ST_UPDATE = 4'd10;
  localparam [1:0] AD_IDLE = 2'd0;

  wire eng_early_entry = eng_rsp_valid[0] && (eng_kind == BSW_FILL_ENTRY) && !eng_vs_done;
  wire [BSW_SIZE_W-1:0] walk_region = eng_vs_done ? eng_vs_size : level_size(eng_vs_level);
  wire walk_region_hit = page_hit(
      addr_fence_q[BSW_FMSG_VPN_LSB+:BSW_VPN_W],
      walk_miss_q[BSW_MISS_VPN_LSB+:BSW_VPN_W],
      walk_region
  );

  always @(*) begin
    if (rst_n) begin
      assert (!walk_mark_q || !eng_idle[0]);
      assert (eng_state <= 4'd10);
      assert (!fence_busy_q || (fence_msg_q[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == finished_q + 1'b1));
      if (walk_mark_q && !(eng_rsp_valid[0] && (eng_kind == BSW_FILL_RETRY)) &&
          !(walk_fence_q[BSW_FMSG_USE_ASID_BIT] && (walk_global_q || eng_global))) begin
        assert (eng_rsp_msg[NOCACHE_BIT]);
      end
      assert (!(fence_busy_q || fence_finish_q) || (sf_msg_q == fence_msg_q));
      assert (sf_start_q == fence_start_q);
      assert (sf_finish_q == fence_finish_q);
      if (!eng_idle[0]) begin
        assert (eng_virt == walk_miss_q[BSW_MISS_VIRT_BIT]);
        assert (eng_vmid == walk_miss_q[BSW_MISS_VMID_LSB+:BSW_VMID_W]);
        assert (eng_s1_mode == walk_miss_q[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W]);
        assert (eng_asid == walk_miss_q[BSW_MISS_ASID_LSB+:BSW_ASID_W]);
        assert (eng_vpn == walk_miss_q[BSW_MISS_VPN_LSB+:BSW_VPN_W]);
        assert (!(eng_s1_on && eng_phase_g) || eng_s2_on || (eng_state == ST_DONE));
        assert (!(eng_rsp_valid[0] && (eng_kind == BSW_FILL_ENTRY)) || eng_vs_done || !eng_s1_on);
        assert (!(eng_s1_on && eng_phase_g && eng_g_final) || eng_vs_done || (eng_state == ST_DONE));
        assert (!(eng_s1_on && eng_vs_done && eng_phase_g) || eng_g_final || (eng_state == ST_DONE));
        assert (!(eng_s1_on && eng_s2_on && eng_vs_done && !eng_phase_g) || (eng_state == ST_DONE));
        assert (!eng_in_lookup || !walk_read_q);
        if (eng_s1_on && eng_g_write && (eng_state != ST_DONE)) begin
          assert (!eng_vs_done && eng_phase_g && !eng_g_final);
        end
        if (eng_s1_on && eng_vs_done && (eng_state != ST_DONE)) begin
          assert (eng_vs_size == leaf_size(eng_vs_level, eng_vs_size == BSW_SIZE_64K));
        end
        if (eng_s1_on && eng_vs_done && !eng_phase_g) begin
          assert ((eng_state == ST_DONE) ||
                  (((eng_state == ST_CHECK) || (eng_state == ST_UPDATE)) && (pte_size == eng_vs_size)));
        end
      end
      assert (!out_mark_q || walk_rsp_valid);
      assert (!out_addr_q || walk_rsp_valid);
      assert ((ad_state == AD_IDLE) || (eng_state == ST_UPDATE));
      assert (!addr_mark_q || !eng_idle[0]);
      if (addr_mark_q) begin
        assert (addr_cover(addr_fence_q, walk_miss_q));
        assert (addr_fence_q[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq);
        assert ((eng_rsp_valid[0] && (eng_kind == BSW_FILL_RETRY)) ||
                (addr_fence_q[BSW_FMSG_USE_ASID_BIT] && eng_global) ||
                (!eng_in_lookup && !eng_early_entry && !walk_region_hit));
      end
      assert (!out_found_q || out_mark_q);
      if (walk_mark_q) begin
        assert ((eng_rsp_valid[0] && (eng_kind == BSW_FILL_RETRY)) || (walk_fence_q[BSW_FMSG_USE_ASID_BIT] && (walk_global_q || eng_global)) ||
                ((fence_busy_q || fence_finish_q) && (fence_msg_q == walk_fence_q) &&
                 (walk_fence_q[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq) &&
                 whole_cover(walk_fence_q, walk_miss_q)));
      end
    end
  end
`endif

endmodule

`default_nettype wire
