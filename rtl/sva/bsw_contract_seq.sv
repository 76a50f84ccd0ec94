// Slice fence sequencer contract
`default_nettype none

module bsw_contract_seq #(
    parameter SEQ_ASSERT = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  sf_start_valid,
    input  wire                  sf_finish_valid,
    input  wire [BSW_FMSG_W-1:0] sf_msg,
    input  wire [ BSW_SEQ_W-1:0] sf_seq,
    output wire                  seq_busy,
    output wire                  seq_start,
    output wire                  seq_finish,
    output wire [BSW_FMSG_W-1:0] seq_msg,
    output wire [ BSW_SEQ_W-1:0] seq_finished
);

  `include "bsw_defs.vh"

  // Follow the fence events
  reg                  cs_busy_q;
  reg                  cs_start_q;
  reg                  cs_finish_q;
  reg [BSW_FMSG_W-1:0] cs_msg_q;
  reg [ BSW_SEQ_W-1:0] cs_finished_q;

  wire [BSW_SEQ_W-1:0] cs_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_busy_q     <= 1'b0;
      cs_start_q    <= 1'b0;
      cs_finish_q   <= 1'b0;
      cs_msg_q      <= {BSW_FMSG_W{1'b0}};
      cs_finished_q <= {BSW_SEQ_W{1'b0}};
    end else begin
      cs_start_q  <= sf_start_valid;
      cs_finish_q <= sf_finish_valid;
      if (sf_start_valid) begin
        cs_busy_q <= 1'b1;
        cs_msg_q  <= sf_msg;
      end else if (sf_finish_valid) begin
        cs_busy_q     <= 1'b0;
        cs_finished_q <= cs_seq;
      end
    end
  end

  assign seq_busy     = cs_busy_q;
  assign seq_start    = cs_start_q;
  assign seq_finish   = cs_finish_q;
  assign seq_msg      = cs_msg_q;
  assign seq_finished = cs_finished_q;

  // Name the rules
  wire count_kept = (sf_seq == cs_finished_q);
  wire apart = !(sf_start_valid && sf_finish_valid);
  wire start_ok = !sf_start_valid || (!cs_busy_q && (cs_seq == sf_seq + 1'b1));
  wire finish_ok = !sf_finish_valid || (cs_busy_q && !cs_start_q);
  wire msg_kept = !cs_busy_q || (sf_msg == cs_msg_q);

  generate
    if (SEQ_ASSERT) begin : g_seq_assert
      p_seq_count :
      assert property (@(posedge clk) !rst_n || count_kept);
      p_seq_apart :
      assert property (@(posedge clk) !rst_n || apart);
      p_seq_start :
      assert property (@(posedge clk) !rst_n || start_ok);
      p_seq_finish :
      assert property (@(posedge clk) !rst_n || finish_ok);
      p_seq_msg :
      assert property (@(posedge clk) !rst_n || msg_kept);
    end else begin : g_seq_assume
      p_seq_count :
      assume property (@(posedge clk) !rst_n || count_kept);
      p_seq_apart :
      assume property (@(posedge clk) !rst_n || apart);
      p_seq_start :
      assume property (@(posedge clk) !rst_n || start_ok);
      p_seq_finish :
      assume property (@(posedge clk) !rst_n || finish_ok);
      p_seq_msg :
      assume property (@(posedge clk) !rst_n || msg_kept);
    end
  endgenerate

endmodule

`default_nettype wire
