// Walk unit checker
module bsw_walk_sva #(
    parameter NUM_WALK = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               walk_req_valid,
    input logic                               walk_req_ready,
    // Only the stage modes of a request are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [             BSW_WREQ_W-1:0] walk_req_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               walk_rsp_valid,
    input logic                               walk_rsp_ready,
    input logic [             BSW_WRSP_W-1:0] walk_rsp_msg,
    input logic                               sf_start_valid,
    input logic                               sf_finish_valid,
    input logic [             BSW_FMSG_W-1:0] sf_msg,
    input logic [              BSW_SEQ_W-1:0] sf_seq,
    input logic [               NUM_WALK-1:0] mem_req_valid,
    input logic [               NUM_WALK-1:0] mem_req_ready,
    input logic [      NUM_WALK*BSW_PA_W-1:0] mem_req_addr,
    input logic [               NUM_WALK-1:0] mem_req_atomic,
    input logic [               NUM_WALK-1:0] mem_req_set_d,
    input logic [NUM_WALK*BSW_AXI_DATA_W-1:0] mem_req_pte,
    input logic [               NUM_WALK-1:0] mem_req_abandon,
    input logic [               NUM_WALK-1:0] mem_rsp_valid,
    input logic                               walk_ac_lost,
    input logic [               NUM_WALK-1:0] eng_ac_lost,
    input logic                               walk_aged,
    input logic                               rsp_load,
    input logic [               NUM_WALK-1:0] rsp_grant,
    input logic                               disp_fire,
    input logic [               NUM_WALK-1:0] disp_onehot
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  localparam COUNT_W = $clog2(NUM_WALK + 2);

  // Count walks held by the engines
  logic [COUNT_W-1:0] walks_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walks_held <= '0;
    end else begin
      walks_held <= walks_held + COUNT_W'(walk_req_valid && walk_req_ready) -
          COUNT_W'(walk_rsp_valid && walk_rsp_ready);
    end
  end

  // Nothing moves in reset
  // The checker samples reset as data, beside the design's asynchronous use of it. The first
  // sampled cycle of reset is skipped, because flops start from random values until reset lands.
  /* verilator lint_off SYNCASYNCNET */
  // The flag starts from zero instead of a reset, since it exists to ignore the cycle before reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;
  /* verilator lint_on PROCASSINIT */

  a_reset_req :
  assert property (@(posedge clk) !rst_n && reset_held |-> !walk_req_ready)
  else $error("bsw_walk: request accepted in reset");

  a_reset_rsp :
  assert property (@(posedge clk) !rst_n && reset_held |-> !walk_rsp_valid && mem_req_valid == '0)
  else $error("bsw_walk: output valid in reset");
  /* verilator lint_on SYNCASYNCNET */

  // Fence events come one at a time
  a_fence_events :
  assert property (@(posedge clk) disable iff (!rst_n) !(sf_start_valid && sf_finish_valid))
  else $error("bsw_walk: fence start and finish in one cycle");

  // Dispatch waits while the engines judge a finish, in the cycle after it
  logic finish_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) finish_q <= 1'b0;
    else finish_q <= sf_finish_valid;
  end

  a_no_dispatch_in_fence :
  assert property (@(posedge clk) disable iff (!rst_n) finish_q |-> !walk_req_ready)
  else $error("bsw_walk: request accepted while the engines judge a finish");

  // Never more walks than engines and the output register
  a_walks_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) walks_held <= COUNT_W'(NUM_WALK + 1))
  else $error("bsw_walk: more walks held than engines and output register");

  a_rsp_has_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid |-> walks_held != '0)
  else $error("bsw_walk: result without a walk");

  // Results hold until taken
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid && !walk_rsp_ready |=> walk_rsp_valid && $stable(
      walk_rsp_msg
  ))
  else $error("bsw_walk: waiting result dropped or changed");

  // Keep the cycle before each result load and each fence event
  logic                  load_q;
  logic                  load_abandon_q;
  logic                  rsp_aged_q;
  logic                  fence_open;
  logic [ BSW_SEQ_W-1:0] seq_q;
  logic [BSW_FMSG_W-1:0] sf_msg_q;
  wire  [ BSW_SEQ_W-1:0] rsp_seq = walk_rsp_msg[BSW_WRSP_FILL_LSB+BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire  [ BSW_SEQ_W-1:0] rsp_behind = sf_seq - rsp_seq;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q         <= 1'b0;
      load_abandon_q <= 1'b0;
      rsp_aged_q     <= 1'b0;
      fence_open     <= 1'b0;
      seq_q          <= '0;
      sf_msg_q       <= '0;
    end else begin
      load_q <= rsp_load;
      load_abandon_q <= rsp_load && |(rsp_grant & mem_req_abandon);
      rsp_aged_q     <= walk_rsp_valid && !rsp_behind[BSW_SEQ_W-1] &&
          (rsp_behind >= BSW_SEQ_W'(BSW_AGE_LIMIT));
      if (sf_start_valid) fence_open <= 1'b1;
      else if (sf_finish_valid) fence_open <= 1'b0;
      seq_q <= sf_seq;
      sf_msg_q <= sf_msg;
    end
  end

  // Engines judge both fence events from a copy of the fence taken in the cycle before
  a_fence_msg_held :
  assert property (@(posedge clk) disable iff (!rst_n) fence_open |-> sf_msg == sf_msg_q)
  else $error("bsw_walk: fence message changed between its start and its finish");

  // A loaded result is shown in the next cycle
  a_rsp_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) load_q |-> walk_rsp_valid)
  else $error("bsw_walk: loaded result not presented");

  a_rsp_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_load |-> !walk_rsp_valid || walk_rsp_ready)
  else $error("bsw_walk: output register loaded over a waiting result");

  // A result is judged up to its load and then held as shown
  // Its stamp is the finished count of its load cycle, so it was judged against every fence that
  // finished before, including one judged in the load cycle, which is when the count moves.
  a_rsp_load_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) load_q |-> rsp_seq == seq_q)
  else
    $error("bsw_walk: loaded result stamped %0d, finished count %0d at its load", rsp_seq, seq_q);

  a_rsp_load_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_abandon_q |-> walk_rsp_msg[BSW_WRSP_FILL_LSB+BSW_FILL_KIND_LSB+:2] == BSW_FILL_RETRY)
  else $error("bsw_walk: result abandoned in its load cycle is not a RETRY");

  // A waiting result reports its age
  a_rsp_aged :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_aged_q |-> walk_aged)
  else $error("bsw_walk: aged result in the output register not reported");

  // The engines judge a finish in the cycle after sf_finish_valid, so the covers use that cycle
  c_rsp_load_finish :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_load && finish_q);

  c_rsp_load_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_load && |(rsp_grant & mem_req_abandon));

  c_rsp_held_finish :
  cover property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid && !walk_rsp_ready && finish_q);

  c_rsp_taken_finish :
  cover property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid && walk_rsp_ready && finish_q);

  c_rsp_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_load && walk_rsp_valid && walk_rsp_ready);

  a_rsp_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid |-> walk_rsp_msg[BSW_WRSP_FILL_LSB+BSW_FILL_KIND_LSB+:2] != 2'd3)
  else $error("bsw_walk: result of unknown kind");

  a_rsp_gpa_guest :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid && walk_rsp_msg[BSW_WRSP_FILL_LSB+BSW_FILL_IMPL_BIT] |->
      walk_rsp_msg[BSW_WRSP_FILL_LSB+BSW_FILL_KIND_LSB+:2] != BSW_FILL_ENTRY)
  else $error("bsw_walk: implicit flag on an entry");

  // Engine reads hold until taken or abandoned
  for (genvar e = 0; e < NUM_WALK; e++) begin : g_engine
    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_req_valid[e] && !mem_req_ready[e] && !mem_req_abandon[e] |=>
        mem_req_valid[e] && $stable(
        mem_req_addr[e*BSW_PA_W+:BSW_PA_W]
    ))
    else $error("bsw_walk: engine %0d dropped or changed a waiting read", e);

    a_read_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_req_valid[e] |-> mem_req_addr[e*BSW_PA_W+:3] == 3'd0)
    else $error("bsw_walk: engine %0d read is not 8-byte aligned", e);

    // Compare a PTE only for an update its leaf needs
    wire [BSW_AXI_DATA_W-1:0] ac_pte = mem_req_pte[e*BSW_AXI_DATA_W+:BSW_AXI_DATA_W];
    wire ac_leaf_ok = ac_pte[BSW_PTE_V_BIT] && (ac_pte[BSW_PTE_R_BIT] || ac_pte[BSW_PTE_X_BIT]) &&
        !(ac_pte[BSW_PTE_W_BIT] && !ac_pte[BSW_PTE_R_BIT]) &&
        (ac_pte[BSW_PTE_RSVD_LSB+:BSW_PTE_RSVD_W] == '0) && (ac_pte[BSW_PTE_PBMT_LSB+:2] != 2'd3);
    wire ac_needed = !ac_pte[BSW_PTE_A_BIT] || (mem_req_set_d[e] && !ac_pte[BSW_PTE_D_BIT]);

    a_ac_leaf :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_req_valid[e] && mem_req_atomic[e] |-> ac_leaf_ok && ac_needed &&
        (!mem_req_set_d[e] || ac_pte[BSW_PTE_W_BIT]))
    else $error("bsw_walk: engine %0d compares a PTE that is no leaf or needs no update", e);

    // Keep the last cycle of a waiting request
    // The past values are held in flops, because Verilator updates a $stable history only when
    // its operand is evaluated, which a short-circuit condition can skip.
    logic                      wait_q;
    logic                      atomic_q;
    logic                      set_d_q;
    logic [BSW_AXI_DATA_W-1:0] pte_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q   <= 1'b0;
        atomic_q <= 1'b0;
        set_d_q  <= 1'b0;
        pte_q    <= '0;
      end else begin
        wait_q   <= mem_req_valid[e] && !mem_req_ready[e] && !mem_req_abandon[e];
        atomic_q <= mem_req_atomic[e];
        set_d_q  <= mem_req_set_d[e];
        pte_q    <= ac_pte;
      end
    end

    a_ac_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        wait_q |-> mem_req_atomic[e] == atomic_q &&
        (!atomic_q || (ac_pte == pte_q && mem_req_set_d[e] == set_d_q)))
    else $error("bsw_walk: engine %0d changed a waiting AtomicCompare", e);

    // Track the engine after an abandon and after a lost compare
    logic abandoned;
    logic restarting;
    logic [BSW_PA_W-1:0] root_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abandoned <= 1'b0;
        restarting <= 1'b0;
        root_q <= '0;
      end else begin
        if (disp_fire && disp_onehot[e]) begin
          abandoned <= 1'b0;
          restarting <= 1'b0;
          root_q <= root_address(walk_req_msg);
        end else begin
          if (mem_req_abandon[e]) abandoned <= 1'b1;
          if (eng_ac_lost[e]) restarting <= 1'b1;
          else if (mem_req_valid[e] || mem_req_abandon[e]) restarting <= 1'b0;
        end
      end
    end

    a_abandon_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) abandoned |-> !mem_req_valid[e])
    else $error("bsw_walk: abandoned engine %0d made a memory request", e);

    a_restart_root :
    assert property (@(posedge clk) disable iff (!rst_n)
        restarting && mem_req_valid[e] |->
        !mem_req_atomic[e] && mem_req_addr[e*BSW_PA_W+:BSW_PA_W] == root_q)
    else $error("bsw_walk: engine %0d did not restart from the root after a lost compare", e);

    a_read_one_at_a_time :
    assert property (@(posedge clk) disable iff (!rst_n) !(mem_req_valid[e] && mem_rsp_valid[e]))
    else $error("bsw_walk: engine %0d got a response while asking for a read", e);
  end

  // Lost compares are counted one per cycle
  a_ac_lost_count :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      eng_ac_lost
  ) && walk_ac_lost == (|eng_ac_lost))
  else $error("bsw_walk: lost compares not counted one by one");

  // Corner cases
  c_ac_lost :
  cover property (@(posedge clk) disable iff (!rst_n) walk_ac_lost);

  // First PTE address of a walk from its root, computed from the request alone
  function automatic logic [BSW_PA_W-1:0] root_address(input logic [BSW_WREQ_W-1:0] msg);
    logic [BSW_MISS_W-1:0] miss;
    logic [BSW_MODE_W-1:0] s1_mode;
    logic [BSW_MODE_W-1:0] s2_mode;
    logic [ BSW_PPN_W-1:0] s1_root;
    logic [ BSW_PPN_W-1:0] s2_root;
    logic [ BSW_VPN_W-1:0] vpn;
    logic [ BSW_PPN_W-1:0] gpa_page;
    miss = msg[BSW_WREQ_MISS_LSB+:BSW_MISS_W];
    s1_mode = miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W];
    s2_mode = miss[BSW_MISS_VIRT_BIT] ? miss[BSW_MISS_S2_MODE_LSB+:BSW_MODE_W] : BSW_MODE_BARE;
    s1_root = miss[BSW_MISS_S1_PPN_LSB+:BSW_PPN_W];
    s2_root = miss[BSW_MISS_S2_PPN_LSB+:BSW_PPN_W];
    vpn = miss[BSW_MISS_VPN_LSB+:BSW_VPN_W];
    gpa_page = (s1_mode != BSW_MODE_BARE) ? s1_root : BSW_PPN_W'(vpn);
    if (s2_mode == BSW_MODE_SV48) return {s2_root[BSW_PPN_W-1:2], gpa_page[37:27], 3'b000};
    if (s2_mode == BSW_MODE_SV39) return {s2_root[BSW_PPN_W-1:2], gpa_page[28:18], 3'b000};
    if (s1_mode == BSW_MODE_SV48) return {s1_root, vpn[35:27], 3'b000};
    return {s1_root, vpn[26:18], 3'b000};
  endfunction

  // Requests carry a known walk form
  a_req_modes :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> walk_req_msg[BSW_WREQ_MISS_LSB+BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] != 2'd3 &&
      walk_req_msg[BSW_WREQ_MISS_LSB+BSW_MISS_S2_MODE_LSB+:BSW_MODE_W] != 2'd3)
  else $error("bsw_walk: request with a reserved mode");

endmodule
