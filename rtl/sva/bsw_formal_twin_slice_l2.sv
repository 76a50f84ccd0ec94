// L2 miss path exactly-once twin checks
`default_nettype none

module bsw_formal_twin_slice_l2 (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       miss_valid,
    input logic                       miss_ready,
    input logic [  BSW_MISS_ID_W-1:0] miss_id,
    input logic                       fill_valid,
    input logic                       fill_ready,
    input logic [  BSW_MISS_ID_W-1:0] fill_id,
    input logic                       p1_look,
    input logic [  BSW_MISS_ID_W-1:0] p1_id,
    input logic                       p2_look,
    input logic [  BSW_MISS_ID_W-1:0] p2_id,
    input logic                       p3_look,
    input logic [  BSW_MISS_ID_W-1:0] p3_id,
    input logic                       mshr_alloc_valid,
    input logic                       mshr_alloc_ready,
    input logic                       mshr_rsp_valid,
    input logic                       mshr_rsp_ready,
    input logic [  BSW_MISS_ID_W-1:0] mshr_rsp_id,
    input logic [                1:0] park_head,
    input logic [                2:0] park_fill,
    input logic [4*BSW_MISS_ID_W-1:0] park_ids,
    input logic [                2:0] queue_rd,
    input logic [                2:0] queue_count,
    input logic [6*BSW_MISS_ID_W-1:0] queue_ids,
    input logic                       intake_head,
    input logic [                1:0] intake_fill,
    input logic [2*BSW_MISS_ID_W-1:0] intake_ids
);

  `include "bsw_defs.vh"

  localparam IDS = 1 << BSW_MISS_ID_W;

  // Follow every miss through the slice and through the MSHR
  logic [IDS-1:0] open_ids;
  logic [IDS-1:0] in_mshr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_ids <= '0;
      in_mshr  <= '0;
    end else begin
      if (fill_valid && fill_ready) open_ids[fill_id] <= 1'b0;
      if (miss_valid && miss_ready) open_ids[miss_id] <= 1'b1;
      if (mshr_rsp_valid && mshr_rsp_ready) in_mshr[mshr_rsp_id] <= 1'b0;
      if (mshr_alloc_valid && mshr_alloc_ready) in_mshr[p3_id] <= 1'b1;
    end
  end

  // Mark the intake, park and queue entries in use
  logic [1:0] intake_used;
  logic [3:0] park_used;
  logic [5:0] queue_used;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic age;
      age = 1'(slot) - intake_head;
      intake_used[slot] = ({1'b0, age} < intake_fill);
    end
    for (int slot = 0; slot < 4; slot++) begin
      logic [1:0] age;
      age = 2'(slot) - park_head;
      park_used[slot] = ({1'b0, age} < park_fill);
    end
    for (int slot = 0; slot < 6; slot++) begin
      logic [2:0] age;
      age = (3'(slot) >= queue_rd) ? (3'(slot) - queue_rd) : (3'(slot) + 3'd6 - queue_rd);
      queue_used[slot] = (age < queue_count);
    end
  end

  // Count the copies of every ID
  logic [3:0] copies[IDS];
  logic held_once;
  logic [BSW_MISS_ID_W-1:0] bad_id;

  always_comb begin
    held_once = 1'b1;
    bad_id = '0;
    for (int id = 0; id < IDS; id++) begin
      copies[id] = 4'(in_mshr[id]);
      copies[id] += 4'(p1_look && (p1_id == BSW_MISS_ID_W'(id)));
      copies[id] += 4'(p2_look && (p2_id == BSW_MISS_ID_W'(id)));
      copies[id] += 4'(p3_look && (p3_id == BSW_MISS_ID_W'(id)));
      copies[id] += 4'(fill_valid && (fill_id == BSW_MISS_ID_W'(id)));
      for (int slot = 0; slot < 2; slot++) begin
        copies[id] += 4'(intake_used[slot] && (intake_ids[slot*BSW_MISS_ID_W+:BSW_MISS_ID_W] == BSW_MISS_ID_W'(id)));
      end
      for (int slot = 0; slot < 4; slot++) begin
        copies[id] += 4'(park_used[slot] && (park_ids[slot*BSW_MISS_ID_W+:BSW_MISS_ID_W] == BSW_MISS_ID_W'(id)));
      end
      for (int slot = 0; slot < 6; slot++) begin
        copies[id] += 4'(queue_used[slot] && (queue_ids[slot*BSW_MISS_ID_W+:BSW_MISS_ID_W] == BSW_MISS_ID_W'(id)));
      end
      if (copies[id] != 4'(open_ids[id])) begin
        held_once = 1'b0;
        bad_id = BSW_MISS_ID_W'(id);
      end
    end
  end

  a_slice_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) held_once)
  else
    $error(
        "bsw_l2: ID %0d is held %0d times while open is %0d",
        bad_id,
        copies[bad_id],
        open_ids[bad_id]
    );

  a_slice_fill_open :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_valid || open_ids[fill_id])
  else $error("bsw_l2: fill for ID %0d, which is not open", fill_id);

  a_slice_alloc_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mshr_alloc_valid && mshr_alloc_ready) || !in_mshr[p3_id])
  else $error("bsw_l2: ID %0d handed to the MSHR twice", p3_id);

endmodule

`default_nettype wire
