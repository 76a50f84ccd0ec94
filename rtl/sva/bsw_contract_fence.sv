// Fence target contract
`default_nettype none

module bsw_contract_fence #(
    parameter SHOOT_ASSERT  = 1,
    parameter TARGET_ASSERT = 1,
    parameter SLICE         = 0
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  fence_valid,
    input  wire [BSW_FMSG_W-1:0] fence_msg,
    input  wire                  fence_ack,
    input  wire                  aged,
    input  wire                  ac_hold,
    input  wire                  ac_issued,
    input  wire                  ac_waiting,
    output wire [ BSW_SEQ_W-1:0] last_seq,
    output wire [           2:0] open_count,
    output wire [ BSW_SEQ_W-1:0] acked_seq
);

  `include "bsw_defs.vh"

  // Track broadcasts and acknowledgments
  reg  [BSW_SEQ_W-1:0] cf_seq_q;
  reg  [          2:0] cf_open_q;
  reg                  cf_aged_q;
  reg                  cf_aged_qq;
  reg                  cf_hold_q;
  reg                  cf_hold_qq;
  reg                  cf_issued_q;
  reg                  cf_issued_qq;
  reg                  cf_waiting_q;

  wire [BSW_SEQ_W-1:0] cf_seq = fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_seq_q     <= {BSW_SEQ_W{1'b0}};
      cf_open_q    <= 3'd0;
      cf_aged_q    <= 1'b0;
      cf_aged_qq   <= 1'b0;
      cf_hold_q    <= 1'b1;
      cf_hold_qq   <= 1'b1;
      cf_issued_q  <= 1'b0;
      cf_issued_qq <= 1'b0;
      cf_waiting_q <= 1'b0;
    end else begin
      if (fence_valid) cf_seq_q <= cf_seq;
      cf_open_q    <= cf_open_q + {2'd0, fence_valid} - {2'd0, fence_ack};
      cf_aged_q    <= aged;
      cf_aged_qq   <= cf_aged_q;
      cf_hold_q    <= ac_hold;
      cf_hold_qq   <= cf_hold_q;
      cf_issued_q  <= ac_issued;
      cf_issued_qq <= cf_issued_q;
      cf_waiting_q <= ac_waiting;
    end
  end

  assign last_seq   = cf_seq_q;
  assign open_count = cf_open_q;
  assign acked_seq  = cf_seq_q - {{BSW_SEQ_W - 3{1'b0}}, cf_open_q};

  // Broadcast rules of the shootdown unit
  generate
    if (SHOOT_ASSERT) begin : g_shoot_assert
      p_seq_next :
      assert property (@(posedge clk) !rst_n || !fence_valid || (cf_seq == cf_seq_q + 1'b1));
      p_open_limit :
      assert property (@(posedge clk) !rst_n || !fence_valid || (cf_open_q < 3'd4));
      p_aged_stop :
      assert property (@(posedge clk) !rst_n || !fence_valid || !cf_aged_qq);
    end else begin : g_shoot_assume
      p_seq_next :
      assume property (@(posedge clk) !rst_n || !fence_valid || (cf_seq == cf_seq_q + 1'b1));
      p_open_limit :
      assume property (@(posedge clk) !rst_n || !fence_valid || (cf_open_q < 3'd4));
      p_aged_stop :
      assume property (@(posedge clk) !rst_n || !fence_valid || !cf_aged_qq);
    end
  endgenerate

  // Acknowledgment rules of every target
  generate
    if (TARGET_ASSERT) begin : g_target_assert
      p_ack_open :
      assert property (@(posedge clk) !rst_n || !fence_ack || (cf_open_q != 3'd0));
    end else begin : g_target_assume
      p_ack_open :
      assume property (@(posedge clk) !rst_n || !fence_ack || (cf_open_q != 3'd0));
    end
  endgenerate

  // Hold of AtomicCompares against fences
  generate
    if (SLICE && SHOOT_ASSERT) begin : g_hold_assert
      p_hold_bcast :
      assert property (@(posedge clk) !rst_n || !fence_valid ||
          (cf_hold_q && cf_hold_qq && !cf_issued_qq));
      p_hold_idle :
      assert property (@(posedge clk) !rst_n || ac_hold || (!fence_valid && (cf_open_q == 3'd0)));
    end else if (SLICE) begin : g_hold_assume
      p_hold_bcast :
      assume property (@(posedge clk) !rst_n || !fence_valid ||
          (cf_hold_q && cf_hold_qq && !cf_issued_qq));
      p_hold_idle :
      assume property (@(posedge clk) !rst_n || ac_hold || (!fence_valid && (cf_open_q == 3'd0)));
    end
  endgenerate

  // Launch rules of a slice
  generate
    if (SLICE && TARGET_ASSERT) begin : g_launch_assert
      p_issue_hold :
      assert property (@(posedge clk) !rst_n || !ac_issued || cf_issued_q || !cf_hold_q);
      p_issue_wait :
      assert property (@(posedge clk) !rst_n || !ac_issued || cf_issued_q || cf_waiting_q);
    end else if (SLICE) begin : g_launch_assume
      p_issue_hold :
      assume property (@(posedge clk) !rst_n || !ac_issued || cf_issued_q || !cf_hold_q);
      p_issue_wait :
      assume property (@(posedge clk) !rst_n || !ac_issued || cf_issued_q || cf_waiting_q);
    end
  endgenerate

endmodule

`default_nettype wire
