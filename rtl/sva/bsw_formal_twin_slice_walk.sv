// Walk unit answer twin checks
`default_nettype none

module bsw_formal_twin_slice_walk #(
    parameter NUM_WALK = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           walk_req_valid,
    input logic                           walk_req_ready,
    input logic [    BSW_WREQ_MSHR_W-1:0] walk_req_index,
    input logic                           walk_rsp_valid,
    input logic                           walk_rsp_ready,
    input logic [    BSW_WREQ_MSHR_W-1:0] walk_rsp_index,
    input logic [           NUM_WALK-1:0] eng_idle,
    input logic [NUM_WALK*BSW_WRSP_W-1:0] eng_rsp_msg
);

  `include "bsw_defs.vh"

  localparam INDICES = 1 << BSW_WREQ_MSHR_W;

  // Follow every walk from its dispatch to its answer
  logic [INDICES-1:0] walk_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open <= '0;
    end else begin
      if (walk_rsp_valid && walk_rsp_ready) walk_open[walk_rsp_index] <= 1'b0;
      if (walk_req_valid && walk_req_ready) walk_open[walk_req_index] <= 1'b1;
    end
  end

  // Place every open walk in one engine or the output register
  logic [INDICES-1:0] held;
  logic held_once;

  always_comb begin
    held_once = 1'b1;
    held = '0;
    if (walk_rsp_valid) held[walk_rsp_index] = 1'b1;
    for (int engine = 0; engine < NUM_WALK; engine++) begin
      if (!eng_idle[engine]) begin
        if (held[eng_rsp_msg[engine*BSW_WRSP_W+BSW_WRSP_MSHR_LSB+:BSW_WREQ_MSHR_W]])
          held_once = 1'b0;
        held[eng_rsp_msg[engine*BSW_WRSP_W+BSW_WRSP_MSHR_LSB+:BSW_WREQ_MSHR_W]] = 1'b1;
      end
    end
    if (held != walk_open) held_once = 1'b0;
  end

  a_walk_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) held_once)
  else $error("bsw_walk: an open walk is not held in exactly one engine or the output");

  a_walk_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_rsp_valid || walk_open[walk_rsp_index])
  else $error("bsw_walk: answer for MSHR index %0d, which has no walk open", walk_rsp_index);

endmodule

`default_nettype wire
