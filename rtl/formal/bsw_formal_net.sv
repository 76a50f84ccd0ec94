// Network formal checks
`default_nettype none

module bsw_formal_net #(
    parameter NUM_L1 = 2,
    parameter NUM_SLICES = 2,
    parameter MISS_BOUND = NUM_L1 + 1,
    parameter FILL_BOUND = 2 * NUM_SLICES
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
    input wire                             miss_aged,
    input wire [               NUM_L1-1:0] skid_valid,
    input wire [    NUM_L1*BSW_MISS_W-1:0] skid_msg,
    input wire [         2*NUM_SLICES-1:0] buf_valid,
    input wire [NUM_SLICES*BSW_MISS_W-1:0] buf_head,
    input wire [NUM_SLICES*BSW_MISS_W-1:0] buf_tail,
    input wire [         2*NUM_SLICES-1:0] fill_buf_valid,
    input wire [           NUM_SLICES-1:0] fill_buf_wr,
    input wire [           NUM_SLICES-1:0] fill_buf_rd,
    input wire [NUM_SLICES*BSW_FILL_W-1:0] fill_buf_msg0,
    input wire [NUM_SLICES*BSW_FILL_W-1:0] fill_buf_msg1,
    input wire [           NUM_SLICES-1:0] fill_pop,
    input wire [    NUM_L1*NUM_SLICES-1:0] fill_mask
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  localparam SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam NUM_IDS = NUM_L1 << BSW_SLOT_W;
  localparam ID_W = BSW_MISS_ID_W;
  localparam FOLD_LSB = 9;
  localparam [BSW_SEQ_W-1:0] FENCE_LEAD_LIMIT = BSW_SEQ_W'(BSW_AGE_MISS_LIMIT);

  // A fill trails the last fence by less than the L1's window, which is this much below the lead
  // limit of its miss
  localparam [BSW_SEQ_W-1:0] TRAIL_GAP = BSW_SEQ_W'(BSW_AGE_MISS_LIMIT - BSW_AGE_WINDOW + 1);

  integer i;
  integer j;
  integer s;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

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

  function automatic [ID_W-1:0] miss_id_of(input [BSW_MISS_W-1:0] miss);
    miss_id_of = miss[BSW_MISS_ID_LSB+:ID_W];
  endfunction

  function automatic [ID_W-1:0] fill_id_of(input [BSW_FILL_W-1:0] fill);
    fill_id_of = fill[BSW_FILL_ID_LSB+:ID_W];
  endfunction

  function automatic [BSW_SEQ_W-1:0] miss_seq_of(input [BSW_MISS_W-1:0] miss);
    miss_seq_of = miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
  endfunction

  function automatic [BSW_SEQ_W-1:0] fill_seq_of(input [BSW_FILL_W-1:0] fill);
    fill_seq_of = fill[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  endfunction

  // Decide whether an ID names an existing L1
  function automatic id_known(input [ID_W-1:0] id);
    id_known = ({1'b0, id[ID_W-1:BSW_SLOT_W]} < NUM_L1[BSW_L1_IDX_W:0]);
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

  // Decide whether a stamp is at least BSW_AGE_LIMIT fences behind
  function automatic stamp_behind(input [BSW_SEQ_W-1:0] stamp);
    reg [BSW_SEQ_W-1:0] behind;
    begin
      behind = fence_seq_late_q - 1'b1 - stamp;
      stamp_behind = (behind >= BSW_AGE_LIMIT);
    end
  endfunction

  // Find the slice that a fill arbiter grants when every slice requests
  function automatic [NUM_SLICES-1:0] arb_first(input [NUM_SLICES-1:0] mask);
    arb_first = (mask != {NUM_SLICES{1'b0}}) ? (mask & (~mask + 1'b1)) :
        {{(NUM_SLICES - 1) {1'b0}}, 1'b1};
  endfunction

  // Drive the fence broadcast
  // Only the sequence number is read by the contracts, so the other fields stay zero.
  wire [31:0] fence_free;

  bsw_formal_anyseq u_fence (.value(fence_free));

  wire fence_valid = fence_free[BSW_SEQ_W];
  wire [BSW_FMSG_W-1:0] fence_msg = {{(BSW_FMSG_W - BSW_SEQ_W) {1'b0}}, fence_free[BSW_SEQ_W-1:0]};

  // Watch one miss ID
  wire [31:0] watch_free;

  bsw_formal_anyconst u_watch (.value(watch_free));

  wire [ID_W-1:0] watch = watch_free[ID_W-1:0];

  always @(*) begin
    assume (id_known(watch));
  end

  // Assert the network side of each slice port
  wire [NUM_SLICES*NUM_IDS-1:0] sl_open;
  wire [NUM_SLICES*NUM_IDS*BSW_SEQ_W-1:0] sl_stamp;
  wire [NUM_SLICES*BSW_SEQ_W-1:0] sl_fence_seq;

  genvar g;

  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_slice
      bsw_contract_slice #(
          .NUM_L1      (NUM_L1),
          .NUM_SLICES  (NUM_SLICES),
          .SLICE_INDEX (g),
          .NET_ASSERT  (1),
          .SLICE_ASSERT(0)
      ) u_contract (
          .clk        (clk),
          .rst_n      (rst_n),
          .miss_valid (sl_miss_valid[g]),
          .miss_ready (sl_miss_ready[g]),
          .miss_msg   (sl_miss_msg[g*BSW_MISS_W+:BSW_MISS_W]),
          .fill_valid (sl_fill_valid[g]),
          .fill_ready (sl_fill_ready[g]),
          .fill_msg   (sl_fill_msg[g*BSW_FILL_W+:BSW_FILL_W]),
          .fence_valid(fence_valid),
          .fence_msg  (fence_msg),
          .miss_open  (sl_open[g*NUM_IDS+:NUM_IDS]),
          .miss_stamp (sl_stamp[g*NUM_IDS*BSW_SEQ_W+:NUM_IDS*BSW_SEQ_W]),
          .fence_seq  (sl_fence_seq[g*BSW_SEQ_W+:BSW_SEQ_W])
      );
    end
  endgenerate

  // Assume the shootdown side of the count contract
  wire [BSW_SEQ_W-1:0] fence_seq;

  bsw_contract_count #(
      .SHOOT_ASSERT(0),
      .NET_ASSERT  (1)
  ) u_contract_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .fence_valid   (fence_valid),
      .fence_msg     (fence_msg),
      .fence_next_seq(fence_next_seq),
      .miss_aged     (miss_aged),
      .fence_last    (fence_seq)
  );

  // Assert the network side of each L1 port
  wire [NUM_IDS-1:0] l1_open;
  wire [NUM_IDS*BSW_SEQ_W-1:0] l1_stamp;
  wire [NUM_L1*BSW_SEQ_W-1:0] l1_fence_last;
  wire [BSW_SEQ_W-1:0] l1_fence_seq = l1_fence_last[BSW_SEQ_W-1:0];

  generate
    for (g = 0; g < NUM_L1; g = g + 1) begin : g_l1
      bsw_contract_l1 #(
          .L1_ASSERT (0),
          .NET_ASSERT(1),
          .L1_INDEX  (g),
          .NUM_SLICES(NUM_SLICES)
      ) u_contract (
          .clk          (clk),
          .rst_n        (rst_n),
          .miss_valid   (l1_miss_valid[g]),
          .miss_ready   (l1_miss_ready[g]),
          .miss_msg     (l1_miss_msg[g*BSW_MISS_W+:BSW_MISS_W]),
          .fill_valid   (l1_fill_valid[g]),
          .fill_msg     (l1_fill_msg[g*BSW_FILL_W+:BSW_FILL_W]),
          .fence_valid  (fence_valid),
          .fence_msg    (fence_msg),
          .miss_open    (l1_open[g*BSW_L1_SLOTS+:BSW_L1_SLOTS]),
          .miss_open_seq(l1_stamp[g*BSW_L1_SLOTS*BSW_SEQ_W+:BSW_L1_SLOTS*BSW_SEQ_W]),
          .fence_last   (l1_fence_last[g*BSW_SEQ_W+:BSW_SEQ_W])
      );
    end
  endgenerate

  wire [NUM_L1-1:0] l1_miss_fire = l1_miss_valid & l1_miss_ready;

  // Name the miss and fill of each port
  reg [NUM_L1*ID_W-1:0] l1_miss_id;
  reg [NUM_L1*ID_W-1:0] l1_fill_id;
  reg [NUM_SLICES*ID_W-1:0] sl_miss_id;
  reg [NUM_SLICES*ID_W-1:0] sl_fill_id;

  always @(*) begin
    for (i = 0; i < NUM_L1; i = i + 1) begin
      l1_miss_id[i*ID_W+:ID_W] = miss_id_of(l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W]);
      l1_fill_id[i*ID_W+:ID_W] = fill_id_of(l1_fill_msg[i*BSW_FILL_W+:BSW_FILL_W]);
    end
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      sl_miss_id[s*ID_W+:ID_W] = miss_id_of(sl_miss_msg[s*BSW_MISS_W+:BSW_MISS_W]);
      sl_fill_id[s*ID_W+:ID_W] = fill_id_of(sl_fill_msg[s*BSW_FILL_W+:BSW_FILL_W]);
    end
  end

  // Follow every miss and fill through the network
  reg [NUM_IDS-1:0] miss_path_q;
  reg [NUM_IDS-1:0] fill_path_q;
  reg [NUM_IDS*SLICE_W-1:0] home_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_path_q <= {NUM_IDS{1'b0}};
      fill_path_q <= {NUM_IDS{1'b0}};
    end else begin
      for (j = 0; j < NUM_IDS; j = j + 1) begin
        for (i = 0; i < NUM_L1; i = i + 1) begin
          if (l1_miss_fire[i] && (l1_miss_id[i*ID_W+:ID_W] == j)) miss_path_q[j] <= 1'b1;
          if (l1_fill_valid[i] && (l1_fill_id[i*ID_W+:ID_W] == j)) fill_path_q[j] <= 1'b0;
        end
        for (s = 0; s < NUM_SLICES; s = s + 1) begin
          if (sl_miss_valid[s] && sl_miss_ready[s] && (sl_miss_id[s*ID_W+:ID_W] == j)) begin
            miss_path_q[j] <= 1'b0;
          end
          if (sl_fill_valid[s] && sl_fill_ready[s] && (sl_fill_id[s*ID_W+:ID_W] == j)) begin
            fill_path_q[j] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < NUM_IDS; j = j + 1) begin
      for (i = 0; i < NUM_L1; i = i + 1) begin
        if (l1_miss_fire[i] && (l1_miss_id[i*ID_W+:ID_W] == j)) begin
          home_q[j*SLICE_W+:SLICE_W] <= home_of(l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W]);
        end
      end
    end
  end

  // Keep the number of every fill as it entered the network
  reg [NUM_IDS*BSW_SEQ_W-1:0] fill_seq_q;

  always @(posedge clk) begin
    for (j = 0; j < NUM_IDS; j = j + 1) begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        if (sl_fill_valid[s] && sl_fill_ready[s] && (sl_fill_id[s*ID_W+:ID_W] == j)) begin
          fill_seq_q[j*BSW_SEQ_W+:BSW_SEQ_W] <= fill_seq_of(sl_fill_msg[s*BSW_FILL_W+:BSW_FILL_W]);
        end
      end
    end
  end

  // Find the fills that wait in a fill buffer, which are the fills on their way and not in an
  // L1's fill register
  reg [NUM_IDS-1:0] fill_waiting;

  always @(*) begin
    for (j = 0; j < NUM_IDS; j = j + 1) begin
      fill_waiting[j] = fill_path_q[j];
      for (i = 0; i < NUM_L1; i = i + 1) begin
        if (l1_fill_valid[i] && (l1_fill_id[i*ID_W+:ID_W] == j)) fill_waiting[j] = 1'b0;
      end
    end
  end

  // Note whether each buffer head lost arbitration in the last cycle, and whether reset has
  // been left for a cycle
  reg [NUM_SLICES-1:0] head_waited_q;
  reg reset_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_waited_q <= {NUM_SLICES{1'b0}};
      reset_left_q  <= 1'b0;
    end else begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        head_waited_q[s] <= (fill_buf_valid[2*s+:2] != 2'b00) && !fill_pop[s];
      end
      reset_left_q <= 1'b1;
    end
  end

  // Keep the watched miss and fill as they entered the network
  reg [BSW_MISS_W-1:0] watch_miss_q;
  reg [BSW_FILL_W-1:0] watch_fill_q;

  always @(posedge clk) begin
    for (i = 0; i < NUM_L1; i = i + 1) begin
      if (l1_miss_fire[i] && (l1_miss_id[i*ID_W+:ID_W] == watch)) begin
        watch_miss_q <= l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W];
      end
    end
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (sl_fill_valid[s] && sl_fill_ready[s] && (sl_fill_id[s*ID_W+:ID_W] == watch)) begin
        watch_fill_q <= sl_fill_msg[s*BSW_FILL_W+:BSW_FILL_W];
      end
    end
  end

  // Measure a fill's count against the stamp its L1 recorded
  function automatic fill_fits(input [BSW_FILL_W-1:0] fill, input [BSW_SEQ_W-1:0] limit);
    reg [BSW_SEQ_W-1:0] stamp;
    reg [BSW_SEQ_W-1:0] fill_lead;
    reg [BSW_SEQ_W-1:0] fence_lead;
    reg [BSW_SEQ_W-1:0] fill_floor;
    begin
      stamp = l1_stamp[fill_id_of(fill)*BSW_SEQ_W+:BSW_SEQ_W];
      fill_lead = fill_seq_of(fill) - stamp;
      fence_lead = l1_fence_seq - stamp;
      fill_floor = fill_lead + BSW_SEQ_W'(BSW_AGE_FILL);
      fill_fits = ({1'b0, fill_floor} <= {1'b0, fence_lead} + (BSW_SEQ_W + 1)'(BSW_AGE_FILL + 4)) &&
          (fence_lead < limit) &&
          ((fill_seq_of(fill) - l1_fence_seq + (limit - TRAIL_GAP)) <= (limit - TRAIL_GAP + 3'd4));
    end
  endfunction

  // Deliver every miss once, unchanged, to its home slice, and every fill once to its L1
  always @(*) begin
`ifdef BSW_CHECK_ONCE
    if (rst_n) begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        if (sl_miss_valid[s]) begin
          assert (miss_path_q[sl_miss_id[s*ID_W+:ID_W]]);
          assert (home_q[sl_miss_id[s*ID_W+:ID_W]*SLICE_W+:SLICE_W] == s);
          assert (miss_seq_of(
              sl_miss_msg[s*BSW_MISS_W+:BSW_MISS_W]
          ) == l1_stamp[sl_miss_id[s*ID_W+:ID_W]*BSW_SEQ_W+:BSW_SEQ_W]);
          if (sl_miss_id[s*ID_W+:ID_W] == watch) begin
            assert (sl_miss_msg[s*BSW_MISS_W+:BSW_MISS_W] == watch_miss_q);
          end
        end
      end
      for (i = 0; i < NUM_L1; i = i + 1) begin
        if (l1_fill_valid[i]) begin
          assert (fill_path_q[l1_fill_id[i*ID_W+:ID_W]]);
          if (l1_fill_id[i*ID_W+:ID_W] == watch) begin
            assert (l1_fill_msg[i*BSW_FILL_W+:BSW_FILL_W] == watch_fill_q);
          end
        end
      end
    end
