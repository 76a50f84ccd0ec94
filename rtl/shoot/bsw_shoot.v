// Fence shootdown
`default_nettype none

module bsw_shoot #(
    parameter NUM_HARTS  = 8,
    parameter NUM_SLICES = 4
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [                 NUM_HARTS-1:0] fence_valid,
    output wire [                 NUM_HARTS-1:0] fence_ready,
    input  wire [NUM_HARTS*BSW_FENCE_TYPE_W-1:0] fence_type,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only address bits 49:12 (49:10 for HFENCE.GVMA) and the ASID or VMID bits are used
    input  wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs1,
    input  wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                 NUM_HARTS-1:0] fence_rs1_x0,
    input  wire [                 NUM_HARTS-1:0] fence_rs2_x0,
    input  wire [                 NUM_HARTS-1:0] fence_virt,
    input  wire [      NUM_HARTS*BSW_VMID_W-1:0] fence_vmid,
    output wire [                 NUM_HARTS-1:0] fence_done,
    input  wire [                 NUM_HARTS-1:0] bcast_en,
    input  wire [               2*NUM_HARTS-1:0] starve,
    output wire                                  fb_valid,
    output wire [                BSW_FMSG_W-1:0] fb_msg,
    input  wire [               2*NUM_HARTS-1:0] l1_ack,
    input  wire [                NUM_SLICES-1:0] slice_ack,
    output wire [                NUM_SLICES-1:0] lat_valid,
    output wire [             NUM_SLICES*16-1:0] lat_cycles,
    output wire                                  ac_hold,
    input  wire [                NUM_SLICES-1:0] ac_issued,
    input  wire [                NUM_SLICES-1:0] ac_waiting,
    output wire [                 BSW_SEQ_W-1:0] fence_next_seq,
    input  wire                                  miss_aged,
    input  wire [               2*NUM_HARTS-1:0] l1_aged,
    input  wire [                NUM_SLICES-1:0] slice_aged,
    output wire                                  aged_hold
);

  `include "bsw_defs.vh"

  localparam NUM_L1 = 2 * NUM_HARTS;
  localparam NUM_TARGETS = NUM_L1 + NUM_SLICES;
  localparam LAT_W = 16;
  localparam QUEUE_DEPTH = 4;
  localparam FLIGHT = 4;
  localparam FLIGHT_W = 2;
  localparam REC_W = BSW_FMSG_W + LAT_W;
  localparam HART_SEL_W = (NUM_HARTS > 1) ? $clog2(NUM_HARTS) : 1;

  // Targets count applied fences from zero, so the first fence after reset is number one
  localparam [BSW_SEQ_W-1:0] SEQ_FIRST = 1;

  genvar g;

  // Free-running cycle stamp
  reg [LAT_W-1:0] shoot_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shoot_time_q <= {LAT_W{1'b0}};
    end else begin
      shoot_time_q <= shoot_time_q + 1'b1;
    end
  end

  // Per-hart decode and queue
  /* verilator lint_off UNUSEDSIGNAL */
  // Room for the ready flops is taken from the count
  wire [NUM_HARTS-1:0] shoot_q_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_HARTS-1:0] shoot_q_empty;
  wire [NUM_HARTS-1:0] shoot_q_pop;
  wire [NUM_HARTS*REC_W-1:0] shoot_q_head;
  wire [NUM_HARTS*3-1:0] shoot_q_count;
  wire shoot_guard = |starve;

  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_hart
      wire [BSW_FENCE_TYPE_W-1:0] kind = fence_type[g*BSW_FENCE_TYPE_W+:BSW_FENCE_TYPE_W];
      wire [BSW_VPN_W+1:0] rs1 = fence_rs1[g*BSW_XLEN+BSW_PAGE_SHIFT-2+:BSW_VPN_W+2];
      wire [BSW_ASID_W-1:0] rs2 = fence_rs2[g*BSW_XLEN+:BSW_ASID_W];
      wire is_sfence = (kind == BSW_FENCE_SFENCE_VMA) || (kind == BSW_FENCE_SINVAL_VMA);
      wire is_vvma = (kind == BSW_FENCE_HFENCE_VVMA) || (kind == BSW_FENCE_HINVAL_VVMA);
      wire is_gvma = (kind == BSW_FENCE_HFENCE_GVMA) || (kind == BSW_FENCE_HINVAL_GVMA);
      wire is_nop = !(is_sfence || is_vvma || is_gvma);
      wire is_virt = is_vvma || is_gvma || (is_sfence && fence_virt[g]);
      wire use_addr = !is_nop && !fence_rs1_x0[g];
      wire use_asid = (is_sfence || is_vvma) && !fence_rs2_x0[g];
      reg [BSW_FMSG_W-1:0] shoot_msg_s0;

      // Decode the command into the broadcast fields; unused fields stay zero
      always @* begin
        shoot_msg_s0 = {BSW_FMSG_W{1'b0}};
        shoot_msg_s0[BSW_FMSG_TYPE_LSB+:BSW_FENCE_TYPE_W] = kind;
        shoot_msg_s0[BSW_FMSG_HART_LSB+:BSW_HART_W] = g[BSW_HART_W-1:0];
        shoot_msg_s0[BSW_FMSG_BCAST_BIT] = bcast_en[g];
        shoot_msg_s0[BSW_FMSG_NOP_BIT] = is_nop;
        shoot_msg_s0[BSW_FMSG_VIRT_BIT] = is_virt;
        shoot_msg_s0[BSW_FMSG_GSTAGE_BIT] = is_gvma;
        shoot_msg_s0[BSW_FMSG_USE_ADDR_BIT] = use_addr;
        // HFENCE.GVMA carries the guest physical address shifted right by two
        if (use_addr) begin
          shoot_msg_s0[BSW_FMSG_VPN_LSB+:BSW_VPN_W] = is_gvma ? rs1[0+:BSW_VPN_W] : rs1[2+:BSW_VPN_W];
        end
        shoot_msg_s0[BSW_FMSG_USE_ASID_BIT] = use_asid;
        if (use_asid) begin
          shoot_msg_s0[BSW_FMSG_ASID_LSB+:BSW_ASID_W] = rs2;
        end
        if (is_gvma) begin
          shoot_msg_s0[BSW_FMSG_ALL_VMID_BIT] = fence_rs2_x0[g];
          if (!fence_rs2_x0[g]) begin
            shoot_msg_s0[BSW_FMSG_VMID_LSB+:BSW_VMID_W] = rs2[BSW_VMID_W-1:0];
          end
        end else if (is_virt) begin
          shoot_msg_s0[BSW_FMSG_VMID_LSB+:BSW_VMID_W] = fence_vmid[g*BSW_VMID_W+:BSW_VMID_W];
        end
      end

      bsw_fifo #(
          .WIDTH(REC_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (fence_valid[g] && fence_ready[g]),
          .push_data({shoot_time_q, shoot_msg_s0}),
          .full     (shoot_q_full[g]),
          .pop      (shoot_q_pop[g]),
          .pop_data (shoot_q_head[g*REC_W+:REC_W]),
          .empty    (shoot_q_empty[g]),
          .count    (shoot_q_count[g*3+:3])
      );
    end
  endgenerate

  // Broadcast pipeline occupancy
  reg  [   FLIGHT_W:0] shoot_flight_q;
  wire                 shoot_retire;
  wire                 shoot_issue_ok;

  // Pick the next fence in round-robin order over the harts
  wire [NUM_HARTS-1:0] shoot_grant;
  wire                 shoot_issue = shoot_issue_ok && !(&shoot_q_empty);

  bsw_rr_arb #(
      .N(NUM_HARTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (~shoot_q_empty & {NUM_HARTS{shoot_issue_ok}}),
      .grant  (shoot_grant),
      .advance(shoot_issue)
  );

  assign shoot_q_pop = shoot_grant & {NUM_HARTS{shoot_issue_ok}};

  reg [REC_W-1:0] shoot_pick_s0;
  reg [HART_SEL_W-1:0] shoot_pick_hart_s0;

  always @* begin : p_pick
    integer h;
    shoot_pick_s0 = {REC_W{1'b0}};
    shoot_pick_hart_s0 = {HART_SEL_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      shoot_pick_s0 = shoot_pick_s0 | ({REC_W{shoot_grant[h]}} & shoot_q_head[h*REC_W+:REC_W]);
      if (shoot_grant[h]) begin
        shoot_pick_hart_s0 = h[HART_SEL_W-1:0];
      end
    end
  end

  // Number the fence and load the broadcast register
  reg [ BSW_SEQ_W-1:0] shoot_seq_q;
  reg                  shoot_fb_valid_q;
  reg [BSW_FMSG_W-1:0] shoot_fb_msg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shoot_seq_q      <= SEQ_FIRST;
      shoot_fb_valid_q <= 1'b0;
      shoot_fb_msg_q   <= {BSW_FMSG_W{1'b0}};
    end else begin
      shoot_fb_valid_q <= shoot_issue;
      if (shoot_issue) begin
        shoot_seq_q <= shoot_seq_q + 1'b1;
        shoot_fb_msg_q <= shoot_pick_s0[BSW_FMSG_W-1:0] | {{BSW_FMSG_W - BSW_SEQ_W{1'b0}}, shoot_seq_q};
      end
    end
  end

  assign fb_valid = shoot_fb_valid_q;
  assign fb_msg   = shoot_fb_msg_q;

  // Register the acknowledgments
  reg [NUM_TARGETS-1:0] shoot_ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shoot_ack_q <= {NUM_TARGETS{1'b0}};
    end else begin
      shoot_ack_q <= {slice_ack, l1_ack};
    end
  end

  // In-flight table, indexed by the low bits of the sequence number
  reg [FLIGHT-1:0] shoot_live_q;
  reg [FLIGHT*NUM_TARGETS-1:0] shoot_mask_q;
  reg [FLIGHT*HART_SEL_W-1:0] shoot_hart_q;
  reg [FLIGHT*LAT_W-1:0] shoot_stamp_q;
  reg [NUM_TARGETS*FLIGHT_W-1:0] shoot_next_q;
  reg [FLIGHT_W-1:0] shoot_head_q;
  wire [FLIGHT_W-1:0] shoot_alloc = shoot_seq_q[FLIGHT_W-1:0];

  // Merge this cycle's acknowledgments into each entry's mask
  reg [FLIGHT*NUM_TARGETS-1:0] shoot_mask_s0;
  reg [FLIGHT-1:0] shoot_complete_s0;

  always @* begin : p_mask
    integer e;
    integer t;
    shoot_mask_s0 = shoot_mask_q;
    for (e = 0; e < FLIGHT; e = e + 1) begin
      for (t = 0; t < NUM_TARGETS; t = t + 1) begin
        if (shoot_ack_q[t] && (shoot_next_q[t*FLIGHT_W+:FLIGHT_W] == e[FLIGHT_W-1:0])) begin
          shoot_mask_s0[e*NUM_TARGETS+t] = 1'b1;
        end
      end
      shoot_complete_s0[e] = shoot_live_q[e] && (&shoot_mask_s0[e*NUM_TARGETS+:NUM_TARGETS]);
    end
  end

  // Retire the oldest fence once every target has acknowledged it
  assign shoot_retire = shoot_complete_s0[shoot_head_q];
  wire [HART_SEL_W-1:0] shoot_retire_hart = shoot_hart_q[shoot_head_q*HART_SEL_W+:HART_SEL_W];

  always @(posedge clk or negedge rst_n) begin : p_flight
    integer t;
    if (!rst_n) begin
      shoot_live_q   <= {FLIGHT{1'b0}};
      shoot_mask_q   <= {FLIGHT * NUM_TARGETS{1'b0}};
      shoot_hart_q   <= {FLIGHT * HART_SEL_W{1'b0}};
      shoot_stamp_q  <= {FLIGHT * LAT_W{1'b0}};
      shoot_next_q   <= {NUM_TARGETS{SEQ_FIRST[FLIGHT_W-1:0]}};
      shoot_head_q   <= SEQ_FIRST[FLIGHT_W-1:0];
      shoot_flight_q <= {FLIGHT_W + 1{1'b0}};
    end else begin
      shoot_mask_q <= shoot_mask_s0;
      for (t = 0; t < NUM_TARGETS; t = t + 1) begin
        if (shoot_ack_q[t]) begin
          shoot_next_q[t*FLIGHT_W+:FLIGHT_W] <= shoot_next_q[t*FLIGHT_W+:FLIGHT_W] + 1'b1;
        end
      end
      if (shoot_retire) begin
        shoot_live_q[shoot_head_q] <= 1'b0;
        shoot_head_q <= shoot_head_q + 1'b1;
      end
      if (shoot_issue) begin
        shoot_live_q[shoot_alloc] <= 1'b1;
        shoot_mask_q[shoot_alloc*NUM_TARGETS+:NUM_TARGETS] <= {NUM_TARGETS{1'b0}};
        shoot_hart_q[shoot_alloc*HART_SEL_W+:HART_SEL_W] <= shoot_pick_hart_s0;
        shoot_stamp_q[shoot_alloc*LAT_W+:LAT_W] <= shoot_pick_s0[BSW_FMSG_W+:LAT_W];
      end
      shoot_flight_q <= shoot_flight_q + {{FLIGHT_W{1'b0}}, shoot_issue} -
          {{FLIGHT_W{1'b0}}, shoot_retire};
    end
  end

  // Pulse done on the retiring fence's hart
  reg [NUM_HARTS-1:0] shoot_done_q;

  always @(posedge clk or negedge rst_n) begin : p_done
    integer h;
    if (!rst_n) begin
      shoot_done_q <= {NUM_HARTS{1'b0}};
    end else begin
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        shoot_done_q[h] <= shoot_retire && (shoot_retire_hart == h[HART_SEL_W-1:0]);
      end
    end
  end

  assign fence_done = shoot_done_q;

  // Report each slice's latency from acceptance to its acknowledgment
  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_lat
      wire [FLIGHT_W-1:0] entry = shoot_next_q[(NUM_L1+g)*FLIGHT_W+:FLIGHT_W];
      reg                 shoot_lat_valid_q;
      reg  [   LAT_W-1:0] shoot_lat_q;

      // The acknowledgment was registered, so it happened one cycle before now
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shoot_lat_valid_q <= 1'b0;
          shoot_lat_q       <= {LAT_W{1'b0}};
        end else begin
          shoot_lat_valid_q <= shoot_ack_q[NUM_L1+g] && shoot_live_q[entry];
          if (shoot_ack_q[NUM_L1+g] && shoot_live_q[entry]) begin
            shoot_lat_q <= shoot_time_q - shoot_stamp_q[entry*LAT_W+:LAT_W] - 1'b1;
          end
        end
      end

      assign lat_valid[g] = shoot_lat_valid_q;
      assign lat_cycles[g*LAT_W+:LAT_W] = shoot_lat_q;
    end
  endgenerate

  // Hold fences while any unit reports an aged stamp. Every flag comes from a flop in its
  // unit, and the OR is registered again, so the hold takes effect two cycles after an entry
  // ages. The age limit leaves room for the two fences that can still be broadcast.
  reg shoot_aged_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shoot_aged_q <= 1'b0;
    end else begin
      shoot_aged_q <= miss_aged || (|l1_aged) || (|slice_aged);
    end
  end

  assign aged_hold = shoot_aged_q;

  // A/D update turns. ac_hold is low only in a turn, and a turn starts only when every
  // accepted fence is done, so no walk that a fence abandons can launch an AtomicCompare after
  // the fence was accepted. Fences queued behind an aged stamp are the one exception. They are
  // broadcast only after the AtomicCompares of the turn have completed.
  reg shoot_turn_q;
  reg shoot_turn_last_q;
  reg [NUM_HARTS-1:0] shoot_owed_q;
  reg shoot_ac_busy_q;
  wire shoot_ac_wait = |ac_waiting;
  wire shoot_accepted = |(fence_valid & fence_ready);
  wire shoot_fence_open = !shoot_guard && !shoot_aged_q;
  wire shoot_open_clear = (shoot_flight_q == {FLIGHT_W + 1{1'b0}}) && !shoot_accepted &&
      ((&shoot_q_empty) || shoot_aged_q);
  wire shoot_owed = |shoot_owed_q;
  wire shoot_turn_start = !shoot_turn_q && shoot_ac_wait && !shoot_owed && shoot_open_clear;
  wire shoot_turn_end = shoot_turn_q && shoot_turn_last_q && !shoot_ac_wait;
  wire shoot_turn_next = shoot_turn_start || (shoot_turn_q && !shoot_turn_end);

  // Owe every fence presented at the end of a turn its acceptance before the next turn, so
  // turns cannot starve a hart
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shoot_turn_q      <= 1'b0;
      shoot_turn_last_q <= 1'b0;
      shoot_owed_q      <= {NUM_HARTS{1'b0}};
      shoot_ac_busy_q   <= 1'b0;
    end else begin
      shoot_turn_q      <= shoot_turn_next;
      shoot_turn_last_q <= shoot_turn_q;
      shoot_ac_busy_q   <= |ac_issued;
      if (shoot_turn_end) begin
        shoot_owed_q <= fence_valid & {NUM_HARTS{shoot_fence_open}};
      end else begin
        shoot_owed_q <= shoot_owed_q & fence_valid & ~fence_ready & {NUM_HARTS{shoot_fence_open}};
      end
    end
  end

  assign ac_hold = !shoot_turn_q;

  // Broadcast only after a full cycle of hold with no AtomicCompare outstanding
  assign shoot_issue_ok = (shoot_flight_q < FLIGHT) && !shoot_turn_q && !shoot_turn_last_q &&
      !shoot_ac_busy_q && !shoot_aged_q;
  assign fence_next_seq = shoot_seq_q;

  // Open each fence port for the next cycle. The hold must be high in this cycle and the
  // next, because ac_issued shows a launch only in the cycle after its decision.
  wire shoot_accept_open = !shoot_turn_q && !shoot_turn_next && !(|ac_issued) &&
      shoot_fence_open && !(shoot_ac_wait && !shoot_owed);
  reg [NUM_HARTS-1:0] shoot_room_s0;
  reg [NUM_HARTS-1:0] shoot_ready_q;

  always @* begin : p_room
    integer h;
    reg [2:0] count;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      count = shoot_q_count[h*3+:3] + {2'b00, fence_valid[h] && fence_ready[h]} -
          {2'b00, shoot_q_pop[h]};
      shoot_room_s0[h] = (count != QUEUE_DEPTH[2:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shoot_ready_q <= {NUM_HARTS{1'b0}};
    end else begin
      shoot_ready_q <= shoot_room_s0 & {NUM_HARTS{shoot_accept_open}};
    end
  end

  assign fence_ready = shoot_ready_q;

endmodule

`default_nettype wire
