// L2 response arbitration
`default_nettype none

module bsw_l2_rsp (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  rsp_push,
    input  wire [BSW_FILL_W-1:0] rsp_push_msg,
    output wire [           2:0] rsp_count,
    input  wire                  mshr_rsp_valid,
    output wire                  mshr_rsp_ready,
    input  wire [BSW_FILL_W-1:0] mshr_rsp_msg,
    output wire                  fill_valid,
    input  wire                  fill_ready,
    output wire [BSW_FILL_W-1:0] fill_msg,
    input  wire [ BSW_SEQ_W-1:0] rsp_finished_seq,
    output wire                  rsp_aged
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  reg                   out_valid;
  reg  [BSW_FILL_W-1:0] out_msg;
  reg                   prefer_mshr;

  // Queue of pipeline answers
  wire                  queue_empty;
  wire                  queue_full;
  wire [BSW_FILL_W-1:0] queue_head;
  wire                  queue_pop;
  wire                  queue_push;

  bsw_fifo #(
      .WIDTH(BSW_FILL_W),
      .DEPTH(BSW_L2_RSP_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(rsp_push_msg),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .count    (rsp_count)
  );

  // A pipeline answer skips the empty queue, so an L2 hit leaves one cycle after P3
  wire                  out_load = !out_valid || fill_ready;
  wire                  pipe_avail = !queue_empty || rsp_push;
  wire [BSW_FILL_W-1:0] pipe_msg = queue_empty ? rsp_push_msg : queue_head;

  // Alternate between the pipeline and the MSHR when both wait
  // The MSHR choice ignores this cycle's P3 answer, to keep P3 off the MSHR engine's path.
  wire                  pick_mshr = mshr_rsp_valid && (prefer_mshr || queue_empty);
  wire                  pick_pipe = pipe_avail && !pick_mshr;
  wire                  bypass = out_load && pick_pipe && queue_empty;

  assign queue_push = rsp_push && !bypass;
  assign queue_pop = out_load && pick_pipe && !queue_empty;
  assign mshr_rsp_ready = out_load && pick_mshr;
  assign fill_valid = out_valid;
  assign fill_msg = out_msg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      prefer_mshr <= 1'b0;
    end else if (out_load) begin
      out_valid <= pick_mshr || pick_pipe;
      if (pick_mshr) prefer_mshr <= 1'b0;
      else if (pick_pipe) prefer_mshr <= 1'b1;
    end
  end

  // Message needs no reset
  always @(posedge clk) begin
    if (out_load && pick_mshr) out_msg <= mshr_rsp_msg;
    else if (out_load && pick_pipe) out_msg <= pipe_msg;
  end

  // Report an answer whose stamp has fallen BSW_AGE_LIMIT fences behind the finished count
  wire [BSW_SEQ_W-1:0] head_lag = rsp_finished_seq - queue_head[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] out_lag = rsp_finished_seq - out_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire head_aged = !queue_empty && !head_lag[BSW_SEQ_W-1] && (head_lag >= BSW_AGE_LIMIT);
  wire out_aged = out_valid && !out_lag[BSW_SEQ_W-1] && (out_lag >= BSW_AGE_LIMIT);
  assign rsp_aged = head_aged || out_aged;

  /* verilator lint_off UNUSEDSIGNAL */  // the pipeline never pushes into a full queue
  wire unused_full = queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

`default_nettype wire
