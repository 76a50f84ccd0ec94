// Slice exactly-once formal checks
`default_nettype none

module bsw_formal_slice_once #(
    parameter NUM_L1 = 2,
    parameter NUM_SLICES = 2,
    parameter SLICE_INDEX = 0
) (
    input wire clk,
    input wire rst_n,

    // Network ports
    input wire                  miss_valid,
    input wire                  miss_ready,
    input wire [BSW_MISS_W-1:0] miss_msg,
    input wire                  fill_valid,
    input wire                  fill_ready,
    input wire [BSW_FILL_W-1:0] fill_msg,

    // Fence port
    input wire                  fence_valid,
    input wire [BSW_FMSG_W-1:0] fence_msg,
    input wire                  fence_ack,
    input wire                  aged,
    input wire                  ac_hold,
    input wire                  ac_issued,
    input wire                  ac_waiting,

    // Unit checker state
    input wire [BSW_MISS_ID_W-1:0] l2_watch_id,
    input wire [BSW_MISS_ID_W-1:0] mshr_watch_id,
    input wire                     l2_watch_in_mshr,
    input wire                     mshr_watch_open,
    input wire [              1:0] mshr_walk_open,
    input wire [             15:0] walk_open,

    // Places that hold a miss
    input wire [19*BSW_MISS_ID_W-1:0] place_id,
    input wire [                18:0] place_used,
    input wire [   9*BSW_SEQ_W-1:0] place_stamp,

    // Slice fence sequencer
    input wire [2:0] seq_state,
    input wire [2:0] seq_queue_count,
    input wire [1:0] seq_queue_rd,
    input wire [1:0] seq_queue_wr,
    input wire       seq_ack
);

  `include "bsw_defs.vh"

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

`ifdef BSW_SLICE_NET_CONTRACT
  // Network contract, slice side asserted
  localparam NUM_IDS = NUM_L1 << BSW_SLOT_W;

  wire [NUM_IDS-1:0] miss_open;
  wire [NUM_IDS*BSW_SEQ_W-1:0] miss_stamp;
  wire [BSW_SEQ_W-1:0] net_fence_seq;

  bsw_contract_slice #(
      .NUM_L1      (NUM_L1),
      .NUM_SLICES  (NUM_SLICES),
      .SLICE_INDEX (SLICE_INDEX),
      .NET_ASSERT  (0),
      .SLICE_ASSERT(1)
  ) u_contract_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .miss_valid (miss_valid),
      .miss_ready (miss_ready),
      .miss_msg   (miss_msg),
      .fill_valid (fill_valid),
      .fill_ready (fill_ready),
      .fill_msg   (fill_msg),
      .fence_valid(fence_valid),
      .fence_msg  (fence_msg),
      .miss_open  (miss_open),
      .miss_stamp (miss_stamp),
      .fence_seq  (net_fence_seq)
  );

  // Hold every open ID in exactly one place, since the contract checks the fill of every ID
  genvar id;
  genvar pa;
  genvar pb;
  generate
    for (id = 0; id < NUM_IDS; id = id + 1) begin : g_id
      wire [18:0] here;
      for (pa = 0; pa < 19; pa = pa + 1) begin : g_here
        assign here[pa] = place_used[pa] && (place_id[pa*BSW_MISS_ID_W+:BSW_MISS_ID_W] == id);
      end
      always @(*) begin
        if (rst_n) l_id_held : assert ((here != 19'd0) == miss_open[id]);
      end
    end
    for (pa = 0; pa < 19; pa = pa + 1) begin : g_pair
      for (pb = pa + 1; pb < 19; pb = pb + 1) begin : g_other
        always @(*) begin
          if (rst_n && place_used[pa] && place_used[pb]) begin
            l_id_apart :
            assert (place_id[pa*BSW_MISS_ID_W+:BSW_MISS_ID_W] != place_id[pb*BSW_MISS_ID_W+:BSW_MISS_ID_W]);
          end
        end
      end
    end
  endgenerate

  // Keep the stamp of every waiting miss as the network sent it
  // Places 10 to 18 hold miss messages (park buffer, intake buffer, P3, P2, P1), so the age rules
  // of the contract bound each of their stamps.
  genvar waiting;
  generate
    for (waiting = 10; waiting < 19; waiting = waiting + 1) begin : g_waiting
      wire [BSW_MISS_ID_W-1:0] held_id = place_id[waiting*BSW_MISS_ID_W+:BSW_MISS_ID_W];
      wire [BSW_SEQ_W-1:0] held_stamp = place_stamp[(waiting-10)*BSW_SEQ_W+:BSW_SEQ_W];
      wire [BSW_SEQ_W-1:0] sent_stamp = miss_stamp[held_id*BSW_SEQ_W+:BSW_SEQ_W];

      always @(*) begin
        if (rst_n && place_used[waiting]) l_stamp_held : assert (held_stamp == sent_stamp);
      end
    end
  endgenerate

  genvar place_known;
  generate
    for (place_known = 0; place_known < 19; place_known = place_known + 1) begin : g_place
      always @(*) begin
        if (rst_n && place_used[place_known]) begin
          l_id_known : assert (place_id[place_known*BSW_MISS_ID_W+:BSW_MISS_ID_W] < NUM_IDS);
        end
      end
    end
  endgenerate

`endif