`endif
  end

  // Raise the age flag two cycles after the network holds aged misses or fills
  reg aged_now;
  reg behind_now;
  reg aged_seen_q;
  reg behind_seen_q;
  reg aged_late_q;
  reg behind_late_q;

  always @(*) begin
    aged_now   = 1'b0;
    behind_now = 1'b0;
    for (i = 0; i < NUM_L1; i = i + 1) begin
      if (l1_miss_valid[i]) begin
        aged_now = aged_now || stamp_aged(miss_seq_of(l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W]));
        behind_now = behind_now || stamp_behind(miss_seq_of(l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W]));
      end
    end
    for (j = 0; j < NUM_IDS; j = j + 1) begin
      if (miss_path_q[j]) begin
        aged_now   = aged_now || stamp_aged(l1_stamp[j*BSW_SEQ_W+:BSW_SEQ_W]);
        behind_now = behind_now || stamp_behind(l1_stamp[j*BSW_SEQ_W+:BSW_SEQ_W]);
      end
      if (fill_waiting[j]) begin
        aged_now   = aged_now || stamp_aged(fill_seq_q[j*BSW_SEQ_W+:BSW_SEQ_W]);
        behind_now = behind_now || stamp_behind(fill_seq_q[j*BSW_SEQ_W+:BSW_SEQ_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_seen_q   <= 1'b0;
      behind_seen_q <= 1'b0;
      aged_late_q   <= 1'b0;
      behind_late_q <= 1'b0;
    end else begin
      aged_seen_q   <= aged_now;
      behind_seen_q <= behind_now;
      aged_late_q   <= aged_seen_q;
      behind_late_q <= behind_seen_q;
    end
  end

  always @(*) begin
`ifdef BSW_CHECK_AGED
    if (rst_n) begin
      assert (!aged_late_q || miss_aged);
      assert (!miss_aged || behind_late_q);
    end
