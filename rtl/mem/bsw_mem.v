// Walk memory port
`default_nettype none

module bsw_mem #(
    parameter NUM_WALK = 4
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [               NUM_WALK-1:0] mem_req_valid,
    output wire [               NUM_WALK-1:0] mem_req_ready,
    input  wire [      NUM_WALK*BSW_PA_W-1:0] mem_req_addr,
    input  wire [               NUM_WALK-1:0] mem_req_atomic,
    input  wire [               NUM_WALK-1:0] mem_req_set_d,
    input  wire [NUM_WALK*BSW_AXI_DATA_W-1:0] mem_req_pte,
    input  wire [               NUM_WALK-1:0] mem_req_abandon,
    output wire [               NUM_WALK-1:0] mem_rsp_valid,
    output wire [               NUM_WALK-1:0] mem_rsp_fault,
    output wire [         BSW_AXI_DATA_W-1:0] mem_rsp_data,
    input  wire                               ac_hold,
    output wire                               ac_issued,
    output wire                               ac_waiting,
    output wire                               pmp_req_valid,
    input  wire                               pmp_req_ready,
    output wire [               BSW_PA_W-1:0] pmp_req_pa,
    output wire                               pmp_req_write,
    input  wire                               pmp_rsp_valid,
    input  wire                               pmp_rsp_deny,
    output wire                               m_axi_arvalid,
    input  wire                               m_axi_arready,
    output wire [           BSW_AXI_ID_W-1:0] m_axi_arid,
    output wire [         BSW_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                        7:0] m_axi_arlen,
    output wire [                        2:0] m_axi_arsize,
    output wire [                        1:0] m_axi_arburst,
    output wire                               m_axi_arlock,
    output wire [                        3:0] m_axi_arcache,
    output wire [                        2:0] m_axi_arprot,
    input  wire                               m_axi_rvalid,
    output wire                               m_axi_rready,
    input  wire [           BSW_AXI_ID_W-1:0] m_axi_rid,
    input  wire [         BSW_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                        1:0] m_axi_rresp,
    // Every response is one beat, so rlast carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                               m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                               m_axi_awvalid,
    input  wire                               m_axi_awready,
    output wire [           BSW_AXI_ID_W-1:0] m_axi_awid,
    output wire [         BSW_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                        7:0] m_axi_awlen,
    output wire [                        2:0] m_axi_awsize,
    output wire [                        1:0] m_axi_awburst,
    output wire                               m_axi_awlock,
    output wire [                        3:0] m_axi_awcache,
    output wire [                        2:0] m_axi_awprot,
    output wire [                        5:0] m_axi_awatop,
    output wire                               m_axi_wvalid,
    input  wire                               m_axi_wready,
    output wire [         BSW_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [       BSW_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                               m_axi_wlast,
    input  wire                               m_axi_bvalid,
    output wire                               m_axi_bready,
    input  wire [           BSW_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                        1:0] m_axi_bresp,
    output wire                               cnt_walk_read,
    output wire                               cnt_ac_issue
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  localparam ENGINE_W = (NUM_WALK > 1) ? $clog2(NUM_WALK) : 1;
  localparam RING = 8;
  localparam RING_W = 3;
  localparam TRACK = 1 << BSW_AXI_ID_W;

  // Open the ports one cycle after reset
  reg mem_running;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_running <= 1'b0;
    end else begin
      mem_running <= 1'b1;
    end
  end

  // Request ring: accepted, sent for check, checked, issued
  reg  [          RING-1:0] ring_valid;
  reg  [          RING-1:0] ring_orphan;
  reg  [          RING-1:0] ring_deny;
  reg  [          RING-1:0] ring_atomic;
  reg  [      ENGINE_W-1:0] ring_owner                           [    0:RING-1];
  reg  [      BSW_PA_W-1:0] ring_addr                            [    0:RING-1];
  reg  [          RING_W:0] ring_alloc;
  reg  [          RING_W:0] ring_send;
  reg  [          RING_W:0] ring_check;
  reg  [          RING_W:0] ring_issue;
  wire [          RING_W:0] ring_count = ring_alloc - ring_issue;
  wire                      ring_full = (ring_count == RING);

  // Per-engine AtomicCompare and its wait flag
  reg  [      BSW_PA_W-1:0] eng_addr                             [0:NUM_WALK-1];
  reg  [BSW_AXI_DATA_W-1:0] eng_value                            [0:NUM_WALK-1];
  reg  [      NUM_WALK-1:0] eng_set_d;
  reg  [      NUM_WALK-1:0] ac_wait;

  // AtomicCompares whose B came last, waiting for the response data bus
  reg  [      NUM_WALK-1:0] ac_done;
  reg  [      NUM_WALK-1:0] ac_done_fault;

  // Tracker, one entry per AXI ID
  reg  [         TRACK-1:0] trk_need_r;
  reg  [         TRACK-1:0] trk_need_b;
  reg  [         TRACK-1:0] trk_atomic;
  reg  [         TRACK-1:0] trk_orphan;
  reg  [         TRACK-1:0] trk_fault;
  reg  [      ENGINE_W-1:0] trk_owner                            [   0:TRACK-1];
  wire [         TRACK-1:0] trk_busy = trk_need_r | trk_need_b;

  // AR register
  reg                       ar_valid;
  reg  [  BSW_AXI_ID_W-1:0] ar_id;
  reg  [      BSW_PA_W-1:0] ar_addr;

  // AW and W registers
  reg                       aw_valid;
  reg  [  BSW_AXI_ID_W-1:0] aw_id;
  reg  [      BSW_PA_W-1:0] aw_addr;
  reg                       w_valid;
  reg                       w_last;
  reg                       w_set_d;
  reg  [BSW_AXI_DATA_W-1:0] w_data;

  // Engine responses
  reg  [      NUM_WALK-1:0] rsp_valid;
  reg  [      NUM_WALK-1:0] rsp_fault;
  reg  [BSW_AXI_DATA_W-1:0] rsp_data;
  reg                       pmp_valid;
  reg                       ac_issued_q;

  // Accept one engine request per cycle
  wire [      NUM_WALK-1:0] req_grant;
  bsw_rr_arb #(
      .N(NUM_WALK)
  ) u_req_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (mem_req_valid),
      .grant  (req_grant),
      .advance(!ring_full)
  );

  assign mem_req_ready = (ring_full || !mem_running) ? {NUM_WALK{1'b0}} : req_grant;
  wire                accept_fire = |(mem_req_valid & mem_req_ready);

  reg  [ENGINE_W-1:0] accept_owner;
  reg  [BSW_PA_W-1:0] accept_addr;
  reg                 accept_atomic;
  always @(*) begin : select_accept
    integer i;
    accept_owner  = {ENGINE_W{1'b0}};
    accept_addr   = {BSW_PA_W{1'b0}};
    accept_atomic = 1'b0;
    for (i = 0; i < NUM_WALK; i = i + 1) begin
      if (req_grant[i]) begin
        accept_owner  = i[ENGINE_W-1:0];
        accept_addr   = mem_req_addr[i*BSW_PA_W+:BSW_PA_W];
        accept_atomic = mem_req_atomic[i];
      end
    end
  end

  // Send the next entry for its PMA/PMP check
  wire [RING_W-1:0] send_slot = ring_send[RING_W-1:0];
  assign pmp_req_valid = pmp_valid;
  assign pmp_req_pa    = ring_addr[send_slot];
  assign pmp_req_write = ring_atomic[send_slot];
  wire send_fire = pmp_req_valid && pmp_req_ready;

  // Take the check result in request order
  wire [RING_W-1:0] check_slot = ring_check[RING_W-1:0];
  wire check_fire = pmp_rsp_valid && (ring_check != ring_send);
  wire [ENGINE_W-1:0] check_owner = ring_owner[check_slot];
  wire check_deny_live = check_fire && pmp_rsp_deny && !ring_orphan[check_slot] && !mem_req_abandon[check_owner];

  // Find free AXI IDs, the lowest for a read and the highest for an AtomicCompare
  reg [BSW_AXI_ID_W-1:0] free_id;
  reg free_found;
  reg [BSW_AXI_ID_W-1:0] ac_free_id;
  always @(*) begin : find_free_id
    integer i;
    free_id    = {BSW_AXI_ID_W{1'b0}};
    free_found = 1'b0;
    ac_free_id = {BSW_AXI_ID_W{1'b0}};
    for (i = TRACK - 1; i >= 0; i = i - 1) begin
      if (!trk_busy[i]) begin
        free_id    = i[BSW_AXI_ID_W-1:0];
        free_found = 1'b1;
      end
    end
    for (i = 0; i < TRACK; i = i + 1) begin
      if (!trk_busy[i]) begin
        ac_free_id = i[BSW_AXI_ID_W-1:0];
      end
    end
  end

  // Launch one waiting AtomicCompare when no fence holds it and AW and W are idle
  wire [NUM_WALK-1:0] ac_wait_live = ac_wait & ~mem_req_abandon;
  wire [NUM_WALK-1:0] ac_grant;
  wire ac_launch = |ac_wait_live && !ac_hold && !aw_valid && !w_valid && free_found;
  bsw_rr_arb #(
      .N(NUM_WALK)
  ) u_ac_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ac_wait_live),
      .grant  (ac_grant),
      .advance(ac_launch)
  );

  reg [ENGINE_W-1:0] ac_owner;
  always @(*) begin : select_launch
    integer i;
    ac_owner = {ENGINE_W{1'b0}};
    for (i = 0; i < NUM_WALK; i = i + 1) begin
      if (ac_grant[i]) begin
        ac_owner = i[ENGINE_W-1:0];
      end
    end
  end

  // Hold reads while a finished AtomicCompare waits for the data bus, so its wait is bounded
  wire ar_id_free = free_found && !(ac_launch && (ac_free_id == free_id)) && !(|ac_done);

  // Issue the oldest checked entry, or drop it when denied or orphaned
  wire [RING_W-1:0] issue_slot = ring_issue[RING_W-1:0];
  wire [ENGINE_W-1:0] issue_owner = ring_owner[issue_slot];
  wire issue_ready = (ring_issue != ring_check);
  wire issue_drop = ring_deny[issue_slot] || ring_orphan[issue_slot] ||
      mem_req_abandon[ring_owner[issue_slot]];
  wire issue_atomic = ring_atomic[issue_slot];
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire ar_free = !ar_valid || m_axi_arready;
  wire issue_load = issue_ready && !issue_drop && (issue_atomic || (ar_free && ar_id_free));
  wire issue_pop = issue_ready && (issue_drop || issue_load);
  wire ar_load = issue_load && !issue_atomic;
  wire ac_park = issue_load && issue_atomic;

  // Match the R beat to its request
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_error = (m_axi_rresp != BSW_AXI_RESP_OKAY);
  wire [ENGINE_W-1:0] r_owner = trk_owner[m_axi_rid];
  wire r_live = r_fire && trk_need_r[m_axi_rid] && !trk_orphan[m_axi_rid] && !mem_req_abandon[r_owner];
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire b_error = (m_axi_bresp != BSW_AXI_RESP_OKAY);
  wire rb_same = r_fire && b_fire && (m_axi_rid == m_axi_bid);
  wire r_last = !trk_need_b[m_axi_rid] || rb_same;
  wire r_answer = r_live && r_last;
  wire r_keep = r_live && !r_last;
  wire r_fault = r_error || trk_fault[m_axi_rid] || (rb_same && b_error);

  // Match the B response to its AtomicCompare
  wire [ENGINE_W-1:0] b_owner = trk_owner[m_axi_bid];
  wire b_live = b_fire && trk_need_b[m_axi_bid] && !trk_orphan[m_axi_bid] && !mem_req_abandon[b_owner];
  wire b_last = !trk_need_r[m_axi_bid] && !rb_same;
  wire b_answer = b_live && b_last;

  // Pick a finished AtomicCompare for a cycle without an R answer
  wire [NUM_WALK-1:0] done_live = ac_done & ~mem_req_abandon;
  reg [ENGINE_W-1:0] done_owner;
  always @(*) begin : select_done
    integer i;
    done_owner = {ENGINE_W{1'b0}};
    for (i = NUM_WALK - 1; i >= 0; i = i - 1) begin
      if (done_live[i]) begin
        done_owner = i[ENGINE_W-1:0];
      end
    end
  end
  wire done_emit = |done_live && !r_answer;

  // Advance the ring
  always @(posedge clk or negedge rst_n) begin : advance_ring
    integer i;
    if (!rst_n) begin
      ring_valid  <= {RING{1'b0}};
      ring_orphan <= {RING{1'b0}};
      ring_deny   <= {RING{1'b0}};
      ring_atomic <= {RING{1'b0}};
      ring_alloc  <= {(RING_W + 1) {1'b0}};
      ring_send   <= {(RING_W + 1) {1'b0}};
      ring_check  <= {(RING_W + 1) {1'b0}};
      ring_issue  <= {(RING_W + 1) {1'b0}};
      pmp_valid   <= 1'b0;
    end else begin
      for (i = 0; i < RING; i = i + 1) begin
        if (ring_valid[i] && mem_req_abandon[ring_owner[i]]) begin
          ring_orphan[i] <= 1'b1;
        end
      end
      if (issue_pop) begin
        ring_valid[issue_slot] <= 1'b0;
        ring_issue <= ring_issue + 1'b1;
      end
      if (check_fire) begin
        ring_deny[check_slot] <= pmp_rsp_deny;
        ring_check <= ring_check + 1'b1;
      end
      if (send_fire) begin
        ring_send <= ring_send + 1'b1;
      end
      if (accept_fire) begin
        ring_valid[ring_alloc[RING_W-1:0]] <= 1'b1;
        ring_orphan[ring_alloc[RING_W-1:0]] <= mem_req_abandon[accept_owner];
        ring_deny[ring_alloc[RING_W-1:0]] <= 1'b0;
        ring_atomic[ring_alloc[RING_W-1:0]] <= accept_atomic;
        ring_alloc <= ring_alloc + 1'b1;
      end
      pmp_valid <= (ring_send + {{RING_W{1'b0}}, send_fire}) != (ring_alloc + {{RING_W{1'b0}}, accept_fire});
    end
  end

  // Store ring address and owner, qualified by the pointers
  always @(posedge clk) begin
    if (accept_fire) begin
      ring_owner[ring_alloc[RING_W-1:0]] <= accept_owner;
      ring_addr[ring_alloc[RING_W-1:0]]  <= accept_addr;
    end
  end

  // Park checked AtomicCompares by engine
  wire [NUM_WALK-1:0] park_onehot = {{(NUM_WALK - 1) {1'b0}}, ac_park} << issue_owner;
  wire [NUM_WALK-1:0] launch_onehot = ac_launch ? ac_grant : {NUM_WALK{1'b0}};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ac_wait <= {NUM_WALK{1'b0}};
    end else begin
      ac_wait <= (ac_wait & ~mem_req_abandon & ~launch_onehot) | park_onehot;
    end
  end

  // Store each engine's compare value, and the R data of an AtomicCompare whose B is still due.
  // The compare value is already in the W register by then, so the one register serves both.
  always @(posedge clk) begin : store_engine
    integer i;
    for (i = 0; i < NUM_WALK; i = i + 1) begin
      if (mem_req_valid[i] && mem_req_ready[i] && mem_req_atomic[i]) begin
        eng_addr[i]  <= mem_req_addr[i*BSW_PA_W+:BSW_PA_W];
        eng_value[i] <= mem_req_pte[i*BSW_AXI_DATA_W+:BSW_AXI_DATA_W];
        eng_set_d[i] <= mem_req_set_d[i];
      end
    end
    if (r_keep) begin
      eng_value[r_owner] <= m_axi_rdata;
    end
  end

  // Work out the tracker for the next cycle
  reg [TRACK-1:0] need_r_next;
  reg [TRACK-1:0] need_b_next;
  reg [TRACK-1:0] atomic_next;
  reg [TRACK-1:0] orphan_next;
  reg [TRACK-1:0] fault_next;
  always @(*) begin : next_tracker
    integer i;
    need_r_next = trk_need_r;
    need_b_next = trk_need_b;
    atomic_next = trk_atomic;
    orphan_next = trk_orphan;
    fault_next  = trk_fault;
    for (i = 0; i < TRACK; i = i + 1) begin
      if (trk_busy[i] && mem_req_abandon[trk_owner[i]]) begin
        orphan_next[i] = 1'b1;
      end
    end
    if (r_fire) begin
      need_r_next[m_axi_rid] = 1'b0;
      fault_next[m_axi_rid]  = fault_next[m_axi_rid] | r_error;
    end
    if (b_fire) begin
      need_b_next[m_axi_bid] = 1'b0;
      fault_next[m_axi_bid]  = fault_next[m_axi_bid] | b_error;
    end
    if (ar_load) begin
      need_r_next[free_id] = 1'b1;
      need_b_next[free_id] = 1'b0;
      atomic_next[free_id] = 1'b0;
      orphan_next[free_id] = 1'b0;
      fault_next[free_id]  = 1'b0;
    end
    if (ac_launch) begin
      need_r_next[ac_free_id] = 1'b1;
      need_b_next[ac_free_id] = 1'b1;
      atomic_next[ac_free_id] = 1'b1;
      orphan_next[ac_free_id] = 1'b0;
      fault_next[ac_free_id]  = 1'b0;
    end
  end

  // Load the tracker and the AR register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_need_r  <= {TRACK{1'b0}};
      trk_need_b  <= {TRACK{1'b0}};
      trk_atomic  <= {TRACK{1'b0}};
      trk_orphan  <= {TRACK{1'b0}};
      trk_fault   <= {TRACK{1'b0}};
      ac_issued_q <= 1'b0;
      ar_valid    <= 1'b0;
      ar_id       <= {BSW_AXI_ID_W{1'b0}};
      ar_addr     <= {BSW_PA_W{1'b0}};
    end else begin
      trk_need_r  <= need_r_next;
      trk_need_b  <= need_b_next;
      trk_atomic  <= atomic_next;
      trk_orphan  <= orphan_next;
      trk_fault   <= fault_next;
      ac_issued_q <= |(atomic_next & (need_r_next | need_b_next));
      if (ar_fire) begin
        ar_valid <= 1'b0;
      end
      if (ar_load) begin
        ar_valid <= 1'b1;
        ar_id    <= free_id;
        ar_addr  <= ring_addr[issue_slot];
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      trk_owner[free_id] <= issue_owner;
    end
    if (ac_launch) begin
      trk_owner[ac_free_id] <= ac_owner;
    end
  end

  // Load the AW and W registers, then send the swap value after the compare value
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw_id    <= {BSW_AXI_ID_W{1'b0}};
      aw_addr  <= {BSW_PA_W{1'b0}};
      w_valid  <= 1'b0;
      w_last   <= 1'b0;
      w_set_d  <= 1'b0;
      w_data   <= {BSW_AXI_DATA_W{1'b0}};
    end else begin
      if (aw_fire) begin
        aw_valid <= 1'b0;
      end
      if (w_fire && w_last) begin
        w_valid <= 1'b0;
      end
      if (w_fire && !w_last) begin
        w_last <= 1'b1;
        w_data[BSW_PTE_A_BIT] <= 1'b1;
        w_data[BSW_PTE_D_BIT] <= w_data[BSW_PTE_D_BIT] || w_set_d;
      end
      if (ac_launch) begin
        aw_valid <= 1'b1;
        aw_id    <= ac_free_id;
        aw_addr  <= eng_addr[ac_owner];
        w_valid  <= 1'b1;
        w_last   <= 1'b0;
        w_set_d  <= eng_set_d[ac_owner];
        w_data   <= eng_value[ac_owner];
      end
    end
  end

  // Keep the fault of an AtomicCompare whose B came last until the data bus is free
  wire [NUM_WALK-1:0] emit_onehot = {{(NUM_WALK - 1) {1'b0}}, done_emit} << done_owner;
  wire [NUM_WALK-1:0] done_onehot = {{(NUM_WALK - 1) {1'b0}}, b_answer} << b_owner;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ac_done       <= {NUM_WALK{1'b0}};
      ac_done_fault <= {NUM_WALK{1'b0}};
    end else begin
      ac_done <= (ac_done & ~mem_req_abandon & ~emit_onehot) | done_onehot;
      if (b_answer) begin
        ac_done_fault[b_owner] <= trk_fault[m_axi_bid] || b_error;
      end
    end
  end

  // Answer the engines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= {NUM_WALK{1'b0}};
      rsp_fault <= {NUM_WALK{1'b0}};
      rsp_data  <= {BSW_AXI_DATA_W{1'b0}};
    end else begin
      rsp_valid <= {NUM_WALK{1'b0}};
      if (check_deny_live) begin
        rsp_valid[check_owner] <= 1'b1;
        rsp_fault[check_owner] <= 1'b1;
      end
      if (r_answer) begin
        rsp_valid[r_owner] <= 1'b1;
        rsp_fault[r_owner] <= r_fault;
        rsp_data <= m_axi_rdata;
      end else if (done_emit) begin
        rsp_valid[done_owner] <= 1'b1;
        rsp_fault[done_owner] <= ac_done_fault[done_owner];
        rsp_data <= eng_value[done_owner];
      end
    end
  end

  assign mem_rsp_valid = rsp_valid;
  assign mem_rsp_fault = rsp_fault;
  assign mem_rsp_data  = rsp_data;
  assign ac_issued     = ac_issued_q;
  assign ac_waiting    = |ac_wait;

  // Read address channel
  assign m_axi_arvalid = ar_valid;
  assign m_axi_arid    = ar_id;
  assign m_axi_araddr  = ar_addr;
  assign m_axi_arlen   = BSW_AXI_LEN_SINGLE;
  assign m_axi_arsize  = BSW_AXI_SIZE_8B;
  assign m_axi_arburst = BSW_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = BSW_AXI_CACHE_PTE;
  assign m_axi_arprot  = BSW_AXI_PROT_PTE;
  assign m_axi_rready  = mem_running;
  assign cnt_walk_read = ar_fire;

  // AtomicCompare channels
  // Beat 0 goes to the addressed half of the 16-byte window and beat 1 to the other half, so
  // a PTE in the upper half needs a WRAP burst.
  assign m_axi_awvalid = aw_valid;
  assign m_axi_awid    = aw_id;
  assign m_axi_awaddr  = aw_addr;
  assign m_axi_awlen   = BSW_AXI_LEN_PAIR;
  assign m_axi_awsize  = BSW_AXI_SIZE_8B;
  assign m_axi_awburst = aw_addr[3] ? BSW_AXI_BURST_WRAP : BSW_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = BSW_AXI_CACHE_PTE;
  assign m_axi_awprot  = BSW_AXI_PROT_PTE;
  assign m_axi_awatop  = BSW_AXI_ATOP_COMPARE;
  assign m_axi_wvalid  = w_valid;
  assign m_axi_wdata   = w_data;
  assign m_axi_wstrb   = {(BSW_AXI_DATA_W / 8) {1'b1}};
  assign m_axi_wlast   = w_last;
  assign m_axi_bready  = mem_running;
  assign cnt_ac_issue  = aw_fire;

endmodule

`default_nettype wire
