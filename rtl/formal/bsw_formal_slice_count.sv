// Slice fence number formal checks
`default_nettype none

module bsw_formal_slice_count (
    input wire clk,
    input wire rst_n,

    // Fence port
    input wire                  fence_valid,
    input wire [BSW_FMSG_W-1:0] fence_msg,
    input wire                  fence_ack,
    input wire                  aged,
    input wire                  ac_hold,
    input wire                  ac_issued,
    input wire                  ac_waiting,
`ifdef BSW_SLICE_NET_CONTRACT
    input wire [ BSW_SEQ_W-1:0] net_fence_seq,
`endif

    // Fence sequencer
    input wire [ BSW_SEQ_W-1:0] sf_seq,
    input wire [           2:0] seq_state,
    input wire [ BSW_SEQ_W-1:0] seq_started,
    input wire [BSW_FMSG_W-1:0] seq_cur,
    input wire [           2:0] seq_queue_count,
    input wire [           1:0] seq_queue_read,
    input wire [           1:0] seq_queue_write,
    input wire [4*BSW_FMSG_W-1:0] seq_queue_msg,

    // Walk unit
    input wire                  walk_finish_q,
    input wire [BSW_FMSG_W-1:0] walk_fence_q,
    input wire                  engine_idle,
    input wire [ BSW_SEQ_W-1:0] engine_stamp,
    input wire [BSW_WRSP_W-1:0] engine_msg,
    input wire                  walk_out_valid,
    input wire [BSW_WRSP_W-1:0] walk_out_msg,

    // MSHR
    input wire                  mshr_eng_busy,
    input wire [BSW_FILL_W-1:0] mshr_eng_result,
    input wire                  mshr_out_valid,
    input wire [BSW_FILL_W-1:0] mshr_out_msg,

    // L2 pipeline and response path
    input wire                                   p2_valid,
    input wire [                  BSW_SEQ_W-1:0] p2_stamp,
    input wire                                   p3_valid,
    input wire [                  BSW_SEQ_W-1:0] p3_stamp,
    input wire [                  BSW_SEQ_W-1:0] p3_started,
    input wire [                            1:0] look_flight,
    input wire                                   queue_push,
    input wire [                            2:0] queue_read,
    input wire [                            2:0] queue_write,
    input wire [                            2:0] queue_count,
    input wire [BSW_L2_RSP_DEPTH*BSW_FILL_W-1:0] queue_msg,
    input wire                                   rsp_out_valid,
    input wire [                 BSW_FILL_W-1:0] rsp_out_msg
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  // Take the lemmas as proved where another task proves them on the same slice
`ifdef BSW_SLICE_COUNT_PROVED
  `define BSW_COUNT_CHECK assume
`else
  `define BSW_COUNT_CHECK assert
`endif

  localparam W = BSW_SEQ_W;
  localparam DEPTH = BSW_L2_RSP_DEPTH;
  localparam WALK_SEQ_LSB = BSW_WRSP_FILL_LSB + BSW_FILL_SEQ_LSB;

  // A held number may lead the finished count by two, as a RETRY carries the started count.
  // Once it is BSW_AGE_LIMIT behind, its place reports it. The budget above that limit is four
  // fences in flight, three broadcasts while the report reaches p_aged_stop, and two for the
  // lead of a RETRY over the P3 stamp in the response queue.
  localparam [W-1:0] ONE = 1;
  localparam [W-1:0] AHEAD = 2;
  localparam [W+1:0] BUDGET = BSW_AGE_LIMIT + 9;

  genvar i;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Follow the broadcasts through the fence contract, shootdown side assumed
  // The A/D hold rules are left out, which only widens what the shootdown unit may do.
  wire [BSW_SEQ_W-1:0] last_seq;
  wire [2:0] open_count;
  wire [BSW_SEQ_W-1:0] acked_seq;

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
      .ac_hold    (ac_hold),
      .ac_issued  (ac_issued),
      .ac_waiting (ac_waiting),
      .last_seq   (last_seq),
      .open_count (open_count),
      .acked_seq  (acked_seq)
  );

  wire aged_q = u_contract_fence.cf_aged_q;
  wire aged_qq = u_contract_fence.cf_aged_qq;

