// MSHR exactly-once formal checks
`default_nettype none

module bsw_formal_slice_mshr #(
    parameter MSHR_ENTRIES = 2,
    parameter CTX_W = 1
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  alloc,
    input wire [             BSW_MISS_ID_W-1:0] alloc_id,
    input wire [              MSHR_ENTRIES-1:0] free_ptr,
    input wire [            MSHR_ENTRIES*3-1:0] ent_state,
    input wire [              MSHR_ENTRIES-1:0] ent_leader,
    input wire [MSHR_ENTRIES*BSW_MISS_ID_W-1:0] ent_id,
    input wire [        MSHR_ENTRIES*CTX_W-1:0] ent_ctx,
    input wire                                  eng_busy,
    input wire [              MSHR_ENTRIES-1:0] eng_mask,
    input wire                                  out_valid,
    input wire [             BSW_MISS_ID_W-1:0] out_id,
    input wire                                  mshr_rsp_ready,
    input wire                                  walk_req_valid,
    input wire                                  walk_req_ready,
    input wire                                  walk_req_index,
    input wire                                  issue_valid,
    input wire [              MSHR_ENTRIES-1:0] issue_grant,
    input wire                                  walk_rsp_valid,
    input wire                                  walk_rsp_ready,
    input wire                                  walk_rsp_index
);

  `include "bsw_defs.vh"

  localparam N = MSHR_ENTRIES;
  localparam [2:0] S_FREE = 3'd0;
  localparam [2:0] S_HOLD = 3'd1;
  localparam [2:0] S_WALK = 3'd2;
  localparam [2:0] S_JOIN = 3'd3;
  localparam [2:0] S_ANSWER = 3'd4;
  localparam [2:0] S_RETRY = 3'd5;
  localparam [2:0] S_DOOM = 3'd6;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Watch one miss ID chosen by the prover
  wire [31:0] watch_value;

  bsw_formal_anyconst u_watch (.value(watch_value));

  wire [BSW_MISS_ID_W-1:0] watch_id = watch_value[BSW_MISS_ID_W-1:0];

  // Follow the watched miss from its allocation to its answer
  reg watch_open;
  wire answer_fire = out_valid && mshr_rsp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_open <= 1'b0;
    end else begin
      if (answer_fire && (out_id == watch_id)) watch_open <= 1'b0;
      if (alloc && (alloc_id == watch_id)) watch_open <= 1'b1;
    end
  end

  // Mark the cycles after the first one out of reset
  reg live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Follow the walks in the walk unit
  reg [N-1:0] walk_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open <= {N{1'b0}};
    end else begin
      if (walk_rsp_valid && walk_rsp_ready) walk_open[walk_rsp_index] <= 1'b0;
      if (walk_req_valid && walk_req_ready) walk_open[walk_req_index] <= 1'b1;
    end
  end

  // Take an open ID from the pipeline and one answer per walk from the walk unit
  always @(*) begin
    if (rst_n) begin
`ifdef BSW_SLICE_WHOLE
      a_alloc_closed : assert (!alloc || (alloc_id != watch_id) || !watch_open);
`else
      a_alloc_closed : assume (!alloc || (alloc_id != watch_id) || !watch_open);
`endif
`ifdef BSW_SLICE_WHOLE
      a_walk_answer : assert (!walk_rsp_valid || walk_open[walk_rsp_index]);
`else
      a_walk_answer : assume (!walk_rsp_valid || walk_open[walk_rsp_index]);
`endif
    end
  end

  // Place the watched miss
  wire [N-1:0] held;
  wire [N-1:0] is_free;
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_entry
      wire [2:0] state = ent_state[g*3+:3];
      wire [2:0] leader_state = ent_state[ent_leader[g]*3+:3];
      wire [CTX_W-1:0] leader_ctx = ent_ctx[ent_leader[g]*CTX_W+:CTX_W];
      assign held[g] = (state != S_FREE) && (ent_id[g*BSW_MISS_ID_W+:BSW_MISS_ID_W] == watch_id);
      assign is_free[g] = (state == S_FREE);
      always @(*) begin
        if (rst_n) begin
          l_state_known : assert (state <= S_DOOM);
          l_join_leader :
          assert ((state != S_JOIN) || ((ent_leader[g] != g) &&
                                  ((leader_state == S_HOLD) || (leader_state == S_WALK) ||
                                   (leader_state == S_DOOM)) &&
                                  (ent_ctx[g*CTX_W+:CTX_W] == leader_ctx)));
          l_walk_open : assert (walk_open[g] == ((state == S_WALK) || (state == S_DOOM)));
          l_answer : assert ((state == S_ANSWER) == (eng_busy && eng_mask[g]));
        end
      end
    end
  endgenerate

  wire in_out = out_valid && (out_id == watch_id);
  wire [1:0] places = {1'b0, held[0]} + {1'b0, held[1]} + {1'b0, in_out};

  always @(*) begin
    if (rst_n) begin
      p_answer_open : assert (!out_valid || (out_id != watch_id) || watch_open);
      p_held_once : assert (places == {1'b0, watch_open});
      p_walk_fresh : assert (!walk_req_valid || !walk_open[walk_req_index]);
      l_free_ptr : assert (free_ptr == (live ? (is_free & ~(is_free << 1)) : {N{1'b0}}));
      l_eng_mask : assert (!eng_busy || (eng_mask != {N{1'b0}}));
      l_issue_grant :
      assert (!issue_valid || (issue_grant == ({{(N - 1) {1'b0}}, 1'b1} << walk_req_index)));
    end
  end

endmodule

`default_nettype wire
