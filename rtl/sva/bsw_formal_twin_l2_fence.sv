// Slice fence sequencer twin checks
`default_nettype none

module bsw_formal_twin_l2_fence (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fence_valid,
    input logic                  fence_ack,
    input logic                  sf_start_valid,
    input logic                  sf_finish_valid,
    input logic [BSW_FMSG_W-1:0] sf_msg,
    input logic [ BSW_SEQ_W-1:0] sf_seq,
    input logic                  fence_busy,
    input logic [ BSW_SEQ_W-1:0] fence_started,
    input logic                        queue_full,
    input logic                        look_virt_p1,
    input logic [      BSW_VMID_W-1:0] look_vmid_p1,
    input logic [      BSW_ASID_W-1:0] look_asid_p1,
    input logic [       BSW_SEQ_W-1:0] look_seq_p2,
    input logic                        look_retry_p2,
    input logic [       BSW_SEQ_W-1:0] far_seq      [BSW_L2_FAR],
    input logic [BSW_L2_FAR_LAP_W-1:0] far_lap      [BSW_L2_FAR]
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  // Count the acknowledgments and keep the message of the fence in progress
  logic [ BSW_SEQ_W-1:0] acked_q;
  logic                  start_q;
  logic [BSW_FMSG_W-1:0] start_msg_q;

  wire  [ BSW_SEQ_W-1:0] sf_msg_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q     <= '0;
      start_q     <= 1'b0;
      start_msg_q <= '0;
    end else begin
      acked_q <= acked_q + BSW_SEQ_W'(fence_ack);
      start_q <= sf_start_valid;
      if (sf_start_valid) start_msg_q <= sf_msg;
    end
  end

  a_twin_seq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_valid || !queue_full)
  else $error("bsw_l2_fence: fence broadcast into a full queue");

  a_twin_seq_finished_count :
  assert property (@(posedge clk) disable iff (!rst_n) sf_seq == acked_q + BSW_SEQ_W'(fence_ack))
  else $error("bsw_l2_fence: finished count %0d after %0d acknowledgments", sf_seq, acked_q);

  a_twin_seq_started_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_started == sf_seq + BSW_SEQ_W'(fence_busy))
  else $error("bsw_l2_fence: started count %0d, finished count %0d", fence_started, sf_seq);

  a_twin_seq_start_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sf_start_valid || (sf_msg_seq == sf_seq + 1'b1))
  else $error("bsw_l2_fence: fence %0d started after finished count %0d", sf_msg_seq, sf_seq);

  a_twin_seq_start_finish_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(sf_start_valid && sf_finish_valid))
  else $error("bsw_l2_fence: fence start and finish in one cycle");

  a_twin_seq_finish_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !sf_finish_valid || (fence_busy && !start_q))
  else $error("bsw_l2_fence: finish without a fence started two cycles or more before");

  a_twin_seq_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_busy || (sf_msg == start_msg_q))
  else $error("bsw_l2_fence: fence message changed before its finish");

  a_twin_seq_msg_started :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_busy || (sf_msg_seq == fence_started))
  else $error("bsw_l2_fence: fence %0d in progress, started count %0d", sf_msg_seq, fence_started);

  // Check the lap count of every bucket
  localparam TICK_W = BSW_L2_FAR_TICK_W;
  localparam LAP_HIGH_W = BSW_SEQ_W - TICK_W;

  genvar b;
  generate
    for (b = 0; b < BSW_L2_FAR; b = b + 1) begin : g_far
      a_twin_far_lap :
      assert property (@(posedge clk) disable iff (!rst_n)
          far_seq[b][BSW_SEQ_W-1:TICK_W] + LAP_HIGH_W'(far_lap[b]) ==
          fence_started[BSW_SEQ_W-1:TICK_W])
      else $error("bsw_l2_fence: bucket %0d holds %0d after %0d laps, started count %0d", b,
                  far_seq[b], far_lap[b], fence_started);
    end
  endgenerate

  // Keep the start count of the last rs1=x0 fence of every exact context
  typedef logic [63:0] count_t;

  count_t starts_q;
  count_t last_start[count_t];
  count_t cover_p2;

  function automatic count_t context_key(input logic virt, input logic any_vmid,
                                         input logic [BSW_VMID_W-1:0] vmid, input logic any_asid,
                                         input logic [BSW_ASID_W-1:0] asid);
    return {31'd0, virt, any_vmid, any_asid, any_vmid ? BSW_VMID_W'(0) : vmid,
            any_asid ? BSW_ASID_W'(0) : asid};
  endfunction

  function automatic count_t last_of(input count_t key);
    return last_start.exists(key) ? last_start[key] : '0;
  endfunction

  function automatic count_t later(input count_t first, input count_t second);
    return (first > second) ? first : second;
  endfunction

  wire                  start_virt = sf_msg[BSW_FMSG_VIRT_BIT];
  wire                  start_whole = !sf_msg[BSW_FMSG_NOP_BIT] && !sf_msg[BSW_FMSG_USE_ADDR_BIT];
  wire                  start_by_asid = sf_msg[BSW_FMSG_USE_ASID_BIT] && !sf_msg[BSW_FMSG_GSTAGE_BIT];
  wire [BSW_VMID_W-1:0] start_vmid = sf_msg[BSW_FMSG_VMID_LSB+:BSW_VMID_W];
  wire [BSW_ASID_W-1:0] start_asid = sf_msg[BSW_FMSG_ASID_LSB+:BSW_ASID_W];

  // Find the last exact covering fence of the lookup in P1, where the buckets are read
  // The map is written after it is read and with blocking assignments, because an associative array
  // takes no nonblocking assignment.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_q <= '0;
      cover_p2 <= '0;
      last_start.delete();
    end else begin
      if (look_virt_p1) begin
        cover_p2 <= later(later(last_of(context_key(1'b1, 1'b0, look_vmid_p1, 1'b0, look_asid_p1)),
                                last_of(context_key(1'b1, 1'b0, look_vmid_p1, 1'b1, '0))),
                          later(last_of(context_key(1'b1, 1'b1, '0, 1'b0, look_asid_p1)),
                                last_of(context_key(1'b1, 1'b1, '0, 1'b1, '0))));
      end else begin
        cover_p2 <= later(last_of(context_key(1'b0, 1'b1, '0, 1'b0, look_asid_p1)),
                          last_of(context_key(1'b0, 1'b1, '0, 1'b1, '0)));
      end
      if (sf_start_valid) begin
        starts_q <= starts_q + 1'b1;
        if (start_whole) begin
          last_start[context_key(
              start_virt,
              !start_virt || sf_msg[BSW_FMSG_ALL_VMID_BIT],
              start_vmid,
              !start_by_asid,
              start_asid
          )] = starts_q + 1'b1;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Retry every lookup older than the short forms that a covering fence started after
  wire    [BSW_SEQ_W-1:0] look_gap = fence_started - look_seq_p2;
  wire                    look_old = !look_gap[BSW_SEQ_W-1] && (look_gap > BSW_SEQ_W'(BSW_L2_OLD));
  count_t                 look_start;
  assign look_start = starts_q - count_t'(look_gap);

  a_twin_far_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(look_old && (starts_q >= count_t'(look_gap)) && (cover_p2 > look_start)) || look_retry_p2)
  else $error("bsw_l2_fence: lookup stamped %0d, %0d behind, not retried for the fence started %0d",
              look_seq_p2, look_gap, cover_p2);

endmodule

`default_nettype wire
