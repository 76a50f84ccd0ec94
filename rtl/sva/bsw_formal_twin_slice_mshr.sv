// MSHR exactly-once twin checks
`default_nettype none

module bsw_formal_twin_slice_mshr #(
    parameter MSHR_ENTRIES = 16,
    parameter IDX_W = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     alloc,
    input logic [BSW_MISS_ID_W-1:0] alloc_id,
    input logic [              2:0] ent_state     [MSHR_ENTRIES],
    input logic [   BSW_MISS_W-1:0] ent_miss      [MSHR_ENTRIES],
    input logic                     out_valid,
    input logic [BSW_MISS_ID_W-1:0] out_id,
    input logic                     mshr_rsp_ready,
    input logic                     walk_req_valid,
    input logic                     walk_req_ready,
    input logic [        IDX_W-1:0] walk_req_index,
    input logic                     walk_rsp_valid,
    input logic                     walk_rsp_ready,
    input logic [        IDX_W-1:0] walk_rsp_index
);

  `include "bsw_defs.vh"

  localparam IDS = 1 << BSW_MISS_ID_W;

  // Follow every allocated miss and every walk
  logic [         IDS-1:0] open_ids;
  logic [MSHR_ENTRIES-1:0] walk_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_ids  <= '0;
      walk_open <= '0;
    end else begin
      if (out_valid && mshr_rsp_ready) open_ids[out_id] <= 1'b0;
      if (alloc) open_ids[alloc_id] <= 1'b1;
      if (walk_rsp_valid && walk_rsp_ready) walk_open[walk_rsp_index] <= 1'b0;
      if (walk_req_valid && walk_req_ready) walk_open[walk_req_index] <= 1'b1;
    end
  end

  // Count the copies of every ID
  logic [IDS-1:0] held;
  logic held_once;

  always_comb begin
    held_once = 1'b1;
    held = '0;
    if (out_valid) held[out_id] = 1'b1;
    for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
      if (ent_state[entry] != 3'd0) begin
        if (held[ent_miss[entry][BSW_MISS_ID_LSB+:BSW_MISS_ID_W]]) held_once = 1'b0;
        held[ent_miss[entry][BSW_MISS_ID_LSB+:BSW_MISS_ID_W]] = 1'b1;
      end
    end
    if (held != open_ids) held_once = 1'b0;
  end

  a_mshr_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) held_once)
  else $error("bsw_mshr: an allocated miss is not held in exactly one entry or the output");

  a_mshr_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || open_ids[out_id])
  else $error("bsw_mshr: answer for ID %0d, which is not allocated", out_id);

  a_mshr_walk_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_req_valid || !walk_open[walk_req_index])
  else $error("bsw_mshr: walk issued for entry %0d, which is walking", walk_req_index);

endmodule

`default_nettype wire