`ifdef BSW_SLICE_FENCE_CONTRACT
  // Fence contract, target side asserted
  wire [BSW_SEQ_W-1:0] last_seq;
  wire [2:0] open_count;
  wire [BSW_SEQ_W-1:0] acked_seq;

  bsw_contract_fence #(
      .SHOOT_ASSERT (0),
      .TARGET_ASSERT(1),
      .SLICE        (1)
  ) u_contract_fence (
      .clk        (clk),
      .rst_n      (rst_n),
      .fence_valid(fence_valid),
      .fence_msg  (fence_msg),
      .fence_ack  (fence_ack),
      .aged       (aged),
      .ac_hold    (ac_hold),
      .ac_issued  (ac_issued),
      .ac_waiting (ac_waiting),
      .last_seq   (last_seq),
      .open_count (open_count),
      .acked_seq  (acked_seq)
  );

  // Count the fences taken and not yet acknowledged in the slice's sequencer
  wire [1:0] seq_queue_used = seq_queue_wr - seq_queue_rd;
  wire [2:0] seq_open = seq_queue_count + {2'd0, seq_state != 3'd0} + {2'd0, seq_ack};

  always @(*) begin
    if (rst_n) begin
      l_seq_state : assert (seq_state <= 3'd4);
      l_seq_queue : assert ((seq_queue_count <= 3'd4) && (seq_queue_used == seq_queue_count[1:0]));
      l_seq_open : assert (open_count == seq_open);
    end
  end
`endif

  // Keep the network's miss and the slice's fill until taken
  reg                  miss_hold_q;
  reg [BSW_MISS_W-1:0] miss_msg_q;
  reg                  fill_hold_q;
  reg [BSW_FILL_W-1:0] fill_msg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_hold_q <= 1'b0;
      miss_msg_q  <= {BSW_MISS_W{1'b0}};
      fill_hold_q <= 1'b0;
      fill_msg_q  <= {BSW_FILL_W{1'b0}};
    end else begin
      miss_hold_q <= miss_valid && !miss_ready;
      miss_msg_q  <= miss_msg;
      fill_hold_q <= fill_valid && !fill_ready;
      fill_msg_q  <= fill_msg;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // Take the network rules from the contract text where it is bound
`ifdef BSW_SLICE_NET_CONTRACT
      a_miss_stable : assert (!miss_hold_q || (miss_valid && (miss_msg == miss_msg_q)));
`else
      a_miss_stable : assume (!miss_hold_q || (miss_valid && (miss_msg == miss_msg_q)));
`endif
      p_fill_stable : assert (!fill_hold_q || (fill_valid && (fill_msg == fill_msg_q)));

      // Check one watched ID in every unit, and tie the units' views of their ports together
      a_one_watch : assume (l2_watch_id == mshr_watch_id);
      l_mshr_view : assert (l2_watch_in_mshr == mshr_watch_open);
      l_walk_view : assert (walk_open == {14'd0, mshr_walk_open});
    end
  end

`ifdef BSW_COVER_SLICE
  // Reach an answer of the watched miss that came back from a walk
  reg walked;
  wire [BSW_MISS_ID_W-1:0] fill_id = fill_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walked <= 1'b0;
    else if (l2_watch_in_mshr) walked <= 1'b1;
  end

  always @(*) begin
    if (rst_n) begin
      c_walk_answer : cover (walked && fill_valid && fill_ready && (fill_id == l2_watch_id));
    end
  end
`endif

endmodule

`default_nettype wire