`ifdef BSW_SLICE_NET_CONTRACT
  // Keep the network contract's record of the last broadcast equal to this one
  always @(*) begin
    if (rst_n) l_net_seq : assert (net_fence_seq == last_seq);
  end
`endif

  // Count the broadcasts that the aged report still lets through
  wire [W+1:0] allowance = {{W + 1{1'b0}}, !aged_qq} + {{W + 1{1'b0}}, !aged_q} +
      {{W + 1{1'b0}}, !aged};

  function automatic aged_at(input [W-1:0] count, input [W-1:0] number);
    reg [W-1:0] lag;
    begin
      lag = count - number;
      aged_at = !lag[W-1] && (lag >= BSW_AGE_LIMIT);
    end
  endfunction

  function automatic in_window(input [W-1:0] count, input [W-1:0] number);
    begin
      in_window = ((number - count) <= AHEAD) || ({2'b00, count - number} <= BUDGET);
    end
  endfunction

  function automatic in_budget(input [W-1:0] last, input [W-1:0] number, input [W+1:0] spare);
    begin
      in_budget = ({2'b00, last - number} + spare) <= BUDGET;
    end
  endfunction

  // Tie the sequencer to the broadcasts
  wire seq_busy = (seq_state != 3'd0);
  wire [W-1:0] seq_cur_number = seq_cur[BSW_FMSG_SEQ_LSB+:W];

  always @(*) begin
    if (rst_n) begin
      l_seq_state : `BSW_COUNT_CHECK (seq_state <= 3'd4);
      l_seq_queue : `BSW_COUNT_CHECK ((seq_queue_count <= 3'd4) &&
          (seq_queue_write == seq_queue_read + seq_queue_count[1:0]));
      l_seq_open : `BSW_COUNT_CHECK (open_count == seq_queue_count + {2'd0, seq_busy} + {2'd0, fence_ack});
      l_seq_last : `BSW_COUNT_CHECK (last_seq - sf_seq == {{W - 3{1'b0}}, seq_queue_count} + {{W - 1{1'b0}}, seq_busy});
      l_seq_started : `BSW_COUNT_CHECK (seq_started == sf_seq + {{W - 1{1'b0}}, seq_busy});
      l_seq_cur : `BSW_COUNT_CHECK (!seq_busy || (seq_cur_number == sf_seq + 1'b1));
    end
  end

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_seq_entry
      wire [1:0] place = i[1:0] - seq_queue_read;
      wire [W-1:0] number = seq_queue_msg[i*BSW_FMSG_W+BSW_FMSG_SEQ_LSB+:W];

      always @(*) begin
        if (rst_n && ({1'b0, place} < seq_queue_count)) begin
          l_seq_entry : `BSW_COUNT_CHECK (number == seq_started + 1'b1 + {{W - 2{1'b0}}, place});
        end
      end
    end
  endgenerate

  // Check the numbers of the walk unit
  wire [W-1:0] engine_number = engine_msg[WALK_SEQ_LSB+:W];
  wire [W-1:0] walk_out_number = walk_out_msg[WALK_SEQ_LSB+:W];

  always @(*) begin
    if (rst_n) begin
      l_walk_fence : `BSW_COUNT_CHECK (!walk_finish_q || (walk_fence_q[BSW_FMSG_SEQ_LSB+:W] == sf_seq));
      l_engine_stamp : `BSW_COUNT_CHECK (engine_idle || walk_finish_q || (engine_stamp == sf_seq));
      l_engine_number : `BSW_COUNT_CHECK (engine_idle || (engine_number == sf_seq));
      l_walk_out_window : `BSW_COUNT_CHECK (!walk_out_valid || in_window(sf_seq, walk_out_number));
      l_walk_out_budget : `BSW_COUNT_CHECK (!walk_out_valid || !aged_at(sf_seq, walk_out_number) ||
          in_budget(last_seq, walk_out_number, allowance));
    end
  end

  // Check the numbers of the MSHR
  wire [W-1:0] result_number = mshr_eng_result[BSW_FILL_SEQ_LSB+:W];
  wire [W-1:0] answer_number = mshr_out_msg[BSW_FILL_SEQ_LSB+:W];

  always @(*) begin
    if (rst_n) begin
      l_result_window : `BSW_COUNT_CHECK (!mshr_eng_busy || in_window(sf_seq, result_number));
      l_result_budget : `BSW_COUNT_CHECK (!mshr_eng_busy || !aged_at(sf_seq, result_number) ||
          in_budget(last_seq, result_number, allowance));
      l_answer_window : `BSW_COUNT_CHECK (!mshr_out_valid || in_window(sf_seq, answer_number));
      l_answer_budget : `BSW_COUNT_CHECK (!mshr_out_valid || !aged_at(sf_seq, answer_number) ||
          in_budget(last_seq, answer_number, allowance));
    end
  end

  // Count the first cycles after reset
  // The P2 and P3 stamps load in every cycle without a reset, so they follow the finished count
  // only from the second cycle after reset.
  reg [1:0] live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 2'd0;
    else if (live_q != 2'd2) live_q <= live_q + 2'd1;
  end

  // Check the L2 pipeline stamps
  always @(*) begin
    if (rst_n) begin
      l_live : `BSW_COUNT_CHECK (live_q <= 2'd2);
      l_p2_stamp : `BSW_COUNT_CHECK ((live_q == 2'd0) || ((sf_seq - p2_stamp) <= ONE));
      l_p3_stamp : `BSW_COUNT_CHECK ((live_q != 2'd2) ||
          (((p2_stamp - p3_stamp) <= ONE) && ((sf_seq - p3_stamp) <= AHEAD)));
      l_p3_started : `BSW_COUNT_CHECK ((live_q != 2'd2) || ((p3_started - p3_stamp) <= AHEAD));
      l_p3_live : `BSW_COUNT_CHECK (!(p2_valid || p3_valid) || (live_q == 2'd2));
    end
  end

  // Keep the stamp of the P3 cycle beside each answer in the response queue
  // An answer is the P3 stamp, or for a RETRY the started count, which can lead it by two.
  // Later answers never have an older P3 stamp, so the head's stamp bounds every answer.
  reg [W-1:0] floor_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (queue_push) floor_q[queue_write] <= p3_stamp;
  end

  wire [W-1:0] head_floor = floor_q[queue_read];
  wire [W-1:0] head_number = queue_msg[queue_read*BSW_FILL_W+BSW_FILL_SEQ_LSB+:W];

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_queue_entry
      wire [2:0] place = (i >= queue_read) ? i - queue_read : i + DEPTH - queue_read;
      wire [W-1:0] number = queue_msg[i*BSW_FILL_W+BSW_FILL_SEQ_LSB+:W];
      wire [W-1:0] ahead_floor = floor_q[(i+DEPTH-1)%DEPTH];

      always @(*) begin
        if (rst_n && (place < queue_count)) begin
          l_queue_floor : `BSW_COUNT_CHECK ((floor_q[i] - head_floor) <= (sf_seq - head_floor));
          l_queue_order : `BSW_COUNT_CHECK ((place == 3'd0) || ((floor_q[i] - ahead_floor) <= (sf_seq - ahead_floor)));
          l_queue_number : `BSW_COUNT_CHECK ((number - floor_q[i]) <= AHEAD);
        end
      end
    end
  endgenerate

  // Check the queue pointers and the room kept for lookups in flight
  wire [2:0] queue_used = (queue_write >= queue_read) ? (queue_write - queue_read) :
      (queue_write + DEPTH - queue_read);

  always @(*) begin
    if (rst_n) begin
      l_queue_pointers : `BSW_COUNT_CHECK ((queue_read < DEPTH) && (queue_write < DEPTH) &&
          (queue_count <= DEPTH) &&
          ((queue_count == DEPTH) ? (queue_used == 3'd0) : (queue_used == queue_count)));
      l_queue_room : `BSW_COUNT_CHECK (({1'b0, queue_count} + {2'b00, look_flight}) <= DEPTH);
    end
  end

  wire [W-1:0] tail_floor = floor_q[(queue_write+DEPTH-1)%DEPTH];

  always @(*) begin
    if (rst_n && (queue_count != 3'd0)) begin
      l_queue_live : `BSW_COUNT_CHECK (live_q == 2'd2);
      l_queue_tail : `BSW_COUNT_CHECK ((p3_stamp - tail_floor) <= (sf_seq - tail_floor));
      l_head_window : `BSW_COUNT_CHECK ({2'b00, sf_seq - head_floor} <= BUDGET);
      l_head_budget : `BSW_COUNT_CHECK (!aged_at(sf_seq, head_number) ||
          in_budget(last_seq, head_floor, allowance));
    end
  end

  // Check the answer in the response output register
  wire [W-1:0] fill_number = rsp_out_msg[BSW_FILL_SEQ_LSB+:W];

  always @(*) begin
    if (rst_n) begin
      l_fill_window : `BSW_COUNT_CHECK (!rsp_out_valid || in_window(sf_seq, fill_number));
      l_fill_budget : `BSW_COUNT_CHECK (!rsp_out_valid || !aged_at(sf_seq, fill_number) ||
          in_budget(last_seq, fill_number, allowance));
    end
  end

endmodule

`undef BSW_COUNT_CHECK
`default_nettype wire
