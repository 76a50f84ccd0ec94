// Network formal twin checks
`default_nettype none

module bsw_formal_twin_net #(
    parameter NUM_L1 = 16,
    parameter NUM_SLICES = 4
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [               NUM_L1-1:0] l1_miss_valid,
    input wire [               NUM_L1-1:0] l1_miss_ready,
    input wire [    NUM_L1*BSW_MISS_W-1:0] l1_miss_msg,
    input wire [           NUM_SLICES-1:0] sl_miss_valid,
    input wire [           NUM_SLICES-1:0] sl_miss_ready,
    input wire [NUM_SLICES*BSW_MISS_W-1:0] sl_miss_msg,
    input wire [           NUM_SLICES-1:0] sl_fill_valid,
    input wire [           NUM_SLICES-1:0] sl_fill_ready,
    input wire [NUM_SLICES*BSW_FILL_W-1:0] sl_fill_msg,
    input wire [               NUM_L1-1:0] l1_fill_valid,
    input wire [    NUM_L1*BSW_FILL_W-1:0] l1_fill_msg,
    input wire [            BSW_SEQ_W-1:0] fence_next_seq,
    input wire                             miss_aged
);

  `include "bsw_defs.vh"

  localparam SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam NUM_IDS = NUM_L1 << BSW_SLOT_W;
  localparam ID_W = BSW_MISS_ID_W;
  localparam FOLD_LSB = 9;
  localparam [5:0] MISS_BOUND = NUM_L1[5:0] + 6'd1;
  localparam [5:0] FILL_BOUND = 2 * NUM_SLICES[5:0];

  // Fold VPN[37:9] into a slice number
  function automatic [SLICE_W-1:0] home_of(input [BSW_MISS_W-1:0] miss);
    integer b;
    begin
      home_of = {SLICE_W{1'b0}};
      if (NUM_SLICES > 1) begin
        for (b = FOLD_LSB; b < BSW_VPN_W; b = b + 1) begin
          home_of[(b-FOLD_LSB)%SLICE_W] = home_of[(b-FOLD_LSB)%SLICE_W] ^ miss[BSW_MISS_VPN_LSB+b];
        end
      end
    end
  endfunction

  // Keep the next fence number of the last cycle, which the network compares with
  reg [BSW_SEQ_W-1:0] fence_seq_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_seq_late_q <= {{(BSW_SEQ_W - 1) {1'b0}}, 1'b1};
    end else begin
      fence_seq_late_q <= fence_next_seq;
    end
  end

  // Decide whether a stamp is BSW_AGE_LIMIT to twice that many fences behind the last broadcast
  function automatic stamp_aged(input [BSW_SEQ_W-1:0] stamp);
    reg [BSW_SEQ_W-1:0] behind;
    begin
      behind = fence_seq_late_q - 1'b1 - stamp;
      stamp_aged = (behind[BSW_SEQ_W-1:BSW_SEQ_W-2] == 2'b01);
    end
  endfunction

  // Flag the misses presented by the L1s that are aged
  reg presented_aged;

  always @* begin : p_presented
    integer i;
    presented_aged = 1'b0;
    for (i = 0; i < NUM_L1; i = i + 1) begin
      presented_aged = presented_aged ||
          (l1_miss_valid[i] && stamp_aged(l1_miss_msg[i*BSW_MISS_W+BSW_MISS_SEQ_LSB+:BSW_SEQ_W]));
    end
  end

  // Follow every ID through the network
  wire [NUM_IDS-1:0] held_aged;
  reg aged_seen_q;

  genvar g;

  generate
    for (g = 0; g < NUM_IDS; g = g + 1) begin : g_id
      localparam [ID_W-1:0] ID = g;

      reg                  miss_path_q;
      reg                  fill_path_q;
      reg                  ready_kept_q;
      reg [           5:0] miss_age_q;
      reg [           5:0] fill_age_q;
      reg [BSW_MISS_W-1:0] miss_q;
      reg [BSW_FILL_W-1:0] fill_q;
      reg                  miss_in;
      reg                  miss_out;
      reg                  fill_in;
      reg                  fill_out;
      reg                  miss_wrong;
      reg                  fill_wrong;
      reg [BSW_MISS_W-1:0] miss_new;
      reg [BSW_FILL_W-1:0] fill_new;
      reg [   SLICE_W-1:0] home_new;
      reg                  home_ready;

      // Find the handovers of this ID in this cycle
      always @* begin : p_moves
        integer i;
        integer s;
        miss_in    = 1'b0;
        miss_out   = 1'b0;
        fill_in    = 1'b0;
        fill_out   = 1'b0;
        miss_wrong = 1'b0;
        fill_wrong = 1'b0;
        miss_new   = {BSW_MISS_W{1'b0}};
        fill_new   = {BSW_FILL_W{1'b0}};
        home_ready = 1'b0;
        for (i = 0; i < NUM_L1; i = i + 1) begin
          if (l1_miss_valid[i] && l1_miss_ready[i] &&
              (l1_miss_msg[i*BSW_MISS_W+BSW_MISS_ID_LSB+:ID_W] == ID)) begin
            miss_in  = 1'b1;
            miss_new = l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W];
          end
          if (l1_fill_valid[i] && (l1_fill_msg[i*BSW_FILL_W+BSW_FILL_ID_LSB+:ID_W] == ID)) begin
            fill_out = 1'b1;
            fill_wrong = fill_wrong || !fill_path_q ||
                (l1_fill_msg[i*BSW_FILL_W+:BSW_FILL_W] != fill_q) ||
                (i != (g >> BSW_SLOT_W));
          end
        end
        home_new = home_of(miss_new);
        for (s = 0; s < NUM_SLICES; s = s + 1) begin
          if (home_new == s[SLICE_W-1:0]) home_ready = sl_miss_ready[s];
          if (sl_miss_valid[s] && (sl_miss_msg[s*BSW_MISS_W+BSW_MISS_ID_LSB+:ID_W] == ID)) begin
            miss_out = miss_out || sl_miss_ready[s];
            miss_wrong = miss_wrong || !miss_path_q ||
                (sl_miss_msg[s*BSW_MISS_W+:BSW_MISS_W] != miss_q) || (home_of(miss_q) !=
                s[SLICE_W-1:0]);
          end
          if (sl_fill_valid[s] && sl_fill_ready[s] &&
              (sl_fill_msg[s*BSW_FILL_W+BSW_FILL_ID_LSB+:ID_W] == ID)) begin
            fill_in  = 1'b1;
            fill_new = sl_fill_msg[s*BSW_FILL_W+:BSW_FILL_W];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          miss_path_q  <= 1'b0;
          fill_path_q  <= 1'b0;
          ready_kept_q <= 1'b0;
          miss_age_q   <= 6'd0;
          fill_age_q   <= 6'd0;
        end else begin
          if (miss_in) begin
            miss_path_q  <= 1'b1;
            ready_kept_q <= home_ready;
            miss_age_q   <= 6'd1;
          end else begin
            if (miss_out) miss_path_q <= 1'b0;
            if (!sl_miss_ready[home_of(miss_q)]) ready_kept_q <= 1'b0;
            if (miss_age_q != 6'd63) miss_age_q <= miss_age_q + 6'd1;
          end
          if (fill_in) begin
            fill_path_q <= 1'b1;
            fill_age_q  <= 6'd1;
          end else begin
            if (fill_out) fill_path_q <= 1'b0;
            if (fill_age_q != 6'd63) fill_age_q <= fill_age_q + 6'd1;
          end
        end
      end

      always @(posedge clk) begin
        if (miss_in) miss_q <= miss_new;
        if (fill_in) fill_q <= fill_new;
      end

      // A fill that is not in an L1's fill register waits in its slice's fill buffer
      assign held_aged[g] = (miss_path_q && stamp_aged(
          miss_q[BSW_MISS_SEQ_LSB+:BSW_SEQ_W]
      )) || (fill_path_q && !fill_out && stamp_aged(
          fill_q[BSW_FILL_SEQ_LSB+:BSW_SEQ_W]
      ));

      a_twin_net_miss :
      assert property (@(posedge clk) !rst_n || !miss_wrong)
      else $error("bsw_net: miss %0d reached a slice unsent, changed or away from home", g);

      a_twin_net_fill :
      assert property (@(posedge clk) !rst_n || !fill_wrong)
      else $error("bsw_net: fill %0d reached an L1 unsent, changed or at the wrong L1", g);

      a_twin_net_miss_bound :
      assert property (@(posedge clk) !rst_n || !(miss_path_q && ready_kept_q) ||
                       (miss_age_q <= MISS_BOUND))
      else $error("bsw_net: miss %0d still in the network after %0d cycles", g, miss_age_q);

      a_twin_net_fill_bound :
      assert property (@(posedge clk) !rst_n || !fill_path_q || (fill_age_q <= FILL_BOUND))
      else $error("bsw_net: fill %0d still in the network after %0d cycles", g, fill_age_q);
    end
  endgenerate

  // Compare the age flag with the misses and fills held two cycles before
  reg aged_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_seen_q <= 1'b0;
      aged_late_q <= 1'b0;
    end else begin
      aged_seen_q <= presented_aged || |held_aged;
      aged_late_q <= aged_seen_q;
    end
  end

  a_twin_net_aged :
  assert property (@(posedge clk) !rst_n || (miss_aged == aged_late_q))
  else
    $error(
        "bsw_net: miss_aged is %0d, but an aged miss or fill was %0sheld",
        miss_aged,
        aged_late_q ? "" : "not "
    );

endmodule

`default_nettype wire
