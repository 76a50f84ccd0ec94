// MSHR answer stamp twin checks
`default_nettype none

module bsw_formal_twin_mshr_stamp (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  walk_rsp_valid,
    input logic                  walk_rsp_ready,
    input logic [BSW_WRSP_W-1:0] walk_rsp_msg,
    input logic                  mshr_rsp_valid,
    input logic                  mshr_rsp_ready,
    input logic [BSW_FILL_W-1:0] mshr_rsp_msg,
    input logic                  mshr_fill_valid,
    input logic                  mshr_fill_ready,
    input logic [BSW_FILL_W-1:0] mshr_fill_msg,
    input logic [ BSW_SEQ_W-1:0] sf_seq
);

  `include "bsw_defs.vh"

  localparam WALK_SEQ_LSB = BSW_WRSP_FILL_LSB + BSW_FILL_SEQ_LSB;

  // Keep the stamp of the last walk result taken and the finished count of the last cycle
  logic [BSW_SEQ_W-1:0] taken_seq_q;
  logic [BSW_SEQ_W-1:0] last_seq_q;
  logic                 held_q;
  logic                 took_q;

  wire  [BSW_SEQ_W-1:0] walk_seq = walk_rsp_msg[WALK_SEQ_LSB+:BSW_SEQ_W];
  wire  [BSW_SEQ_W-1:0] answer_seq = mshr_rsp_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire  [          1:0] answer_kind = mshr_rsp_msg[BSW_FILL_KIND_LSB+:2];
  wire  [BSW_SEQ_W-1:0] install_seq = mshr_fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_seq_q <= '0;
      last_seq_q  <= '0;
      held_q      <= 1'b0;
      took_q      <= 1'b0;
    end else begin
      took_q <= (walk_rsp_valid && walk_rsp_ready) || (mshr_fill_valid && !mshr_fill_ready);
      if (walk_rsp_valid && walk_rsp_ready) taken_seq_q <= walk_seq;
      last_seq_q <= sf_seq;
      held_q     <= mshr_rsp_valid && !mshr_rsp_ready;
    end
  end

  // Judge every answer in the cycle it is first shown
  a_twin_mshr_answer_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mshr_rsp_valid && !held_q) || (answer_seq == taken_seq_q) ||
      ((answer_kind == BSW_FILL_RETRY) && (answer_seq == last_seq_q)))
  else
    $error(
        "bsw_mshr: answer stamped %0d, last walk result %0d, last finished count %0d",
        answer_seq,
        taken_seq_q,
        last_seq_q
    );

  a_twin_mshr_install_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_fill_valid || took_q)
  else $error("bsw_mshr: install shown without a walk result taken or waiting");

  a_twin_mshr_install_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mshr_fill_valid || (install_seq == taken_seq_q))
  else $error("bsw_mshr: install stamped %0d, last walk result %0d", install_seq, taken_seq_q);

endmodule

`default_nettype wire
