// L1 to network contract
`default_nettype none

module bsw_contract_l1 #(
    parameter L1_ASSERT  = 1,
    parameter NET_ASSERT = 1,
    parameter L1_INDEX   = 0,
    parameter NUM_SLICES = 4
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              miss_valid,
    input  wire                              miss_ready,
    input  wire [            BSW_MISS_W-1:0] miss_msg,
    input  wire                              fill_valid,
    input  wire [            BSW_FILL_W-1:0] fill_msg,
    input  wire                              fence_valid,
    input  wire [            BSW_FMSG_W-1:0] fence_msg,
    output wire [          BSW_L1_SLOTS-1:0] miss_open,
    output wire [BSW_L1_SLOTS*BSW_SEQ_W-1:0] miss_open_seq,
    output wire [             BSW_SEQ_W-1:0] fence_last
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  localparam NSLOT = BSW_L1_SLOTS;
  localparam GROUP_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  // A stamp may trail the last fence by less than this many fences.
  localparam [BSW_SEQ_W-1:0] STAMP_BEHIND = BSW_SEQ_W'(BSW_AGE_WINDOW);

  // An open miss may trail the last fence by at most BSW_AGE_PASS fences. Its slot ages it at
  // BSW_AGE_LIMIT fences behind the applied count, which trails the last fence by up to four, and
  // three more fences can arrive while the registered aged flag closes the broadcast.
  localparam [BSW_SEQ_W-1:0] OPEN_AGE = BSW_SEQ_W'(BSW_AGE_PASS + 1);

  // A fill may trail its miss's stamp by up to BSW_AGE_FILL fences, because the miss can join a
  // walk result that keeps an older stamp, and may lead the last fence sent by up to four. Its miss
  // may be at most FILL_AGE fences older than that fence.
  localparam [BSW_SEQ_W:0] FILL_BEHIND = (BSW_SEQ_W + 1)'(BSW_AGE_FILL);
  localparam [BSW_SEQ_W:0] FILL_AHEAD = (BSW_SEQ_W + 1)'(4);
  localparam [BSW_SEQ_W-1:0] FILL_AGE = BSW_SEQ_W'(BSW_AGE_MISS_LIMIT);

  // A fill arrives less than BSW_AGE_WINDOW fences behind the last fence sent, so the L1 can still
  // compare it
  localparam [BSW_SEQ_W-1:0] FILL_TRAIL = BSW_SEQ_W'(BSW_AGE_WINDOW - 1);

  integer i;

  // Fold VA bits 49:21 (VPN bits 37:9) in groups of log2(NUM_SLICES) bits
  function automatic [BSW_HOME_W-1:0] home_of(input [BSW_VPN_W-1:0] vpn);
    integer b;
    begin
      home_of = {BSW_HOME_W{1'b0}};
      if (NUM_SLICES > 1) begin
        for (b = 9; b <= 37; b = b + 1) begin
          home_of[(b-9)%GROUP_W] = home_of[(b-9)%GROUP_W] ^ vpn[b];
        end
      end
    end
  endfunction

  // Decode the ports
  wire [BSW_SLOT_W-1:0] miss_slot = miss_msg[BSW_MISS_ID_LSB+:BSW_SLOT_W];
  wire [BSW_L1_IDX_W-1:0] miss_l1 = miss_msg[BSW_MISS_ID_LSB+BSW_SLOT_W+:BSW_L1_IDX_W];
  wire [BSW_SEQ_W-1:0] miss_seq = miss_msg[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SLOT_W-1:0] fill_slot = fill_msg[BSW_FILL_ID_LSB+:BSW_SLOT_W];
  wire [BSW_L1_IDX_W-1:0] fill_l1 = fill_msg[BSW_FILL_ID_LSB+BSW_SLOT_W+:BSW_L1_IDX_W];
  wire [BSW_SEQ_W-1:0] fill_seq = fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire miss_fire = miss_valid && miss_ready;
  wire [BSW_HOME_W-1:0] miss_home = miss_msg[BSW_MISS_HOME_LSB+:BSW_HOME_W];
  wire [BSW_VPN_W-1:0] miss_vpn = miss_msg[BSW_MISS_VPN_LSB+:BSW_VPN_W];
  wire miss_homed = (miss_home == home_of(miss_vpn));

  // Track the presented miss
  reg miss_hold_q;
  reg [BSW_MISS_W-1:0] miss_msg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_hold_q <= 1'b0;
      miss_msg_q  <= {BSW_MISS_W{1'b0}};
    end else begin
      miss_hold_q <= miss_valid && !miss_ready;
      miss_msg_q  <= miss_msg;
    end
  end

  // Track the last fence sent to the L1
  reg [BSW_SEQ_W-1:0] fence_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_last_q <= {BSW_SEQ_W{1'b0}};
    end else if (fence_valid) begin
      fence_last_q <= fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
    end
  end

  // Track the open misses and their stamps
  reg [NSLOT-1:0] open_q;
  reg [BSW_SEQ_W-1:0] open_seq_q[0:NSLOT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {NSLOT{1'b0}};
      for (i = 0; i < NSLOT; i = i + 1) begin
        open_seq_q[i] <= {BSW_SEQ_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NSLOT; i = i + 1) begin
        if (fill_valid && (fill_slot == i[BSW_SLOT_W-1:0])) begin
          open_q[i] <= 1'b0;
        end else if (miss_fire && (miss_slot == i[BSW_SLOT_W-1:0])) begin
          open_q[i] <= 1'b1;
          open_seq_q[i] <= miss_seq;
        end
      end
    end
  end

  assign miss_open  = open_q;
  assign fence_last = fence_last_q;

  genvar g;

  // Place every open stamp against the last fence
  wire [NSLOT-1:0] open_young;

  generate
    for (g = 0; g < NSLOT; g = g + 1) begin : g_open_seq
      assign miss_open_seq[g*BSW_SEQ_W+:BSW_SEQ_W] = open_seq_q[g];
      assign open_young[g] = !open_q[g] || ((fence_last_q - open_seq_q[g]) < OPEN_AGE);
    end
  endgenerate

  // Place the stamp and the fill count against the last fence
  wire [BSW_SEQ_W-1:0] miss_behind = fence_last_q - miss_seq;
  wire [BSW_SEQ_W-1:0] fill_lead = fill_seq - open_seq_q[fill_slot];
  wire [BSW_SEQ_W-1:0] fence_lead = fence_last_q - open_seq_q[fill_slot];
  wire [BSW_SEQ_W-1:0] fill_floor = fill_lead + FILL_BEHIND[BSW_SEQ_W-1:0];
  wire fill_recent = ((fill_seq - fence_last_q + FILL_TRAIL) <= (FILL_TRAIL + FILL_AHEAD[BSW_SEQ_W-1:0]));
  wire fill_in_window = ({1'b0, fill_floor} <= {1'b0, fence_lead} + FILL_BEHIND + FILL_AHEAD) &&
      fill_recent;

  // Miss port rules of the L1
  if (L1_ASSERT) begin : g_l1_assert
    p_miss_stable :
    assert property (@(posedge clk) !rst_n || !miss_hold_q ||
                     (miss_valid && (miss_msg == miss_msg_q)));
    p_miss_index :
    assert property (@(posedge clk) !rst_n || !miss_valid ||
                     (miss_l1 == L1_INDEX[BSW_L1_IDX_W-1:0]));
    p_miss_fresh :
    assert property (@(posedge clk) !rst_n || !miss_valid || !open_q[miss_slot]);
    p_miss_home :
    assert property (@(posedge clk) !rst_n || !miss_valid || miss_homed);
    p_miss_stamp :
    assert property (@(posedge clk) !rst_n || !miss_valid || (miss_behind < STAMP_BEHIND));
    p_open_age :
    assert property (@(posedge clk) !rst_n || (&open_young));
  end else begin : g_l1_assume
    p_miss_stable :
    assume property (@(posedge clk) !rst_n || !miss_hold_q ||
                     (miss_valid && (miss_msg == miss_msg_q)));
    p_miss_index :
    assume property (@(posedge clk) !rst_n || !miss_valid ||
                     (miss_l1 == L1_INDEX[BSW_L1_IDX_W-1:0]));
    p_miss_fresh :
    assume property (@(posedge clk) !rst_n || !miss_valid || !open_q[miss_slot]);
    p_miss_home :
    assume property (@(posedge clk) !rst_n || !miss_valid || miss_homed);
    p_miss_stamp :
    assume property (@(posedge clk) !rst_n || !miss_valid || (miss_behind < STAMP_BEHIND));
    p_open_age :
    assume property (@(posedge clk) !rst_n || (&open_young));
  end

  // Fill port rules of the network
  if (NET_ASSERT) begin : g_net_assert
    p_fill_open :
    assert property (@(posedge clk) !rst_n || !fill_valid || open_q[fill_slot]);
    p_fill_index :
    assert property (@(posedge clk) !rst_n || !fill_valid ||
                     (fill_l1 == L1_INDEX[BSW_L1_IDX_W-1:0]));
    p_fill_window :
    assert property (@(posedge clk) !rst_n || !fill_valid || fill_in_window);
    p_fill_age :
    assert property (@(posedge clk) !rst_n || !fill_valid || (fence_lead < FILL_AGE));
  end else begin : g_net_assume
    p_fill_open :
    assume property (@(posedge clk) !rst_n || !fill_valid || open_q[fill_slot]);
    p_fill_index :
    assume property (@(posedge clk) !rst_n || !fill_valid ||
                     (fill_l1 == L1_INDEX[BSW_L1_IDX_W-1:0]));
    p_fill_window :
    assume property (@(posedge clk) !rst_n || !fill_valid || fill_in_window);
    p_fill_age :
    assume property (@(posedge clk) !rst_n || !fill_valid || (fence_lead < FILL_AGE));
  end

endmodule

`default_nettype wire
