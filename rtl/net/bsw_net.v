// Miss and fill network
`default_nettype none

module bsw_net #(
    parameter NUM_L1 = 16,
    parameter NUM_SLICES = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [               NUM_L1-1:0] l1_miss_valid,
    output wire [               NUM_L1-1:0] l1_miss_ready,
    input  wire [    NUM_L1*BSW_MISS_W-1:0] l1_miss_msg,
    output wire [           NUM_SLICES-1:0] sl_miss_valid,
    input  wire [           NUM_SLICES-1:0] sl_miss_ready,
    output wire [NUM_SLICES*BSW_MISS_W-1:0] sl_miss_msg,
    input  wire [           NUM_SLICES-1:0] sl_fill_valid,
    output wire [           NUM_SLICES-1:0] sl_fill_ready,
    input  wire [NUM_SLICES*BSW_FILL_W-1:0] sl_fill_msg,
    output wire [               NUM_L1-1:0] l1_fill_valid,
    output wire [    NUM_L1*BSW_FILL_W-1:0] l1_fill_msg,
    input  wire [            BSW_SEQ_W-1:0] fence_next_seq,
    output wire                             miss_aged
);

  `include "bsw_defs.vh"

  localparam SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  // A miss is aged once this many fences were broadcast after its stamp. Stamps are compared
  // in half the sequence space, twice this limit, and the margin covers the four cycles the
  // flag takes to stop the broadcast and the pipelines in front of the comparisons.
  localparam [BSW_SEQ_W-1:0] AGE_LIMIT = BSW_AGE_LIMIT;
  localparam [BSW_SEQ_W-1:0] SEQ_FIRST = 1;

  genvar g;

  // Register the next fence number at the boundary
  // It fans out to every age compare, so a flop drives that tree instead of the port. The
  // compares therefore see the number of the cycle before, which the age limit allows for.
  reg [BSW_SEQ_W-1:0] net_fence_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_fence_seq_q <= SEQ_FIRST;
    end else begin
      net_fence_seq_q <= fence_next_seq;
    end
  end

  // Stop the build on a size the fold or the fill ID cannot serve, by instantiating a module that
  // does not exist, because Verilog-2005 has no elaboration error
  localparam SLICES_LEGAL = (NUM_SLICES == 1) || (NUM_SLICES == 2) || (NUM_SLICES == 4) ||
      (NUM_SLICES == 8);

  generate
    if (!SLICES_LEGAL) begin : g_slices_illegal
      bsw_net_num_slices_must_be_1_2_4_or_8 u_illegal ();
    end
    if ((NUM_L1 < 1) || (NUM_L1 > (1 << BSW_L1_IDX_W))) begin : g_l1_illegal
      bsw_net_num_l1_must_be_1_to_16 u_illegal ();
    end
  endgenerate

  // Route by the home slice that each L1 carries with its miss
  // The L1 folds it from the VA at acceptance, so no fold sits between l1_miss_msg and the
  // slice buffers.
  wire [NUM_L1*SLICE_W-1:0] net_home_s0;

  generate
    for (g = 0; g < NUM_L1; g = g + 1) begin : g_home
      if (NUM_SLICES > 1) begin : g_carried
        assign net_home_s0[g*SLICE_W+:SLICE_W] =
            l1_miss_msg[g*BSW_MISS_W+BSW_MISS_HOME_LSB+:SLICE_W];
      end else begin : g_single
        assign net_home_s0[g*SLICE_W+:SLICE_W] = {SLICE_W{1'b0}};
      end
    end
  endgenerate

  // Park a miss that loses arbitration in a skid register, so each L1's ready comes
  // straight from a flop and no path runs from the miss input to the miss ready
  reg [NUM_L1-1:0] net_miss_ready_q;
  reg [NUM_L1-1:0] net_skid_valid_q;
  reg [NUM_L1*BSW_MISS_W-1:0] net_skid_msg_q;
  reg [NUM_L1-1:0] net_cand_valid_s0;
  reg [NUM_L1*BSW_MISS_W-1:0] net_cand_msg_s0;
  reg [NUM_L1*SLICE_W-1:0] net_cand_home_s0;
  reg [NUM_L1-1:0] net_miss_taken_s0;

  assign l1_miss_ready = net_miss_ready_q;

  // Offer the parked miss, or else the one presented now
  always @* begin : p_cand
    integer i;
    for (i = 0; i < NUM_L1; i = i + 1) begin
      if (net_skid_valid_q[i]) begin
        net_cand_valid_s0[i] = 1'b1;
        net_cand_msg_s0[i*BSW_MISS_W+:BSW_MISS_W] = net_skid_msg_q[i*BSW_MISS_W+:BSW_MISS_W];
        net_cand_home_s0[i*SLICE_W+:SLICE_W] = (NUM_SLICES > 1) ?
            net_skid_msg_q[i*BSW_MISS_W+BSW_MISS_HOME_LSB+:SLICE_W] : {SLICE_W{1'b0}};
      end else begin
        net_cand_valid_s0[i] = l1_miss_valid[i] && net_miss_ready_q[i];
        net_cand_msg_s0[i*BSW_MISS_W+:BSW_MISS_W] = l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W];
        net_cand_home_s0[i*SLICE_W+:SLICE_W] = net_home_s0[i*SLICE_W+:SLICE_W];
      end
    end
  end

  // Park a presented miss that did not move this cycle
  always @(posedge clk or negedge rst_n) begin : p_skid
    integer i;
    if (!rst_n) begin
      net_skid_valid_q <= {NUM_L1{1'b0}};
      net_miss_ready_q <= {NUM_L1{1'b0}};
    end else begin
      for (i = 0; i < NUM_L1; i = i + 1) begin
        net_skid_valid_q[i] <= net_cand_valid_s0[i] && !net_miss_taken_s0[i];
        net_miss_ready_q[i] <= !(net_cand_valid_s0[i] && !net_miss_taken_s0[i]);
      end
    end
  end

  always @(posedge clk) begin : p_skid_data
    integer i;
    for (i = 0; i < NUM_L1; i = i + 1) begin
      if (!net_skid_valid_q[i] && net_cand_valid_s0[i] && !net_miss_taken_s0[i]) begin
        net_skid_msg_q[i*BSW_MISS_W+:BSW_MISS_W] <= l1_miss_msg[i*BSW_MISS_W+:BSW_MISS_W];
      end
    end
  end

  // Request path: per-slice round robin into a two-entry buffer
  wire [NUM_L1*NUM_SLICES-1:0] net_miss_grant_s0;
  wire [       NUM_SLICES-1:0] net_buf_push;
  wire [       NUM_SLICES-1:0] net_buf_aged;

  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_req
      reg  [    NUM_L1-1:0] net_req_s0;
      reg  [BSW_MISS_W-1:0] net_msg_s0;
      wire [    NUM_L1-1:0] net_grant_s0;
      reg  [           1:0] net_buf_valid_q;
      reg  [BSW_MISS_W-1:0] net_buf_head_q;
      reg  [BSW_MISS_W-1:0] net_buf_tail_q;
      wire                  net_buf_pop = net_buf_valid_q[0] && sl_miss_ready[g];

      // Collect the misses homed here
      always @* begin : p_req
        integer i;
        for (i = 0; i < NUM_L1; i = i + 1) begin
          net_req_s0[i] = net_cand_valid_s0[i] &&
              (net_cand_home_s0[i*SLICE_W+:SLICE_W] == g[SLICE_W-1:0]);
        end
      end

      bsw_rr_arb #(
          .N(NUM_L1)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (net_req_s0),
          .grant  (net_grant_s0),
          .advance(!net_buf_valid_q[1])
      );

      // Select the granted miss
      always @* begin : p_msg
        integer i;
        net_msg_s0 = {BSW_MISS_W{1'b0}};
        for (i = 0; i < NUM_L1; i = i + 1) begin
          net_msg_s0 = net_msg_s0 |
              ({BSW_MISS_W{net_grant_s0[i]}} & net_cand_msg_s0[i*BSW_MISS_W+:BSW_MISS_W]);
        end
      end

      assign net_miss_grant_s0[g*NUM_L1+:NUM_L1] = net_grant_s0;
      assign net_buf_push[g] = !net_buf_valid_q[1] && |net_req_s0;

      // Keep both buffer entries in flops of their own, because the age check reads the
      // stamp of each, and the slice's ready stays out of the L1's ready path
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          net_buf_valid_q <= 2'b00;
        end else begin
          case ({
            net_buf_push[g], net_buf_pop
          })
            2'b10:   net_buf_valid_q <= {net_buf_valid_q[0], 1'b1};
            2'b01:   net_buf_valid_q <= {1'b0, net_buf_valid_q[1]};
            default: net_buf_valid_q <= net_buf_valid_q;
          endcase
        end
      end

      always @(posedge clk) begin
        if (net_buf_pop) begin
          net_buf_head_q <= net_buf_valid_q[1] ? net_buf_tail_q : net_msg_s0;
        end else if (net_buf_push[g] && !net_buf_valid_q[0]) begin
          net_buf_head_q <= net_msg_s0;
        end
        if (net_buf_push[g] && !net_buf_pop && net_buf_valid_q[0]) begin
          net_buf_tail_q <= net_msg_s0;
        end
      end

      assign sl_miss_valid[g] = net_buf_valid_q[0];
      assign sl_miss_msg[g*BSW_MISS_W+:BSW_MISS_W] = net_buf_head_q;

      // Flag an aged miss in either entry
      wire [BSW_SEQ_W-1:0] head_age = net_fence_seq_q - net_buf_head_q[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
      wire [BSW_SEQ_W-1:0] tail_age = net_fence_seq_q - net_buf_tail_q[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];

      assign net_buf_aged[g] = (net_buf_valid_q[0] && (head_age > AGE_LIMIT)) ||
          (net_buf_valid_q[1] && (tail_age > AGE_LIMIT));
    end
  endgenerate

  // Find the misses that moved into a slice buffer
  always @* begin : p_miss_taken
    integer i;
    integer s;
    for (i = 0; i < NUM_L1; i = i + 1) begin
      net_miss_taken_s0[i] = 1'b0;
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        net_miss_taken_s0[i] = net_miss_taken_s0[i] ||
            (net_miss_grant_s0[s*NUM_L1+i] && net_buf_push[s]);
      end
    end
  end

  // Flag an aged miss presented by an L1 or parked in its skid register
  reg [NUM_L1-1:0] net_l1_aged_s0;

  always @* begin : p_l1_aged
    integer i;
    reg [BSW_SEQ_W-1:0] wait_age;
    reg [BSW_SEQ_W-1:0] skid_age;
    for (i = 0; i < NUM_L1; i = i + 1) begin
      wait_age = net_fence_seq_q - l1_miss_msg[i*BSW_MISS_W+BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
      skid_age = net_fence_seq_q - net_skid_msg_q[i*BSW_MISS_W+BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
      net_l1_aged_s0[i] = (l1_miss_valid[i] && (wait_age > AGE_LIMIT)) ||
          (net_skid_valid_q[i] && (skid_age > AGE_LIMIT));
    end
  end

  // Take every fill into a two-entry buffer per slice. The fill inputs reach flops only, so
  // the hold padding that the port needs stays off the destination compare and the arbiters.
  wire [           NUM_SLICES-1:0] net_fill_ready;
  wire [           NUM_SLICES-1:0] net_fill_buf_aged;
  wire [           NUM_SLICES-1:0] net_fill_head_valid_s0;
  wire [NUM_SLICES*BSW_FILL_W-1:0] net_fill_head_msg_s0;
  wire [    NUM_SLICES*NUM_L1-1:0] net_fill_grant_s0;
  reg  [           NUM_SLICES-1:0] net_fill_taken_s0;

  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_fill_buf
      reg [1:0] net_fill_buf_valid_q;
      reg net_fill_buf_ready_q;
      reg net_fill_buf_wr_q;
      reg net_fill_buf_rd_q;
      reg [BSW_FILL_W-1:0] net_fill_buf_msg0_q;
      reg [BSW_FILL_W-1:0] net_fill_buf_msg1_q;
      wire net_fill_buf_push = sl_fill_valid[g] && net_fill_buf_ready_q;
      wire net_fill_buf_pop = net_fill_taken_s0[g];
      wire net_fill_buf_one = net_fill_buf_valid_q[0] ^ net_fill_buf_valid_q[1];
      wire net_fill_buf_full = &net_fill_buf_valid_q;
      wire [1:0] net_fill_buf_write = {
        net_fill_buf_push && net_fill_buf_wr_q, net_fill_buf_push && !net_fill_buf_wr_q
      };
      wire [1:0] net_fill_buf_read = {
        net_fill_buf_pop && net_fill_buf_rd_q, net_fill_buf_pop && !net_fill_buf_rd_q
      };

      // Raise the ready after reset or a pop from full, and drop it when the second entry fills
      wire net_fill_buf_ready_flip =
          (!net_fill_buf_ready_q && (net_fill_buf_pop || !net_fill_buf_full)) ||
          (net_fill_buf_push && net_fill_buf_one && !net_fill_buf_pop);

      // Toggle the state flops under an enable, so the fill valid reaches them only as an
      // enable. A push and a pop never meet on one entry, because a push writes an empty entry
      // and a pop reads a full one.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          net_fill_buf_valid_q <= 2'b00;
          net_fill_buf_wr_q    <= 1'b0;
          net_fill_buf_rd_q    <= 1'b0;
          net_fill_buf_ready_q <= 1'b0;
        end else begin
          if (net_fill_buf_write[0] || net_fill_buf_read[0]) begin
            net_fill_buf_valid_q[0] <= !net_fill_buf_valid_q[0];
          end
          if (net_fill_buf_write[1] || net_fill_buf_read[1]) begin
            net_fill_buf_valid_q[1] <= !net_fill_buf_valid_q[1];
          end
          if (net_fill_buf_push) net_fill_buf_wr_q <= !net_fill_buf_wr_q;
          if (net_fill_buf_pop) net_fill_buf_rd_q <= !net_fill_buf_rd_q;
          if (net_fill_buf_ready_flip) net_fill_buf_ready_q <= !net_fill_buf_ready_q;
        end
      end

      always @(posedge clk) begin
        if (net_fill_buf_write[0]) net_fill_buf_msg0_q <= sl_fill_msg[g*BSW_FILL_W+:BSW_FILL_W];
        if (net_fill_buf_write[1]) net_fill_buf_msg1_q <= sl_fill_msg[g*BSW_FILL_W+:BSW_FILL_W];
      end

      // Offer the older entry
      assign net_fill_head_valid_s0[g] = |net_fill_buf_valid_q;
      assign net_fill_head_msg_s0[g*BSW_FILL_W+:BSW_FILL_W] =
          net_fill_buf_rd_q ? net_fill_buf_msg1_q : net_fill_buf_msg0_q;
      assign net_fill_ready[g] = net_fill_buf_ready_q;

      // Flag an aged fill in either entry. A fill can lead the last number broadcast by a few
      // fences, so only BSW_AGE_LIMIT up to half the sequence space behind counts as aged.
      wire [BSW_SEQ_W-1:0] msg0_behind =
          net_fence_seq_q - 1'b1 - net_fill_buf_msg0_q[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
      wire [BSW_SEQ_W-1:0] msg1_behind =
          net_fence_seq_q - 1'b1 - net_fill_buf_msg1_q[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];

      assign net_fill_buf_aged[g] = (net_fill_buf_valid_q[0] && !msg0_behind[BSW_SEQ_W-1] &&
          (msg0_behind >= BSW_AGE_LIMIT)) || (net_fill_buf_valid_q[1] &&
          !msg1_behind[BSW_SEQ_W-1] && (msg1_behind >= BSW_AGE_LIMIT));
    end
  endgenerate

  assign sl_fill_ready = net_fill_ready;

  // Find the L1 named by each buffer head
  wire [NUM_SLICES*BSW_L1_IDX_W-1:0] net_dest_s0;

  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_dest
      assign net_dest_s0[g*BSW_L1_IDX_W+:BSW_L1_IDX_W] =
          net_fill_head_msg_s0[g*BSW_FILL_W+BSW_FILL_ID_LSB+BSW_SLOT_W+:BSW_L1_IDX_W];
    end
  endgenerate

  // Response path: per-L1 round robin among buffer heads into the fill register
  generate
    for (g = 0; g < NUM_L1; g = g + 1) begin : g_fill
      reg  [NUM_SLICES-1:0] net_req_s0;
      reg  [BSW_FILL_W-1:0] net_msg_s0;
      wire [NUM_SLICES-1:0] net_grant_s0;
      reg                   net_fill_valid_q;
      reg  [BSW_FILL_W-1:0] net_fill_msg_q;

      // Collect the fills addressed here
      always @* begin : p_req
        integer s;
        for (s = 0; s < NUM_SLICES; s = s + 1) begin
          net_req_s0[s] = net_fill_head_valid_s0[s] &&
              (net_dest_s0[s*BSW_L1_IDX_W+:BSW_L1_IDX_W] == g[BSW_L1_IDX_W-1:0]);
        end
      end

      bsw_rr_arb #(
          .N(NUM_SLICES)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (net_req_s0),
          .grant  (net_grant_s0),
          .advance(1'b1)
      );

      // Select the granted fill
      always @* begin : p_msg
        integer s;
        net_msg_s0 = {BSW_FILL_W{1'b0}};
        for (s = 0; s < NUM_SLICES; s = s + 1) begin
          net_msg_s0 = net_msg_s0 |
              ({BSW_FILL_W{net_grant_s0[s]}} & net_fill_head_msg_s0[s*BSW_FILL_W+:BSW_FILL_W]);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          net_fill_valid_q <= 1'b0;
        end else begin
          net_fill_valid_q <= |net_req_s0;
        end
      end

      always @(posedge clk) begin
        if (|net_req_s0) begin
          net_fill_msg_q <= net_msg_s0;
        end
      end

      assign net_fill_grant_s0[g*NUM_SLICES+:NUM_SLICES] = net_grant_s0;
      assign l1_fill_valid[g] = net_fill_valid_q;
      assign l1_fill_msg[g*BSW_FILL_W+:BSW_FILL_W] = net_fill_msg_q;
    end
  endgenerate

  // Find the heads that moved into an L1's fill register
  always @* begin : p_fill_taken
    integer i;
    integer s;
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      net_fill_taken_s0[s] = 1'b0;
      for (i = 0; i < NUM_L1; i = i + 1) begin
        net_fill_taken_s0[s] = net_fill_taken_s0[s] || net_fill_grant_s0[i*NUM_SLICES+s];
      end
    end
  end

  // Register the aged flags of each L1 port and buffer, then raise the age flag for any of them
  // The compares of presented misses start at the l1_miss_msg input, so the OR over every place
  // is left to the next cycle. miss_aged therefore reports the entries of two cycles before,
  // judged by the number of three cycles before.
  reg [    NUM_L1-1:0] net_l1_aged_q;
  reg [NUM_SLICES-1:0] net_buf_aged_q;
  reg [NUM_SLICES-1:0] net_fill_buf_aged_q;
  reg                  net_aged_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_l1_aged_q       <= {NUM_L1{1'b0}};
      net_buf_aged_q      <= {NUM_SLICES{1'b0}};
      net_fill_buf_aged_q <= {NUM_SLICES{1'b0}};
      net_aged_q          <= 1'b0;
    end else begin
      net_l1_aged_q       <= net_l1_aged_s0;
      net_buf_aged_q      <= net_buf_aged;
      net_fill_buf_aged_q <= net_fill_buf_aged;
      net_aged_q          <= |net_l1_aged_q || |net_buf_aged_q || |net_fill_buf_aged_q;
    end
  end

  assign miss_aged = net_aged_q;

endmodule

`default_nettype wire
