// Slice fence sequencer formal checks
`default_nettype none

module bsw_formal_l2_fence (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  fence_valid,
    input wire [BSW_FMSG_W-1:0] fence_msg,
    input wire                  fence_ack,
    input wire                  sf_start_valid,
    input wire                  sf_finish_valid,
    input wire [BSW_FMSG_W-1:0] sf_msg,
    input wire [ BSW_SEQ_W-1:0] sf_seq,
    input wire                  fence_busy,
    input wire [ BSW_SEQ_W-1:0] fence_started,
    input wire [BSW_FMSG_W-1:0] fence_cur,
    input wire                  queue_full,
    input wire [           2:0] queue_count,
    input wire [           1:0] queue_read,
    input wire [           1:0] queue_write,
    input wire [BSW_FMSG_W-1:0] queue_entry_0,
    input wire [BSW_FMSG_W-1:0] queue_entry_1,
    input wire [BSW_FMSG_W-1:0] queue_entry_2,
    input wire [BSW_FMSG_W-1:0] queue_entry_3
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Fence contract, target side asserted
  wire [BSW_SEQ_W-1:0] sent_seq;
  wire [          2:0] open_count;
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
      .aged       (1'b0),
      .ac_hold    (1'b1),
      .ac_issued  (1'b0),
      .ac_waiting (1'b0),
      .last_seq   (sent_seq),
      .open_count (open_count),
      .acked_seq  (acked_seq)
  );

  // Sequencer contract, sequencer side asserted
  wire                  seq_busy;
  wire                  seq_start;
  wire [BSW_FMSG_W-1:0] seq_msg;

  /* verilator lint_off PINCONNECTEMPTY */
  bsw_contract_seq #(
      .SEQ_ASSERT(1)
  ) u_contract_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .sf_start_valid (sf_start_valid),
      .sf_finish_valid(sf_finish_valid),
      .sf_msg         (sf_msg),
      .sf_seq         (sf_seq),
      .seq_busy       (seq_busy),
      .seq_start      (seq_start),
      .seq_finish     (),
      .seq_msg        (seq_msg),
      .seq_finished   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Remember the message of the fence in progress
  reg                   start_q;
  reg  [BSW_FMSG_W-1:0] start_msg_q;
  wire [ BSW_SEQ_W-1:0] sf_msg_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q     <= 1'b0;
      start_msg_q <= {BSW_FMSG_W{1'b0}};
    end else begin
      start_q <= sf_start_valid;
      if (sf_start_valid) start_msg_q <= sf_msg;
    end
  end

  // Check the fence counts
  always @(*) begin
    if (rst_n) begin
      p_no_overflow : assert (!fence_valid || !queue_full);
      p_finished_count : assert (sf_seq == acked_seq + fence_ack);
      p_started_count : assert (fence_started == sf_seq + fence_busy);
      p_start_next : assert (!sf_start_valid || (sf_msg_seq == sf_seq + 1'b1));
      p_start_finish_apart : assert (!(sf_start_valid && sf_finish_valid));
      p_finish_busy : assert (!sf_finish_valid || (fence_busy && !start_q));
      p_msg_stable : assert (!fence_busy || (sf_msg == start_msg_q));
      p_msg_started : assert (!fence_busy || (sf_msg_seq == fence_started));
    end
  end

`ifdef BSW_CHECK_LEMMA
  integer k;

  function automatic [BSW_SEQ_W-1:0] queue_seq(input [1:0] slot);
    case (slot)
      2'd0: queue_seq = queue_entry_0[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      2'd1: queue_seq = queue_entry_1[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      2'd2: queue_seq = queue_entry_2[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      default: queue_seq = queue_entry_3[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
    endcase
  endfunction

  // Relate the queue to the fences in flight
  always @(*) begin
    if (rst_n) begin
      assert (open_count == queue_count + fence_busy + fence_ack);
      assert ((seq_busy == fence_busy) && (seq_start == start_q));
      assert (!fence_busy || (seq_msg == fence_cur));
      assert (open_count <= BSW_L2_FENCE_DEPTH);
      assert (!fence_busy || (fence_cur == start_msg_q));
      assert (sent_seq == fence_started + queue_count);
      assert (queue_write == queue_read + queue_count[1:0]);
      for (k = 0; k < BSW_L2_FENCE_DEPTH; k = k + 1) begin
        if (k < queue_count) begin
          assert (queue_seq(queue_read + k[1:0]) == fence_started + 1'b1 + k[BSW_SEQ_W-1:0]);
        end
      end
    end
  end
`endif

endmodule

`default_nettype wire