`endif
  end

  // Raise the age flag exactly for aged misses and fills
  // This relies on the numbering and the aged hold of the count contract.
  always @(*) begin
`ifdef BSW_CHECK_AGED_EXACT
    if (rst_n) begin
      assert (miss_aged == aged_late_q);
      for (j = 0; j < NUM_IDS; j = j + 1) begin
        if (miss_path_q[j])
          assert ((fence_seq - l1_stamp[j*BSW_SEQ_W+:BSW_SEQ_W]) < BSW_SEQ_W'(BSW_AGE_WINDOW + 4));
      end
    end
`endif
  end

  // Deliver the watched miss and fill within their bounds
  // The home slice's miss_ready is high from the cycle the watched miss is taken until it leaves.
  reg [3:0] miss_age_q;
  reg [3:0] fill_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_age_q <= 4'd0;
      fill_age_q <= 4'd0;
    end else begin
      if (miss_age_q != 4'd15) miss_age_q <= miss_age_q + 4'd1;
      if (fill_age_q != 4'd15) fill_age_q <= fill_age_q + 4'd1;
      for (i = 0; i < NUM_L1; i = i + 1) begin
        if (l1_miss_fire[i] && (l1_miss_id[i*ID_W+:ID_W] == watch)) miss_age_q <= 4'd1;
      end
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        if (sl_fill_valid[s] && sl_fill_ready[s] && (sl_fill_id[s*ID_W+:ID_W] == watch)) begin
          fill_age_q <= 4'd1;
        end
      end
    end
  end

  always @(*) begin
`ifdef BSW_CHECK_BOUND
    if (rst_n) begin
      for (i = 0; i < NUM_L1; i = i + 1) begin
        if (l1_miss_fire[i] && (l1_miss_id[i*ID_W+:ID_W] == watch)) begin
          assume (sl_miss_ready[home_of(l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W])]);
        end
      end
      if (miss_path_q[watch]) assume (sl_miss_ready[home_q[watch*SLICE_W+:SLICE_W]]);
      assert (!miss_path_q[watch] || (miss_age_q <= MISS_BOUND));
      assert (!fill_path_q[watch] || (fill_age_q <= FILL_BOUND));
    end
