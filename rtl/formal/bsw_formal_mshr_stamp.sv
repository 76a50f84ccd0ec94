// MSHR answer stamp formal checks
`default_nettype none

module bsw_formal_mshr_stamp (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  walk_rsp_valid,
    input wire                  walk_rsp_ready,
    input wire [BSW_WRSP_W-1:0] walk_rsp_msg,
    input wire                  mshr_rsp_valid,
    input wire                  mshr_rsp_ready,
    input wire [BSW_FILL_W-1:0] mshr_rsp_msg,
    input wire                  mshr_fill_valid,
    input wire                  mshr_fill_ready,
    input wire [BSW_FILL_W-1:0] mshr_fill_msg,
    input wire [ BSW_SEQ_W-1:0] sf_seq,
    input wire                  eng_busy,
    input wire [BSW_FILL_W-1:0] eng_result
);

  `include "bsw_defs.vh"

  localparam WALK_SEQ_LSB = BSW_WRSP_FILL_LSB + BSW_FILL_SEQ_LSB;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Record the stamp of the last walk result taken and the count of the last cycle
  reg  [BSW_SEQ_W-1:0] taken_seq_q;
  reg  [BSW_SEQ_W-1:0] last_seq_q;
  reg                  held_q;
  reg                  took_q;

  wire [BSW_SEQ_W-1:0] walk_seq = walk_rsp_msg[WALK_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] answer_seq = mshr_rsp_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire [          1:0] answer_kind = mshr_rsp_msg[BSW_FILL_KIND_LSB+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_seq_q <= {BSW_SEQ_W{1'b0}};
      last_seq_q  <= {BSW_SEQ_W{1'b0}};
      held_q      <= 1'b0;
      took_q      <= 1'b0;
    end else begin
      took_q <= (walk_rsp_valid && walk_rsp_ready) || (mshr_fill_valid && !mshr_fill_ready);
      if (walk_rsp_valid && walk_rsp_ready) taken_seq_q <= walk_seq;
      last_seq_q <= sf_seq;
      held_q     <= mshr_rsp_valid && !mshr_rsp_ready;
    end
  end

  // Check the stamp of every answer when it is first shown
  // A waiter gets the stamp of the walk result, however old, and a RETRY of an entry without a walk
  // gets the finished count of the cycle it was sent.
  always @(*) begin
    if (rst_n) begin
      if (mshr_rsp_valid && !held_q) begin
        p_answer_stamp :
        assert ((answer_seq == taken_seq_q) ||
                ((answer_kind == BSW_FILL_RETRY) && (answer_seq == last_seq_q)));
      end
      if (mshr_fill_valid) begin
        p_install_taken : assert (took_q);
        p_install_stamp : assert (mshr_fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] == taken_seq_q);
      end
    end
  end

`ifdef BSW_CHECK_LEMMA
  // Keep the captured result in step with the ghost
  always @(*) begin
    if (rst_n && eng_busy) assert (eng_result[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] == taken_seq_q);
  end
`endif

endmodule

`default_nettype wire
