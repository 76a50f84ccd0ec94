// Walk unit answer formal checks
`default_nettype none

module bsw_formal_slice_walk #(
    parameter INDEX_W = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               walk_req_valid,
    input wire               walk_req_ready,
    input wire [INDEX_W-1:0] walk_req_index,
    input wire               walk_rsp_valid,
    input wire               walk_rsp_ready,
    input wire [INDEX_W-1:0] walk_rsp_index,
    input wire               engine_busy,
    input wire [INDEX_W-1:0] engine_index,
    input wire [        3:0] engine_state,
    input wire [       11:0] engine_address_low
);

  localparam INDICES = 1 << INDEX_W;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Follow every walk from its dispatch to its answer
  reg [INDICES-1:0] walk_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open <= {INDICES{1'b0}};
    end else begin
      if (walk_rsp_valid && walk_rsp_ready) walk_open[walk_rsp_index] <= 1'b0;
      if (walk_req_valid && walk_req_ready) walk_open[walk_req_index] <= 1'b1;
    end
  end

  // Take no dispatch of a walk still open
  always @(*) begin
    if (rst_n) begin
`ifdef BSW_SLICE_WHOLE
      a_walk_closed : assert (!walk_req_valid || !walk_open[walk_req_index]);
`else
      a_walk_closed : assume (!walk_req_valid || !walk_open[walk_req_index]);
`endif
    end
  end

  // Hold every open walk in the engine or the output register, never both
  wire [INDICES-1:0] in_engine = engine_busy ? ({{(INDICES - 1) {1'b0}}, 1'b1} << engine_index) : {INDICES{1'b0}};
  wire [INDICES-1:0] in_output = walk_rsp_valid ? ({{(INDICES - 1) {1'b0}}, 1'b1} << walk_rsp_index) : {INDICES{1'b0}};

  always @(*) begin
    if (rst_n) begin
      p_walk_answer_open : assert (!walk_rsp_valid || walk_open[walk_rsp_index]);
      p_walk_held_once :
      assert (((in_engine | in_output) == walk_open) && ((in_engine & in_output) == {INDICES{1'b0}}));
      l_engine_state : assert (engine_state <= 4'd10);
      l_engine_aligned : assert (engine_address_low == 12'd0);
    end
  end

endmodule

`default_nettype wire