`endif
  end

  // Place and count lemmas that make the checks inductive
  reg [1:0] miss_places;
  reg [2:0] fill_places;
  reg [2:0] holders;
  reg [BSW_MISS_W-1:0] entry;
  reg [BSW_FILL_W-1:0] fill_entry;
  reg [ID_W-1:0] dest;
  reg fill_head;
  reg [BSW_SEQ_W-1:0] fill_limit;
  reg [3:0] fill_age_limit;

  always @(*) begin
`ifdef BSW_CHECK_LEMMA
    if (rst_n) begin
      for (i = 0; i < NUM_L1; i = i + 1) begin
        assert (l1_fence_last[i*BSW_SEQ_W+:BSW_SEQ_W] == fence_seq);
      end
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        assert (sl_fence_seq[s*BSW_SEQ_W+:BSW_SEQ_W] == fence_seq);
      end

      // Skid registers of the miss path
      for (i = 0; i < NUM_L1; i = i + 1) begin
        assert (!(l1_miss_ready[i] && skid_valid[i]));
        if (skid_valid[i]) begin
          entry = skid_msg[i*BSW_MISS_W+:BSW_MISS_W];
          assert (miss_id_of(entry) >> BSW_SLOT_W == i);
          assert (miss_path_q[miss_id_of(entry)]);
          assert (entry[BSW_MISS_HOME_LSB+:BSW_HOME_W] == home_of(entry));
          assert (home_q[miss_id_of(entry)*SLICE_W+:SLICE_W] == home_of(entry));
          assert (miss_seq_of(entry) == l1_stamp[miss_id_of(entry)*BSW_SEQ_W+:BSW_SEQ_W]);
          if (miss_id_of(entry) == watch) assert (entry == watch_miss_q);
        end
      end

      // Slice buffers
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        assert (!buf_valid[2*s+1] || buf_valid[2*s]);
        for (j = 0; j < 2; j = j + 1) begin
          entry = (j == 0) ? buf_head[s*BSW_MISS_W+:BSW_MISS_W] :
              buf_tail[s*BSW_MISS_W+:BSW_MISS_W];
          if (buf_valid[2*s+j]) begin
            assert (id_known(miss_id_of(entry)));
            assert (miss_path_q[miss_id_of(entry)]);
            assert (home_of(entry) == s);
            assert (home_q[miss_id_of(entry)*SLICE_W+:SLICE_W] == s);
            assert (miss_seq_of(entry) == l1_stamp[miss_id_of(entry)*BSW_SEQ_W+:BSW_SEQ_W]);
            if (miss_id_of(entry) == watch) assert (entry == watch_miss_q);
          end
        end
      end

      // Fill buffers and fill registers. Each position has its own lag limit, one fence tighter
      // than the next position, because at most one fence is broadcast per cycle. These limits
      // and the priority of a head that lost hold for two slices only.
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        if (!reset_left_q) begin
          assert (!sl_fill_ready[s]);
          assert (fill_buf_valid[2*s+:2] == 2'b00);
          assert (!fill_buf_wr[s] && !fill_buf_rd[s]);
        end else begin
          assert (sl_fill_ready[s] == (fill_buf_valid[2*s+:2] != 2'b11));
        end
        if (fill_buf_valid[2*s] ^ fill_buf_valid[2*s+1]) begin
          assert (fill_buf_valid[2*s+fill_buf_rd[s]]);
          assert (fill_buf_wr[s] != fill_buf_rd[s]);
        end else begin
          assert (fill_buf_wr[s] == fill_buf_rd[s]);
        end
        if (fill_buf_valid[2*s+:2] == 2'b11) assert (head_waited_q[s]);
        if (head_waited_q[s]) begin
          assert (fill_buf_valid[2*s+:2] != 2'b00);
          fill_entry = fill_buf_rd[s] ? fill_buf_msg1[s*BSW_FILL_W+:BSW_FILL_W] :
              fill_buf_msg0[s*BSW_FILL_W+:BSW_FILL_W];
          dest = fill_id_of(fill_entry) >> BSW_SLOT_W;
          assert (arb_first(fill_mask[dest*NUM_SLICES+:NUM_SLICES]) == (1 << s));
        end
        for (j = 0; j < 2; j = j + 1) begin
          fill_entry = (j == 0) ? fill_buf_msg0[s*BSW_FILL_W+:BSW_FILL_W] :
              fill_buf_msg1[s*BSW_FILL_W+:BSW_FILL_W];
          fill_head = (j == fill_buf_rd[s]);
          if (!fill_head) begin
            fill_limit = FENCE_LEAD_LIMIT - 2'd3;
            fill_age_limit = 4'd1;
          end else if (!head_waited_q[s]) begin
            fill_limit = FENCE_LEAD_LIMIT - 2'd2;
            fill_age_limit = 4'd2;
          end else begin
            fill_limit = FENCE_LEAD_LIMIT - 2'd1;
            fill_age_limit = 4'd3;
          end
          if (fill_buf_valid[2*s+j]) begin
            assert (id_known(fill_id_of(fill_entry)));
            assert (fill_path_q[fill_id_of(fill_entry)]);
            assert (fill_seq_of(
                fill_entry
            ) == fill_seq_q[fill_id_of(
                fill_entry
            )*BSW_SEQ_W+:BSW_SEQ_W]);
            assert (fill_fits(fill_entry, fill_limit));
            if (fill_id_of(fill_entry) == watch) begin
              assert (fill_entry == watch_fill_q);
              assert (fill_age_q <= fill_age_limit);
            end
          end
        end
      end
      for (i = 0; i < NUM_L1; i = i + 1) begin
        if (l1_fill_valid[i]) begin
          assert (fill_path_q[l1_fill_id[i*ID_W+:ID_W]]);
          if (l1_fill_id[i*ID_W+:ID_W] == watch) begin
            assert (l1_fill_msg[i*BSW_FILL_W+:BSW_FILL_W] == watch_fill_q);
          end
        end
      end

      // Every open miss is in exactly one place
      for (j = 0; j < NUM_IDS; j = j + 1) begin
        miss_places = 2'd0;
        fill_places = 3'd0;
        holders = {2'd0, miss_path_q[j]} + {2'd0, fill_path_q[j]};
        for (i = 0; i < NUM_L1; i = i + 1) begin
          if (skid_valid[i] && (miss_id_of(skid_msg[i*BSW_MISS_W+:BSW_MISS_W]) == j)) begin
            miss_places = miss_places + 2'd1;
          end
          if (l1_fill_valid[i] && (l1_fill_id[i*ID_W+:ID_W] == j)) begin
            fill_places = fill_places + 3'd1;
          end
        end
        for (s = 0; s < NUM_SLICES; s = s + 1) begin
          if (buf_valid[2*s] && (miss_id_of(buf_head[s*BSW_MISS_W+:BSW_MISS_W]) == j)) begin
            miss_places = miss_places + 2'd1;
          end
          if (buf_valid[2*s+1] && (miss_id_of(buf_tail[s*BSW_MISS_W+:BSW_MISS_W]) == j)) begin
            miss_places = miss_places + 2'd1;
          end
          if (fill_buf_valid[2*s] && (fill_id_of(
                  fill_buf_msg0[s*BSW_FILL_W+:BSW_FILL_W]
              ) == j)) begin
            fill_places = fill_places + 3'd1;
          end
          if (fill_buf_valid[2*s+1] && (fill_id_of(
                  fill_buf_msg1[s*BSW_FILL_W+:BSW_FILL_W]
              ) == j)) begin
            fill_places = fill_places + 3'd1;
          end
          holders = holders + {2'd0, sl_open[s*NUM_IDS+j]};
          if (sl_open[s*NUM_IDS+j]) begin
            assert (sl_stamp[(s*NUM_IDS+j)*BSW_SEQ_W+:BSW_SEQ_W] ==
                    l1_stamp[j*BSW_SEQ_W+:BSW_SEQ_W]);
          end
        end
        assert (miss_places == {1'b0, miss_path_q[j]});
        assert (fill_places == {2'b0, fill_path_q[j]});
        assert (holders == {2'd0, l1_open[j]});
      end
    end
`endif
  end

endmodule

`default_nettype wire
