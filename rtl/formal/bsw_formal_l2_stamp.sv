// L2 answer stamp formal checks
`default_nettype none

module bsw_formal_l2_stamp (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  sf_start_valid,
    input wire                  sf_finish_valid,
    input wire [ BSW_SEQ_W-1:0] sf_seq,
    input wire [ BSW_SEQ_W-1:0] fence_started,
    input wire [           2:0] fence_state,
    input wire                  rsp_push,
    input wire [BSW_FILL_W-1:0] rsp_push_msg,
    input wire [BSW_MISS_W-1:0] p3_miss,
    input wire                  p2_valid,
    input wire                  p3_valid,
    input wire [ BSW_SEQ_W-1:0] p2_stamp,
    input wire [ BSW_SEQ_W-1:0] p3_stamp,
    input wire [ BSW_SEQ_W-1:0] p3_started
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam [BSW_SEQ_W-1:0] HALF = BSW_SEQ_W'(1 << (BSW_SEQ_W - 1));

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Count cycles since the last start and finish, up to three
  reg [1:0] since_start_q;
  reg [1:0] since_finish_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q  <= 2'd3;
      since_finish_q <= 2'd3;
    end else begin
      since_start_q  <= sf_start_valid ? 2'd1 : (since_start_q == 2'd3) ? 2'd3 : since_start_q + 2'd1;
      since_finish_q <= sf_finish_valid ? 2'd1 : (since_finish_q == 2'd3) ? 2'd3 : since_finish_q + 2'd1;
    end
  end

  wire [          1:0] push_kind = rsp_push_msg[BSW_FILL_KIND_LSB+:2];
  wire [BSW_SEQ_W-1:0] push_seq = rsp_push_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] miss_seq = p3_miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] finish_lag = sf_seq - push_seq;
  wire [BSW_SEQ_W-1:0] start_lag = fence_started - push_seq;
  wire [BSW_SEQ_W-1:0] miss_lead = push_seq - miss_seq;

  // Check the stamp of every answer the L2 queues
  // A hit or fault carries the finished count of its P1 cycle, at most one fence behind, and is
  // not older than its miss. A RETRY names a started fence newer than the miss. Counts compare
  // over half the range, so a hit exactly half the range ahead of its miss is taken as behind it.
  always @(*) begin
    if (rst_n && rsp_push) begin
      if (push_kind == BSW_FILL_RETRY) begin
        p_retry_started : assert (start_lag <= BSW_SEQ_W'(1));
        p_retry_newer : assert ((miss_lead != '0) && !miss_lead[BSW_SEQ_W-1]);
      end else begin
        p_answer_finished : assert (finish_lag <= BSW_SEQ_W'(1));
        p_answer_not_older : assert (miss_lead <= HALF);
      end
    end
  end

`ifdef BSW_CHECK_LEMMA
  // Relate the pipeline stamps to the counts
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_FLASH = 3'd1;

  always @(*) begin
    if (rst_n) begin
      assert (fence_state <= 3'd4);
      assert ((since_start_q == 2'd3) || (fence_state != F_IDLE) || (since_finish_q < since_start_q));
      assert ((since_start_q != 2'd1) || (fence_state == F_FLASH));
      assert ((since_finish_q == 2'd3) || (fence_state == F_IDLE) ||
              (since_start_q < since_finish_q));
      assert ((since_finish_q == 2'd3) || (since_start_q == 2'd3) ||
              (since_start_q != since_finish_q));
      assert (!p2_valid || (sf_seq - p2_stamp == {7'd0, since_finish_q == 2'd1}));
      if (p3_valid) begin
        assert (sf_seq - p3_stamp == {7'd0, since_finish_q != 2'd3});
        assert (fence_started - p3_started == {7'd0, since_start_q == 2'd1});
      end
    end
  end
`endif

endmodule

`default_nettype wire
