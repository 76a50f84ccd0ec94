// Shootdown formal checks
`default_nettype none

module bsw_formal_shoot #(
    parameter NUM_HARTS  = 1,
    parameter NUM_SLICES = 2
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [                 NUM_HARTS-1:0] fence_valid,
    input wire [                 NUM_HARTS-1:0] fence_ready,
    input wire [                 NUM_HARTS-1:0] fence_done,
    input wire [NUM_HARTS*BSW_FENCE_TYPE_W-1:0] fence_type,
    input wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs1,
    input wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs2,
    input wire [                 NUM_HARTS-1:0] fence_rs1_x0,
    input wire [                 NUM_HARTS-1:0] fence_rs2_x0,
    input wire [                 NUM_HARTS-1:0] fence_virt,
    input wire [      NUM_HARTS*BSW_VMID_W-1:0] fence_vmid,
    input wire [                 NUM_HARTS-1:0] bcast_en,
    input wire [               2*NUM_HARTS-1:0] starve,
    input wire                                  fb_valid,
    input wire [                BSW_FMSG_W-1:0] fb_msg,
    input wire [               2*NUM_HARTS-1:0] l1_ack,
    input wire [                NUM_SLICES-1:0] slice_ack,
    input wire                                  ac_hold,
    input wire [                NUM_SLICES-1:0] ac_issued,
    input wire [                NUM_SLICES-1:0] ac_waiting,
    input wire [                 BSW_SEQ_W-1:0] fence_next_seq,
    input wire                                  miss_aged,
    input wire [               2*NUM_HARTS-1:0] l1_aged,
    input wire [                NUM_SLICES-1:0] slice_aged,
    input wire                                  aged_hold,
    input wire [                           2:0] flight,
    input wire [                           1:0] head,
    input wire [                           3:0] live,
    input wire [              4*HART_SEL_W-1:0] hart,
    input wire [             4*NUM_TARGETS-1:0] mask,
    input wire [             2*NUM_TARGETS-1:0] next,
    input wire [               NUM_TARGETS-1:0] ack_q,
    input wire                                  turn_last,
    input wire [                 NUM_HARTS-1:0] owed,
    input wire                                  ac_busy
);

  `include "bsw_defs.vh"

  localparam NUM_L1 = 2 * NUM_HARTS;
  localparam NUM_TARGETS = NUM_L1 + NUM_SLICES;
  localparam LAT_W = 16;
  localparam HART_SEL_W = (NUM_HARTS > 1) ? $clog2(NUM_HARTS) : 1;

  genvar g;
  genvar h;
  genvar e;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Check the contract of every fence target
  wire [NUM_TARGETS-1:0] target_ack = {slice_ack, l1_ack};
  wire [NUM_TARGETS-1:0] target_aged = {slice_aged, l1_aged};
  wire [NUM_TARGETS-1:0] target_issued = {ac_issued, {NUM_L1{1'b0}}};
  wire [NUM_TARGETS-1:0] target_waiting = {ac_waiting, {NUM_L1{1'b0}}};
  wire [NUM_TARGETS*BSW_SEQ_W-1:0] target_last;
  wire [NUM_TARGETS*3-1:0] target_open;
  wire [NUM_TARGETS*BSW_SEQ_W-1:0] target_acked;

  generate
    for (g = 0; g < NUM_TARGETS; g = g + 1) begin : g_target
      bsw_contract_fence #(
          .SHOOT_ASSERT (1),
          .TARGET_ASSERT(0),
          .SLICE        (g >= NUM_L1)
      ) u_contract (
          .clk        (clk),
          .rst_n      (rst_n),
          .fence_valid(fb_valid),
          .fence_msg  (fb_msg),
          .fence_ack  (target_ack[g]),
          .aged       (target_aged[g]),
          .ac_hold    (ac_hold),
          .ac_issued  (target_issued[g]),
          .ac_waiting (target_waiting[g]),
          .last_seq   (target_last[g*BSW_SEQ_W+:BSW_SEQ_W]),
          .open_count (target_open[g*3+:3]),
          .acked_seq  (target_acked[g*BSW_SEQ_W+:BSW_SEQ_W])
      );
    end
  endgenerate

  // Check the count contract with the network
  wire [BSW_SEQ_W-1:0] count_last;

  bsw_contract_count #(
      .SHOOT_ASSERT(1),
      .NET_ASSERT  (0)
  ) u_contract_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .fence_valid   (fb_valid),
      .fence_msg     (fb_msg),
      .fence_next_seq(fence_next_seq),
      .miss_aged     (miss_aged),
      .fence_last    (count_last)
  );

  a_lemma_count_last :
  assert property (@(posedge clk) !rst_n || (count_last == u_twin.sent_all_q));

  // Check the port rules
  bsw_formal_twin_shoot #(
      .NUM_HARTS (NUM_HARTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_twin (
      .clk           (clk),
      .rst_n         (rst_n),
      .fence_valid   (fence_valid),
      .fence_ready   (fence_ready),
      .fence_done    (fence_done),
      .starve        (starve),
      .fb_valid      (fb_valid),
      .fb_msg        (fb_msg),
      .l1_ack        (l1_ack),
      .slice_ack     (slice_ack),
      .ac_hold       (ac_hold),
      .ac_issued     (ac_issued),
      .ac_waiting    (ac_waiting),
      .fence_next_seq(fence_next_seq),
      .miss_aged     (miss_aged),
      .l1_aged       (l1_aged),
      .slice_aged    (slice_aged),
      .aged_hold     (aged_hold)
  );

  wire [BSW_SEQ_W-1:0] bcast_now = u_twin.bcast_now;
  wire [BSW_SEQ_W-1:0] done_now = u_twin.done_now;
  wire [BSW_SEQ_W-1:0] in_flight = u_twin.in_flight;
  wire turn_aged_now = u_twin.turn_aged_now;

  // Relate the counts to the in-flight table
  a_lemma_flight :
  assert property (@(posedge clk) !rst_n || (flight == in_flight[2:0]));
  a_lemma_head :
  assert property (@(posedge clk) !rst_n || (head == done_now[1:0] + 2'd1));
  a_lemma_msg_seq :
  assert property (@(posedge clk) !rst_n ||
      (fb_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == fence_next_seq - 1'b1));

  generate
    for (g = 0; g < NUM_TARGETS; g = g + 1) begin : g_target_lemma
      wire [BSW_SEQ_W-1:0] acked_now = target_acked[g*BSW_SEQ_W+:BSW_SEQ_W];

      a_lemma_last :
      assert property (@(posedge clk) !rst_n ||
          (target_last[g*BSW_SEQ_W+:BSW_SEQ_W] == u_twin.sent_all_q));
      a_lemma_acked :
      assert property (@(posedge clk) !rst_n || (acked_now == u_twin.ack_count_q[g]));
      a_lemma_open :
      assert property (@(posedge clk) !rst_n || (target_open[g*3+:3] <= 3'd4));
      a_lemma_ack_reg :
      assert property (@(posedge clk) !rst_n ||
          (acked_now == u_twin.acked_q[g] + {{BSW_SEQ_W - 1{1'b0}}, ack_q[g]}));
      a_lemma_next :
      assert property (@(posedge clk) !rst_n || (next[g*2+:2] == u_twin.acked_q[g][1:0] + 2'd1));
      a_lemma_behind :
      assert property (@(posedge clk) !rst_n || (bcast_now - u_twin.acked_q[g] <= BSW_SEQ_W'(4)));
    end

    // An entry's fence is acknowledged by a target when it lies before the target's count
    for (e = 0; e < 4; e = e + 1) begin : g_entry
      wire [1:0] offset = e[1:0] - head;
      wire [BSW_SEQ_W-1:0] place = {{BSW_SEQ_W - 2{1'b0}}, offset};

      a_lemma_live :
      assert property (@(posedge clk) !rst_n || (live[e] == ({1'b0, offset} < flight)));

      for (g = 0; g < NUM_TARGETS; g = g + 1) begin : g_mask
        a_lemma_mask :
        assert property (@(posedge clk) !rst_n || !live[e] ||
            (mask[e*NUM_TARGETS+g] == (place < u_twin.acked_q[g] - done_now)));
      end
    end
  endgenerate

  // Relate each hart's queue and fences in flight to the counts
  wire [1:0] last_entry = fence_next_seq[1:0] - 2'd1;
  wire [BSW_HART_W-1:0] last_hart = hart[last_entry*HART_SEL_W+:HART_SEL_W];
  wire [BSW_SEQ_W-1:0] sent_total[0:NUM_HARTS];
  wire [BSW_SEQ_W-1:0] done_total[0:NUM_HARTS];
  wire [NUM_HARTS-1:0] queue_empty;

  assign sent_total[0] = {BSW_SEQ_W{1'b0}};
  assign done_total[0] = {BSW_SEQ_W{1'b0}};

  generate
    for (e = 0; e < 4; e = e + 1) begin : g_entry_hart
      a_lemma_hart :
      assert property (@(posedge clk) !rst_n || (hart[e*HART_SEL_W+:HART_SEL_W] < NUM_HARTS));
    end
  endgenerate

  a_lemma_last_hart :
  assert property (@(posedge clk) !rst_n || (u_twin.fb_hart == last_hart));

  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_hart
      wire [2:0] count = bsw_shoot.g_hart[h].u_queue.fifo_count;
      wire [1:0] rd_ptr = bsw_shoot.g_hart[h].u_queue.fifo_rd_ptr;
      wire [1:0] wr_ptr = bsw_shoot.g_hart[h].u_queue.fifo_wr_ptr;
      wire [BSW_SEQ_W-1:0] queued = u_twin.g_hart[h].queued;
      wire [BSW_SEQ_W-1:0] sent_now = u_twin.g_hart[h].sent_now;
      reg [2:0] live_count;
      integer slot;

      always @(*) begin
        live_count = 3'd0;
        for (slot = 0; slot < 4; slot = slot + 1) begin
          if (live[slot] && (hart[slot*HART_SEL_W+:HART_SEL_W] == h))
            live_count = live_count + 3'd1;
        end
      end

      assign sent_total[h+1] = sent_total[h] + u_twin.sent_q[h];
      assign done_total[h+1] = done_total[h] + u_twin.done_q[h];

      assign queue_empty[h]  = (count == 3'd0);

      a_lemma_queue :
      assert property (@(posedge clk) !rst_n || ((queued <= BSW_SEQ_W'(4)) && (count == queued[2:0])));
      a_lemma_queue_ptr :
      assert property (@(posedge clk) !rst_n || (wr_ptr == rd_ptr + count[1:0]));
      a_lemma_in_flight :
      assert property (@(posedge clk) !rst_n ||
          (sent_now - u_twin.done_q[h] - fence_done[h] == BSW_SEQ_W'(live_count)));
      a_lemma_open :
      assert property (@(posedge clk) !rst_n ||
          (u_twin.accepted_q[h] - u_twin.done_q[h] == queued + BSW_SEQ_W'(live_count) + fence_done[h]));

      for (e = 0; e < 4; e = e + 1) begin : g_queue_entry
        wire [1:0] offset = e[1:0] - rd_ptr;
        wire [BSW_FMSG_W+LAT_W-1:0] entry = bsw_shoot.g_hart[h].u_queue.fifo_mem[e];

        a_lemma_queue_entry :
        assert property (@(posedge clk) !rst_n || ({1'b0, offset} >= count) ||
            ((entry[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == 0) &&
             (entry[BSW_FMSG_HART_LSB+:BSW_HART_W] == h)));
      end
    end
  endgenerate

  a_lemma_sent_sum :
  assert property (@(posedge clk) !rst_n || (sent_total[NUM_HARTS] == u_twin.sent_all_q));
  a_lemma_done_sum :
  assert property (@(posedge clk) !rst_n || (done_total[NUM_HARTS] == u_twin.done_all_q));

  // Watch one fence from its broadcast to its done
  // The sequence number is a free constant, so every fence is covered. The done of the watched
  // fence must pulse on the hart that the fence was broadcast for.
  wire [31:0] watch_seq_free;
  wire [BSW_SEQ_W-1:0] watch_seq = watch_seq_free[BSW_SEQ_W-1:0];

  bsw_formal_anyconst u_watch_seq (.value(watch_seq_free));

  reg [BSW_HART_W-1:0] watch_hart_q;

  wire watch_sent = fb_valid && (fb_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq);
  wire [BSW_HART_W-1:0] watch_hart = watch_sent ? u_twin.fb_hart : watch_hart_q;
  wire [BSW_SEQ_W-1:0] watch_place = watch_seq - done_now - 1'b1;
  wire watch_in_flight = watch_place < in_flight;
  wire [BSW_HART_W-1:0] watch_entry_hart = hart[watch_seq[1:0]*HART_SEL_W+:HART_SEL_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_hart_q <= {BSW_HART_W{1'b0}};
    end else begin
      watch_hart_q <= watch_hart;
    end
  end

  a_done_hart :
  assert property (@(posedge clk) !rst_n || (fence_done == 0) || (done_now != watch_seq) ||
      fence_done[watch_hart_q]);
  a_lemma_watch_hart :
  assert property (@(posedge clk) !rst_n || !watch_in_flight || (watch_entry_hart == watch_hart));

  // Check the operands of one accepted fence in its broadcast
  // The n-th fence accepted from the watched hart must be that hart's n-th broadcast. Its fields
  // are decoded from the port by the form table of the interface specification, and only the
  // fields that its form uses are compared.
  wire [31:0] watch_cmd_free;
  wire [31:0] watch_index_free;

  bsw_formal_anyconst u_watch_cmd (.value(watch_cmd_free));
  bsw_formal_anyconst u_watch_index (.value(watch_index_free));

  wire [HART_SEL_W-1:0] cmd_hart = watch_cmd_free[HART_SEL_W-1:0];
  wire [ BSW_SEQ_W-1:0] cmd_index = watch_index_free[BSW_SEQ_W-1:0];

  always @(*) begin
    assume (cmd_hart < NUM_HARTS);
  end

  reg [BSW_FMSG_W-1:0] cmd_value;
  reg [BSW_FMSG_W-1:0] cmd_care;

  always @(*) begin : p_cmd_decode
    reg [BSW_FENCE_TYPE_W-1:0] kind;
    reg [BSW_XLEN-1:0] rs1;
    reg [BSW_XLEN-1:0] rs2;
    reg nop;
    reg gvma;
    reg vvma;
    reg virt;
    reg use_addr;
    reg use_asid;
    kind = fence_type[cmd_hart*BSW_FENCE_TYPE_W+:BSW_FENCE_TYPE_W];
    rs1 = fence_rs1[cmd_hart*BSW_XLEN+:BSW_XLEN];
    rs2 = fence_rs2[cmd_hart*BSW_XLEN+:BSW_XLEN];
    nop = (kind == BSW_FENCE_W_INVAL) || (kind == BSW_FENCE_INVAL_IR);
    gvma = (kind == BSW_FENCE_HFENCE_GVMA) || (kind == BSW_FENCE_HINVAL_GVMA);
    vvma = (kind == BSW_FENCE_HFENCE_VVMA) || (kind == BSW_FENCE_HINVAL_VVMA);
    virt = gvma || vvma || (!nop && fence_virt[cmd_hart]);
    use_addr = !nop && !fence_rs1_x0[cmd_hart];
    use_asid = !nop && !gvma && !fence_rs2_x0[cmd_hart];
    cmd_value = {BSW_FMSG_W{1'b0}};
    cmd_care = {BSW_FMSG_W{1'b0}};

    cmd_value[BSW_FMSG_TYPE_LSB+:BSW_FENCE_TYPE_W] = kind;
    cmd_value[BSW_FMSG_HART_LSB+:BSW_HART_W] = cmd_hart;
    cmd_value[BSW_FMSG_BCAST_BIT] = bcast_en[cmd_hart];
    cmd_value[BSW_FMSG_NOP_BIT] = nop;
    cmd_value[BSW_FMSG_VIRT_BIT] = virt;
    cmd_value[BSW_FMSG_GSTAGE_BIT] = gvma;
    cmd_value[BSW_FMSG_USE_ADDR_BIT] = use_addr;
    cmd_value[BSW_FMSG_USE_ASID_BIT] = use_asid;
    cmd_care[BSW_FMSG_TYPE_LSB+:BSW_FENCE_TYPE_W] = {BSW_FENCE_TYPE_W{1'b1}};
    cmd_care[BSW_FMSG_HART_LSB+:BSW_HART_W] = {BSW_HART_W{1'b1}};
    cmd_care[BSW_FMSG_BCAST_BIT] = 1'b1;
    cmd_care[BSW_FMSG_NOP_BIT] = 1'b1;
    cmd_care[BSW_FMSG_VIRT_BIT] = !nop;
    cmd_care[BSW_FMSG_GSTAGE_BIT] = !nop;
    cmd_care[BSW_FMSG_USE_ADDR_BIT] = !nop;
    cmd_care[BSW_FMSG_USE_ASID_BIT] = !nop;

    // Take the page from bits 49 to 12 of the address, where a GVMA operand is shifted by two
    if (use_addr) begin
      cmd_value[BSW_FMSG_VPN_LSB+:BSW_VPN_W] = gvma ? rs1[10+:BSW_VPN_W] : rs1[12+:BSW_VPN_W];
      cmd_care[BSW_FMSG_VPN_LSB+:BSW_VPN_W]  = {BSW_VPN_W{1'b1}};
    end
    if (use_asid) begin
      cmd_value[BSW_FMSG_ASID_LSB+:BSW_ASID_W] = rs2[BSW_ASID_W-1:0];
      cmd_care[BSW_FMSG_ASID_LSB+:BSW_ASID_W]  = {BSW_ASID_W{1'b1}};
    end
    if (gvma) begin
      cmd_value[BSW_FMSG_ALL_VMID_BIT] = fence_rs2_x0[cmd_hart];
      cmd_care[BSW_FMSG_ALL_VMID_BIT]  = 1'b1;
    end
    if (gvma && !fence_rs2_x0[cmd_hart]) begin
      cmd_value[BSW_FMSG_VMID_LSB+:BSW_VMID_W] = rs2[BSW_VMID_W-1:0];
      cmd_care[BSW_FMSG_VMID_LSB+:BSW_VMID_W]  = {BSW_VMID_W{1'b1}};
    end else if (virt && !gvma) begin
      cmd_value[BSW_FMSG_VMID_LSB+:BSW_VMID_W] = fence_vmid[cmd_hart*BSW_VMID_W+:BSW_VMID_W];
      cmd_care[BSW_FMSG_VMID_LSB+:BSW_VMID_W]  = {BSW_VMID_W{1'b1}};
    end
  end

  // Record the watched fence at its acceptance
  reg cmd_taken_q;
  reg [BSW_FMSG_W-1:0] cmd_value_q;
  reg [BSW_FMSG_W-1:0] cmd_care_q;

  wire cmd_accept = fence_valid[cmd_hart] && fence_ready[cmd_hart] &&
      (u_twin.accepted_q[cmd_hart] == cmd_index);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_taken_q <= 1'b0;
      cmd_value_q <= {BSW_FMSG_W{1'b0}};
      cmd_care_q  <= {BSW_FMSG_W{1'b0}};
    end else if (cmd_accept) begin
      cmd_taken_q <= 1'b1;
      cmd_value_q <= cmd_value;
      cmd_care_q  <= cmd_care;
    end
  end

  wire cmd_sent = fb_valid && (u_twin.fb_hart == cmd_hart) && (u_twin.sent_q[cmd_hart] == cmd_index);

`ifdef BSW_CHECK_MSG
  // Hold the recorded fields in the queue entry of the watched fence
  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_cmd_hart
      wire [1:0] rd_ptr = bsw_shoot.g_hart[h].u_queue.fifo_rd_ptr;
      wire [2:0] count = bsw_shoot.g_hart[h].u_queue.fifo_count;
      wire [BSW_SEQ_W-1:0] sent_now = u_twin.g_hart[h].sent_now;
      wire [BSW_SEQ_W-1:0] cmd_place = cmd_index - sent_now;
      wire cmd_queued = (cmd_hart == h) && (cmd_place < BSW_SEQ_W'(count));

      a_lemma_cmd_taken :
      assert property (@(posedge clk) !rst_n || !cmd_queued || cmd_taken_q);

      for (e = 0; e < 4; e = e + 1) begin : g_cmd_entry
        wire [1:0] offset = e[1:0] - rd_ptr;
        wire [BSW_FMSG_W+LAT_W-1:0] entry = bsw_shoot.g_hart[h].u_queue.fifo_mem[e];

        a_lemma_cmd_entry :
        assert property (@(posedge clk) !rst_n || !cmd_queued ||
            (cmd_place != {6'd0, offset}) ||
            (((entry[BSW_FMSG_W-1:0] ^ cmd_value_q) & cmd_care_q) == {BSW_FMSG_W{1'b0}}));
      end
    end
  endgenerate

  a_msg_operands :
  assert property (@(posedge clk) !rst_n || !cmd_sent ||
      (cmd_taken_q && (((fb_msg ^ cmd_value_q) & cmd_care_q) == {BSW_FMSG_W{1'b0}})));
`endif

  // Relate the turn state to the port monitors
  a_lemma_turn_last :
  assert property (@(posedge clk) !rst_n || (turn_last == !u_twin.hold_q));
  a_lemma_ac_busy :
  assert property (@(posedge clk) !rst_n || (ac_busy == u_twin.issued_q));
  a_lemma_owed :
  assert property (@(posedge clk) !rst_n || (owed == u_twin.owed_now));
  a_lemma_turn_flight :
  assert property (@(posedge clk) !rst_n || ac_hold || ((flight == 3'd0) && !fb_valid));
  a_lemma_turn_queue :
  assert property (@(posedge clk) !rst_n || ac_hold || turn_aged_now || (&queue_empty));

  // Reach the corners
  c_done :
  cover property (@(posedge clk) rst_n && (fence_done != 0));
  c_flight_full :
  cover property (@(posedge clk) rst_n && (in_flight == BSW_SEQ_W'(4)));
  c_queue_full :
  cover property (@(posedge clk) rst_n && (u_twin.g_hart[0].queued == BSW_SEQ_W'(4)) && (in_flight == BSW_SEQ_W'(4)));
  c_turn :
  cover property (@(posedge clk) rst_n && u_twin.hold_fall && (u_twin.done_all_q != 0));
  c_turn_aged :
  cover property (@(posedge clk) rst_n && !ac_hold && turn_aged_now && !(&queue_empty));
  c_harts_mixed :
  cover property (@(posedge clk) rst_n && (g_hart[0].live_count != 0) &&
      (g_hart[NUM_HARTS-1].live_count != 0) && fence_done[NUM_HARTS-1]);
  c_msg_vvma :
  cover property (@(posedge clk) rst_n && cmd_sent && cmd_value_q[BSW_FMSG_BCAST_BIT] &&
      cmd_value_q[BSW_FMSG_USE_ADDR_BIT] && cmd_value_q[BSW_FMSG_USE_ASID_BIT] &&
      cmd_value_q[BSW_FMSG_VIRT_BIT] && (cmd_hart == NUM_HARTS - 1));
  c_msg_gvma :
  cover property (@(posedge clk) rst_n && cmd_sent && cmd_value_q[BSW_FMSG_GSTAGE_BIT] &&
      !cmd_value_q[BSW_FMSG_ALL_VMID_BIT] && (cmd_index != 0));
  c_accept_owed :
  cover property (@(posedge clk) rst_n && ((fence_valid & fence_ready) != 0) && u_twin.waiting_q);

endmodule

`default_nettype wire
