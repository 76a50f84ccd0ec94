// Slice fence formal checks
`default_nettype none

module bsw_formal_slice_fence (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  miss_valid,
    input wire                  miss_ready,
    input wire [BSW_MISS_W-1:0] miss_msg,
    input wire                  fill_valid,
    input wire                  fill_ready,
    input wire [BSW_FILL_W-1:0] fill_msg,
    input wire                  fence_valid,
    input wire [BSW_FMSG_W-1:0] fence_msg,
    input wire                  fence_ack,
    input wire                  aged,
    input wire [ BSW_SEQ_W-1:0] fence_started
);

  `include "bsw_defs.vh"

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Follow the broadcast
  reg  [BSW_SEQ_W-1:0] sent_seq_q;
  reg                  aged_q;

  wire [BSW_SEQ_W-1:0] fence_seq = fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] miss_seq = miss_msg[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] fill_seq = fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] miss_lag = sent_seq_q - miss_seq;
  wire [BSW_SEQ_W-1:0] fill_lag = fence_started - fill_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_seq_q <= {BSW_SEQ_W{1'b0}};
      aged_q     <= 1'b0;
    end else begin
      if (fence_valid) sent_seq_q <= fence_seq;
      aged_q <= aged;
    end
  end

  // Track the open miss IDs
  localparam IDS = 1 << BSW_MISS_ID_W;

  reg  [          IDS-1:0] id_open_q;
  wire [BSW_MISS_ID_W-1:0] miss_id = miss_msg[BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
  wire [BSW_MISS_ID_W-1:0] fill_id = fill_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_open_q <= {IDS{1'b0}};
    end else begin
      if (fill_valid && fill_ready) id_open_q[fill_id] <= 1'b0;
      if (miss_valid && miss_ready) id_open_q[miss_id] <= 1'b1;
    end
  end

  // Constrain the shootdown unit and the network
  // The sequencer checker, bound in the same task, adds the order of the fences and the limit of
  // four unacknowledged ones. The aged hold stops the broadcast from the cycle after the slice
  // reports. A miss carries an applied count no newer than the broadcast and at most 70 older, and
  // its ID has no other miss open at this slice.
  always @(*) begin
    if (rst_n) begin
      if (aged_q) assume (!fence_valid);
      if (miss_valid) begin
        assume (miss_lag <= 8'd70);
        assume (!id_open_q[miss_id]);
      end
    end
  end

  // Check the window of every fill
  // A fill is never ahead of the started count and is less than 96 fences behind it.
  always @(*) begin
    if (rst_n && fill_valid) begin
      p_fill_window : assert (fill_lag < 8'd96);
    end
  end

  // Show a fill older than its own miss, as a joined miss gets from a held walk result
  wire [31:0] watch_value;
  bsw_formal_anyconst u_watch (.value(watch_value));
  wire [BSW_MISS_ID_W-1:0] watch_id = watch_value[BSW_MISS_ID_W-1:0];
  reg [BSW_SEQ_W-1:0] watch_miss_seq_q;
  reg watch_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_miss_seq_q <= {BSW_SEQ_W{1'b0}};
      watch_open_q <= 1'b0;
    end else if (miss_valid && miss_ready && (miss_id == watch_id)) begin
      watch_miss_seq_q <= miss_seq;
      watch_open_q <= 1'b1;
    end else if (fill_valid && fill_ready && (fill_id == watch_id)) begin
      watch_open_q <= 1'b0;
    end
  end

  wire [BSW_SEQ_W-1:0] watch_behind = watch_miss_seq_q - fill_seq;

  always @(*) begin
    if (rst_n) begin
      c_fill_older_than_miss :
      cover (watch_open_q && fill_valid && (fill_id == watch_id) &&
             (fill_msg[BSW_FILL_KIND_LSB+:2] != BSW_FILL_RETRY) && (watch_behind != 8'd0) &&
             !watch_behind[BSW_SEQ_W-1]);
    end
  end

endmodule

`default_nettype wire
