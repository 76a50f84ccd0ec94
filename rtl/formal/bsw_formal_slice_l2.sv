// L2 miss path exactly-once formal checks
`default_nettype none

module bsw_formal_slice_l2 #(
    parameter ID_W = 6
) (
    input wire              clk,
    input wire              rst_n,
    input wire              miss_valid,
    input wire              miss_ready,
    input wire [  ID_W-1:0] miss_id,
    input wire              fill_valid,
    input wire              fill_ready,
    input wire [  ID_W-1:0] fill_id,
    input wire              p1_look,
    input wire [  ID_W-1:0] p1_id,
    input wire              p2_look,
    input wire [  ID_W-1:0] p2_id,
    input wire              p3_look,
    input wire [  ID_W-1:0] p3_id,
    input wire              rsp_push,
    input wire              park_push,
    input wire              mshr_alloc_valid,
    input wire              mshr_alloc_ready,
    input wire              mshr_rsp_valid,
    input wire              mshr_rsp_ready,
    input wire [  ID_W-1:0] mshr_rsp_id,
    input wire [       1:0] look_flight,
    input wire [       1:0] park_head,
    input wire [       1:0] park_tail,
    input wire [       2:0] park_fill,
    input wire [4*ID_W-1:0] park_ids,
    input wire [       2:0] queue_rd,
    input wire [       2:0] queue_wr,
    input wire [       2:0] queue_count,
    input wire [6*ID_W-1:0] queue_ids,
    input wire              intake_head,
    input wire              intake_tail,
    input wire [       1:0] intake_fill,
    input wire [2*ID_W-1:0] intake_ids
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Watch one miss ID chosen by the prover
  wire [31:0] watch_value;

  bsw_formal_anyconst u_watch (.value(watch_value));

  wire [ID_W-1:0] watch_id = watch_value[ID_W-1:0];

  // Follow the watched miss through the slice and through the MSHR
  reg watch_open;
  reg watch_in_mshr;
  wire alloc_watch = mshr_alloc_valid && mshr_alloc_ready && (p3_id == watch_id);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_open <= 1'b0;
      watch_in_mshr <= 1'b0;
    end else begin
      if (fill_valid && fill_ready && (fill_id == watch_id)) watch_open <= 1'b0;
      if (miss_valid && miss_ready && (miss_id == watch_id)) watch_open <= 1'b1;
      if (mshr_rsp_valid && mshr_rsp_ready && (mshr_rsp_id == watch_id)) watch_in_mshr <= 1'b0;
      if (alloc_watch) watch_in_mshr <= 1'b1;
    end
  end

  // Take no open ID from the network, and answers only for misses in the MSHR
  always @(*) begin
    if (rst_n) begin
`ifdef BSW_SLICE_NET_CONTRACT
      a_miss_closed : assert (!miss_valid || (miss_id != watch_id) || !watch_open);
`else
      a_miss_closed : assume (!miss_valid || (miss_id != watch_id) || !watch_open);
`endif
`ifdef BSW_SLICE_WHOLE
      a_mshr_answer : assert (!mshr_rsp_valid || (mshr_rsp_id != watch_id) || watch_in_mshr);
`else
      a_mshr_answer : assume (!mshr_rsp_valid || (mshr_rsp_id != watch_id) || watch_in_mshr);
`endif
    end
  end

  // Count the copies of the watched miss
  wire [1:0] park_used = park_tail - park_head;
  wire [2:0] queue_used = (queue_wr >= queue_rd) ? (queue_wr - queue_rd) : (queue_wr + 3'd6 - queue_rd);
  wire intake_used = intake_tail - intake_head;
  wire [1:0] intake_slot_used;
  wire [3:0] park_slot_used;
  wire [5:0] queue_slot_used;
  reg [3:0] intake_copies;
  reg [3:0] park_copies;
  reg [3:0] queue_copies;
  integer i;

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_intake
      wire age = (slot != 0) ^ intake_head;
      assign intake_slot_used[slot] = ({1'b0, age} < intake_fill);
    end
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_park
      wire [1:0] age = slot - park_head;
      assign park_slot_used[slot] = ({1'b0, age} < park_fill);
    end
    for (slot = 0; slot < 6; slot = slot + 1) begin : g_queue
      wire [2:0] age = (slot >= queue_rd) ? (slot - queue_rd) : (slot + 6 - queue_rd);
      assign queue_slot_used[slot] = (age < queue_count);
    end
  endgenerate

  always @(*) begin
    intake_copies = 4'd0;
    park_copies   = 4'd0;
    queue_copies  = 4'd0;
    for (i = 0; i < 2; i = i + 1) begin
      if (intake_slot_used[i] && (intake_ids[i*ID_W+:ID_W] == watch_id))
        intake_copies = intake_copies + 4'd1;
    end
    for (i = 0; i < 4; i = i + 1) begin
      if (park_slot_used[i] && (park_ids[i*ID_W+:ID_W] == watch_id))
        park_copies = park_copies + 4'd1;
    end
    for (i = 0; i < 6; i = i + 1) begin
      if (queue_slot_used[i] && (queue_ids[i*ID_W+:ID_W] == watch_id))
        queue_copies = queue_copies + 4'd1;
    end
  end

  wire [3:0] copies = intake_copies + park_copies + queue_copies + {3'd0, p1_look && (p1_id == watch_id)} +
      {3'd0, p2_look && (p2_id == watch_id)} + {3'd0, p3_look && (p3_id == watch_id)} +
      {3'd0, watch_in_mshr} + {3'd0, fill_valid && (fill_id == watch_id)};

  always @(*) begin
    if (rst_n) begin
      p_fill_open : assert (!fill_valid || (fill_id != watch_id) || watch_open);
      p_held_once : assert (copies == {3'd0, watch_open});
      p_alloc_closed : assert (!alloc_watch || !watch_in_mshr);
      p_p3_one_way :
      assert (!p3_look || (({1'b0, rsp_push} + {1'b0, park_push} + {1'b0, mshr_alloc_valid}) <= 2'd1));
      l_intake_pointers : assert ((intake_fill <= 2'd2) && (intake_used == intake_fill[0]));
      l_intake_room : assert (!miss_ready || (intake_fill != 2'd2));
      l_park_pointers : assert ((park_fill <= 3'd4) && (park_used == park_fill[1:0]));
      l_queue_pointers :
      assert ((queue_rd < 3'd6) && (queue_wr < 3'd6) && (queue_count <= 3'd6) &&
                                 ((queue_count == 3'd6) ? (queue_used == 3'd0) : (queue_used == queue_count)));
      l_park_room : assert (({1'b0, park_fill} + {2'b00, look_flight}) <= 4'd4);
      l_queue_room : assert (({1'b0, queue_count} + {2'b00, look_flight}) <= 4'd6);
    end
  end

endmodule

`default_nettype wire
