// Shootdown port checks
`default_nettype none

module bsw_formal_twin_shoot #(
    parameter NUM_HARTS  = 1,
    parameter NUM_SLICES = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [  NUM_HARTS-1:0] fence_valid,
    input wire [  NUM_HARTS-1:0] fence_ready,
    input wire [  NUM_HARTS-1:0] fence_done,
    input wire [2*NUM_HARTS-1:0] starve,
    input wire                   fb_valid,
    input wire [ BSW_FMSG_W-1:0] fb_msg,
    input wire [2*NUM_HARTS-1:0] l1_ack,
    input wire [ NUM_SLICES-1:0] slice_ack,
    input wire                   ac_hold,
    input wire [ NUM_SLICES-1:0] ac_issued,
    input wire [ NUM_SLICES-1:0] ac_waiting,
    input wire [  BSW_SEQ_W-1:0] fence_next_seq,
    input wire                   miss_aged,
    input wire [2*NUM_HARTS-1:0] l1_aged,
    input wire [ NUM_SLICES-1:0] slice_aged,
    input wire                   aged_hold
);

  `include "bsw_defs.vh"

  localparam NUM_L1 = 2 * NUM_HARTS;
  localparam NUM_TARGETS = NUM_L1 + NUM_SLICES;

  integer h;
  integer t;
  genvar g;

  // Count fences at the ports
  wire [NUM_TARGETS-1:0] target_ack = {slice_ack, l1_ack};
  wire [NUM_HARTS-1:0] accept = fence_valid & fence_ready;
  wire [BSW_HART_W-1:0] fb_hart = fb_msg[BSW_FMSG_HART_LSB+:BSW_HART_W];

  reg out_of_reset_q;
  reg [BSW_SEQ_W-1:0] sent_all_q;
  reg [BSW_SEQ_W-1:0] done_all_q;
  reg [BSW_SEQ_W-1:0] accepted_q[0:NUM_HARTS-1];
  reg [BSW_SEQ_W-1:0] sent_q[0:NUM_HARTS-1];
  reg [BSW_SEQ_W-1:0] done_q[0:NUM_HARTS-1];
  reg [BSW_SEQ_W-1:0] ack_count_q[0:NUM_TARGETS-1];
  reg [BSW_SEQ_W-1:0] acked_q[0:NUM_TARGETS-1];

  wire [BSW_SEQ_W-1:0] bcast_now = sent_all_q + {{BSW_SEQ_W - 1{1'b0}}, fb_valid};
  wire [BSW_SEQ_W-1:0] done_now = done_all_q + {{BSW_SEQ_W - 1{1'b0}}, |fence_done};
  wire [BSW_SEQ_W-1:0] in_flight = bcast_now - done_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      sent_all_q <= {BSW_SEQ_W{1'b0}};
      done_all_q <= {BSW_SEQ_W{1'b0}};
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        accepted_q[h] <= {BSW_SEQ_W{1'b0}};
        sent_q[h] <= {BSW_SEQ_W{1'b0}};
        done_q[h] <= {BSW_SEQ_W{1'b0}};
      end
      for (t = 0; t < NUM_TARGETS; t = t + 1) begin
        ack_count_q[t] <= {BSW_SEQ_W{1'b0}};
        acked_q[t] <= {BSW_SEQ_W{1'b0}};
      end
    end else begin
      out_of_reset_q <= 1'b1;
      sent_all_q <= bcast_now;
      done_all_q <= done_now;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (accept[h]) accepted_q[h] <= accepted_q[h] + 1'b1;
        if (fb_valid && (fb_hart == h[BSW_HART_W-1:0])) sent_q[h] <= sent_q[h] + 1'b1;
        if (fence_done[h]) done_q[h] <= done_q[h] + 1'b1;
      end
      for (t = 0; t < NUM_TARGETS; t = t + 1) begin
        if (target_ack[t]) ack_count_q[t] <= ack_count_q[t] + 1'b1;
        acked_q[t] <= ack_count_q[t];
      end
    end
  end

  // Delay the port inputs
  reg hold_q;
  reg issued_q;
  reg waiting_q;
  reg starve_q;
  reg aged_any_q;
  reg aged_hold_q;
  reg [NUM_HARTS-1:0] valid_q;
  reg [NUM_HARTS-1:0] ready_q;
  reg open_q;
  reg [NUM_HARTS-1:0] owed_q;
  reg turn_aged_q;

  // Rebuild the owed flags and the cause of a turn from the ports
  wire hold_rise = ac_hold && !hold_q;
  wire hold_fall = !ac_hold && hold_q;
  wire [NUM_HARTS-1:0] owed_now = hold_rise ? (valid_q & {NUM_HARTS{open_q}}) :
      (owed_q & valid_q & ~ready_q & {NUM_HARTS{open_q}});
  wire turn_aged_now = hold_fall ? aged_hold_q : turn_aged_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= 1'b1;
      issued_q    <= 1'b0;
      waiting_q   <= 1'b0;
      starve_q    <= 1'b0;
      aged_any_q  <= 1'b0;
      aged_hold_q <= 1'b0;
      valid_q     <= {NUM_HARTS{1'b0}};
      ready_q     <= {NUM_HARTS{1'b0}};
      open_q      <= 1'b0;
      owed_q      <= {NUM_HARTS{1'b0}};
      turn_aged_q <= 1'b0;
    end else begin
      hold_q      <= ac_hold;
      issued_q    <= |ac_issued;
      waiting_q   <= |ac_waiting;
      starve_q    <= |starve;
      aged_any_q  <= miss_aged || (|l1_aged) || (|slice_aged);
      aged_hold_q <= aged_hold;
      valid_q     <= fence_valid;
      ready_q     <= fence_ready;
      open_q      <= !(|starve) && !aged_hold;
      owed_q      <= owed_now;
      turn_aged_q <= turn_aged_now;
    end
  end

  // Find a target that has acknowledged no fence beyond the last done
  reg done_caught_up;

  always @(*) begin
    done_caught_up = 1'b0;
    for (t = 0; t < NUM_TARGETS; t = t + 1) begin
      if (acked_q[t] == done_now) done_caught_up = 1'b1;
    end
  end

  // Check done against the acknowledgments
  generate
    for (g = 0; g < NUM_TARGETS; g = g + 1) begin : g_done
      a_done_acked :
      assert property (@(posedge clk) !rst_n || (acked_q[g] - done_now <= 8'd4));
    end
  endgenerate

  a_done_prompt :
  assert property (@(posedge clk) !rst_n || done_caught_up);
  a_done_single :
  assert property (@(posedge clk) !rst_n || ((fence_done & (fence_done - 1'b1)) == 0));
  a_done_flight :
  assert property (@(posedge clk) !rst_n || (in_flight <= 8'd4));

  // Check each hart's counts
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_hart
      wire sent_here = fb_valid && (fb_hart == g[BSW_HART_W-1:0]);
      wire [BSW_SEQ_W-1:0] sent_now = sent_q[g] + {{BSW_SEQ_W - 1{1'b0}}, sent_here};
      wire [BSW_SEQ_W-1:0] queued = accepted_q[g] - sent_now;

      a_done_open :
      assert property (@(posedge clk) !rst_n || !fence_done[g] || (sent_q[g] != done_q[g]));
      a_queue_count :
      assert property (@(posedge clk) !rst_n || (queued <= 8'd4));
      a_queue_room :
      assert property (@(posedge clk) !rst_n || !fence_ready[g] || (queued < 8'd4));
      a_ready_wait :
      assert property (@(posedge clk) !rst_n || !fence_ready[g] || !waiting_q || (|owed_q));
      a_turn_accepted :
      assert property (@(posedge clk) !rst_n || ac_hold || turn_aged_now ||
          (accepted_q[g] == done_q[g]));
    end
  endgenerate

  // Check the sequence numbers
  a_next_seq :
  assert property (@(posedge clk) !rst_n || (fence_next_seq == bcast_now + 1'b1));

  // Check the fence ports
  a_ready_reset :
  assert property (@(posedge clk) (rst_n && out_of_reset_q) || (fence_ready == 0));
  a_ready_starve :
  assert property (@(posedge clk) !rst_n || !starve_q || (fence_ready == 0));
  a_ready_aged :
  assert property (@(posedge clk) !rst_n || !aged_hold_q || (fence_ready == 0));

  // Keep fences and AtomicCompares apart
  a_ready_issued :
  assert property (@(posedge clk) !rst_n || (fence_ready == 0) || !issued_q);
  a_ready_hold :
  assert property (@(posedge clk) !rst_n || (fence_ready == 0) || (ac_hold && hold_q));
  a_accept_issued :
  assert property (@(posedge clk) !rst_n || (accept == 0) || (ac_issued == 0));
  a_bcast_issued :
  assert property (@(posedge clk) !rst_n || !fb_valid || ((ac_issued == 0) && !issued_q));
  a_bcast_aged :
  assert property (@(posedge clk) !rst_n || !fb_valid || !aged_hold_q);
  a_turn_idle :
  assert property (@(posedge clk) !rst_n || ac_hold || (bcast_now == done_now));
  a_turn_owed :
  assert property (@(posedge clk) !rst_n || !hold_fall || (owed_q == 0));

  // Check the aged hold
  a_aged_hold :
  assert property (@(posedge clk) !rst_n || (aged_hold == aged_any_q));

endmodule

`default_nettype wire
