// Network and slice contract
`default_nettype none

module bsw_contract_slice #(
    parameter NUM_L1 = 16,
    parameter NUM_SLICES = 4,
    parameter SLICE_INDEX = 0,
    parameter NET_ASSERT = 1,
    parameter SLICE_ASSERT = 1
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         miss_valid,
    input  wire                         miss_ready,
    input  wire [       BSW_MISS_W-1:0] miss_msg,
    input  wire                         fill_valid,
    input  wire                         fill_ready,
    input  wire [       BSW_FILL_W-1:0] fill_msg,
    input  wire                         fence_valid,
    input  wire [       BSW_FMSG_W-1:0] fence_msg,
    output wire [          NUM_IDS-1:0] miss_open,
    output wire [NUM_IDS*BSW_SEQ_W-1:0] miss_stamp,
    output wire [        BSW_SEQ_W-1:0] fence_seq
);

  `include "bsw_defs.vh"

  localparam NUM_IDS = NUM_L1 << BSW_SLOT_W;
  localparam ID_W = BSW_MISS_ID_W;
  localparam SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam FOLD_LSB = 9;

  // A fill may trail its miss's stamp by up to BSW_AGE_FILL fences, because the miss can join a
  // walk result that keeps an older stamp, and may lead the last fence sent by up to four. The lag
  // limit of the miss is the L1's, lowered by one fence for each cycle that a fill can spend in the
  // network, so it still holds at the L1. A fill reaches its L1 at most 2 * NUM_SLICES cycles
  // after the slice hands it over, when it waits behind another head in the fill buffer.
  localparam [BSW_SEQ_W-1:0] NET_CYCLES = 2 * NUM_SLICES[BSW_SEQ_W-1:0];
  localparam [BSW_SEQ_W:0] FILL_BEHIND = (BSW_SEQ_W + 1)'(BSW_AGE_FILL);
  localparam [BSW_SEQ_W:0] FILL_AHEAD = (BSW_SEQ_W + 1)'(4);
  localparam [BSW_SEQ_W-1:0] FENCE_LEAD_LIMIT = BSW_SEQ_W'(BSW_AGE_MISS_LIMIT) - NET_CYCLES;

  // A fill trails the last broadcast by less than the L1's limit of BSW_AGE_WINDOW, lowered in the
  // same way
  localparam [BSW_SEQ_W-1:0] FILL_TRAIL = BSW_SEQ_W'(BSW_AGE_WINDOW - 1) - NET_CYCLES;

  // A miss open at the slice or presented to it is open at its L1 with the same stamp, so it keeps
  // the L1's limit of at most BSW_AGE_PASS fences behind the last broadcast.
  localparam [BSW_SEQ_W-1:0] OPEN_AGE = BSW_SEQ_W'(BSW_AGE_PASS + 1);

  // Fold VPN[37:9] into a slice number
  function automatic [SLICE_W-1:0] home_of(input [BSW_VPN_W-1:0] vpn);
    integer b;
    begin
      home_of = {SLICE_W{1'b0}};
      if (NUM_SLICES > 1) begin
        for (b = FOLD_LSB; b < BSW_VPN_W; b = b + 1) begin
          home_of[(b-FOLD_LSB)%SLICE_W] = home_of[(b-FOLD_LSB)%SLICE_W] ^ vpn[b];
        end
      end
    end
  endfunction

  wire miss_fire = miss_valid && miss_ready;
  wire fill_fire = fill_valid && fill_ready;
  wire [ID_W-1:0] miss_id = miss_msg[BSW_MISS_ID_LSB+:ID_W];
  wire [ID_W-1:0] fill_id = fill_msg[BSW_FILL_ID_LSB+:ID_W];
  wire [BSW_L1_IDX_W-1:0] miss_l1 = miss_msg[BSW_MISS_ID_LSB+BSW_SLOT_W+:BSW_L1_IDX_W];
  wire [SLICE_W-1:0] miss_home = home_of(miss_msg[BSW_MISS_VPN_LSB+:BSW_VPN_W]);

  // Decode the IDs
  wire [NUM_IDS-1:0] miss_sel;
  wire [NUM_IDS-1:0] fill_sel;
  wire [NUM_IDS-1:0] open_young;

  genvar g;

  generate
    for (g = 0; g < NUM_IDS; g = g + 1) begin : g_sel
      assign miss_sel[g] = (miss_id == g[ID_W-1:0]);
      assign fill_sel[g] = (fill_id == g[ID_W-1:0]);
    end
  endgenerate

  // Track held handshakes
  reg miss_hold_q;
  reg fill_hold_q;
  reg [BSW_MISS_W-1:0] miss_msg_q;
  reg [BSW_FILL_W-1:0] fill_msg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_hold_q <= 1'b0;
      fill_hold_q <= 1'b0;
      miss_msg_q  <= {BSW_MISS_W{1'b0}};
      fill_msg_q  <= {BSW_FILL_W{1'b0}};
    end else begin
      miss_hold_q <= miss_valid && !miss_ready;
      fill_hold_q <= fill_valid && !fill_ready;
      miss_msg_q  <= miss_msg;
      fill_msg_q  <= fill_msg;
    end
  end

  // Track open misses and the last fence broadcast
  reg [NUM_IDS-1:0] open_q;
  reg [NUM_IDS*BSW_SEQ_W-1:0] stamp_q;
  reg [BSW_SEQ_W-1:0] fence_seq_q;

  always @(posedge clk or negedge rst_n) begin : p_open
    integer i;
    if (!rst_n) begin
      open_q      <= {NUM_IDS{1'b0}};
      stamp_q     <= {NUM_IDS * BSW_SEQ_W{1'b0}};
      fence_seq_q <= {BSW_SEQ_W{1'b0}};
    end else begin
      for (i = 0; i < NUM_IDS; i = i + 1) begin
        if (fill_fire && fill_sel[i]) begin
          open_q[i] <= 1'b0;
        end else if (miss_fire && miss_sel[i]) begin
          open_q[i] <= 1'b1;
          stamp_q[i*BSW_SEQ_W+:BSW_SEQ_W] <= miss_msg[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
        end
      end
      if (fence_valid) fence_seq_q <= fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
    end
  end

  assign miss_open  = open_q;
  assign miss_stamp = stamp_q;
  assign fence_seq  = fence_seq_q;

  // Place every open stamp against the last broadcast
  generate
    for (g = 0; g < NUM_IDS; g = g + 1) begin : g_young
      assign open_young[g] = !open_q[g] ||
          ((fence_seq_q - stamp_q[g*BSW_SEQ_W+:BSW_SEQ_W]) < OPEN_AGE);
    end
  endgenerate

  // Measure the fill's count against its miss
  reg [BSW_SEQ_W-1:0] fill_stamp;

  always @* begin : p_fill_stamp
    integer i;
    fill_stamp = {BSW_SEQ_W{1'b0}};
    for (i = 0; i < NUM_IDS; i = i + 1) begin
      fill_stamp = fill_stamp | ({BSW_SEQ_W{fill_sel[i]}} & stamp_q[i*BSW_SEQ_W+:BSW_SEQ_W]);
    end
  end

  wire fill_id_open = |(fill_sel & open_q);
  wire miss_id_open = |(miss_sel & open_q);
  wire miss_l1_known = ({1'b0, miss_l1} < NUM_L1[BSW_L1_IDX_W:0]);
  wire [BSW_SEQ_W-1:0] fill_lead = fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] - fill_stamp;
  wire [BSW_SEQ_W-1:0] fence_lead = fence_seq_q - fill_stamp;
  wire [BSW_SEQ_W-1:0] miss_behind = fence_seq_q - miss_msg[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] fill_floor = fill_lead + FILL_BEHIND[BSW_SEQ_W-1:0];

  // Name the rules of each side
  wire miss_kept = miss_valid && (miss_msg == miss_msg_q);
  wire miss_homed = (miss_home == SLICE_INDEX[SLICE_W-1:0]);
  wire fill_kept = fill_valid && (fill_msg == fill_msg_q);
  wire fill_recent = ((fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] - fence_seq_q + FILL_TRAIL) <=
                      (FILL_TRAIL + FILL_AHEAD[BSW_SEQ_W-1:0]));
  wire fill_in_window = ({1'b0, fill_floor} <= {1'b0, fence_lead} + FILL_BEHIND + FILL_AHEAD) &&
      (fence_lead < FENCE_LEAD_LIMIT) && fill_recent;

  // Network side
  generate
    if (NET_ASSERT) begin : g_net_assert
      p_miss_stable :
      assert property (@(posedge clk) !rst_n || !miss_hold_q || miss_kept);
      p_miss_home :
      assert property (@(posedge clk) !rst_n || !miss_valid || miss_homed);
      p_miss_l1 :
      assert property (@(posedge clk) !rst_n || !miss_valid || miss_l1_known);
      p_miss_fresh :
      assert property (@(posedge clk) !rst_n || !miss_valid || !miss_id_open);
      p_miss_age :
      assert property (@(posedge clk) !rst_n || !miss_valid || (miss_behind < OPEN_AGE));
      p_open_age :
      assert property (@(posedge clk) !rst_n || (&open_young));
    end else begin : g_net_assume
      p_miss_stable :
      assume property (@(posedge clk) !rst_n || !miss_hold_q || miss_kept);
      p_miss_home :
      assume property (@(posedge clk) !rst_n || !miss_valid || miss_homed);
      p_miss_l1 :
      assume property (@(posedge clk) !rst_n || !miss_valid || miss_l1_known);
      p_miss_fresh :
      assume property (@(posedge clk) !rst_n || !miss_valid || !miss_id_open);
      p_miss_age :
      assume property (@(posedge clk) !rst_n || !miss_valid || (miss_behind < OPEN_AGE));
      p_open_age :
      assume property (@(posedge clk) !rst_n || (&open_young));
    end
  endgenerate

  // Slice side
  generate
    if (SLICE_ASSERT) begin : g_slice_assert
      p_fill_stable :
      assert property (@(posedge clk) !rst_n || !fill_hold_q || fill_kept);
      p_fill_open :
      assert property (@(posedge clk) !rst_n || !fill_valid || fill_id_open);
      p_fill_count :
      assert property (@(posedge clk) !rst_n || !fill_valid || fill_in_window);
    end else begin : g_slice_assume
      p_fill_stable :
      assume property (@(posedge clk) !rst_n || !fill_hold_q || fill_kept);
      p_fill_open :
      assume property (@(posedge clk) !rst_n || !fill_valid || fill_id_open);
      p_fill_count :
      assume property (@(posedge clk) !rst_n || !fill_valid || fill_in_window);
    end
  endgenerate

endmodule

`default_nettype wire
