// Shootdown checker
module bsw_shoot_sva #(
    parameter NUM_HARTS = 8,
    parameter NUM_SLICES = 4,
    // Least figure of the fence latency. The checker raises it to the longest it sees in the
    // run.
    parameter FENCE_LATENCY = 128
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                 NUM_HARTS-1:0] fence_valid,
    input logic [                 NUM_HARTS-1:0] fence_ready,
    input logic [NUM_HARTS*BSW_FENCE_TYPE_W-1:0] fence_type,
    input logic [        NUM_HARTS*BSW_XLEN-1:0] fence_rs1,
    input logic [        NUM_HARTS*BSW_XLEN-1:0] fence_rs2,
    input logic [                 NUM_HARTS-1:0] fence_rs1_x0,
    input logic [                 NUM_HARTS-1:0] fence_rs2_x0,
    input logic [                 NUM_HARTS-1:0] fence_virt,
    input logic [      NUM_HARTS*BSW_VMID_W-1:0] fence_vmid,
    input logic [                 NUM_HARTS-1:0] fence_done,
    input logic [                 NUM_HARTS-1:0] bcast_en,
    input logic [               2*NUM_HARTS-1:0] starve,
    input logic                                  fb_valid,
    input logic [                BSW_FMSG_W-1:0] fb_msg,
    input logic [               2*NUM_HARTS-1:0] l1_ack,
    input logic [                NUM_SLICES-1:0] slice_ack,
    input logic [                NUM_SLICES-1:0] lat_valid,
    input logic [             NUM_SLICES*16-1:0] lat_cycles,
    input logic                                  ac_hold,
    input logic [                NUM_SLICES-1:0] ac_issued,
    input logic [                NUM_SLICES-1:0] ac_waiting,
    input logic                                  miss_aged,
    input logic [               2*NUM_HARTS-1:0] l1_aged,
    input logic [                NUM_SLICES-1:0] slice_aged,
    input logic                                  aged_hold
);

  `include "bsw_defs.vh"

  localparam NUM_L1 = 2 * NUM_HARTS;
  localparam NUM_TARGETS = NUM_L1 + NUM_SLICES;
  localparam MAX_FLIGHT = 4;
  localparam MAX_QUEUE = 4;

  // Reference decode of one fence command into the broadcast fields above HART
  function automatic [BSW_FMSG_W-1:0] decode(input [2:0] kind, input [63:0] rs1, input [63:0] rs2,
                                             input rs1_x0, input rs2_x0, input virt,
                                             input [BSW_VMID_W-1:0] vmid, input bcast);
    logic sfence;
    logic vvma;
    logic gvma;
    decode = '0;
    sfence = kind == BSW_FENCE_SFENCE_VMA || kind == BSW_FENCE_SINVAL_VMA;
    vvma = kind == BSW_FENCE_HFENCE_VVMA || kind == BSW_FENCE_HINVAL_VVMA;
    gvma = kind == BSW_FENCE_HFENCE_GVMA || kind == BSW_FENCE_HINVAL_GVMA;
    decode[BSW_FMSG_TYPE_LSB+:BSW_FENCE_TYPE_W] = kind;
    decode[BSW_FMSG_BCAST_BIT] = bcast;
    decode[BSW_FMSG_NOP_BIT] = !(sfence || vvma || gvma);
    decode[BSW_FMSG_VIRT_BIT] = vvma || gvma || (sfence && virt);
    decode[BSW_FMSG_GSTAGE_BIT] = gvma;
    if ((sfence || vvma || gvma) && !rs1_x0) begin
      decode[BSW_FMSG_USE_ADDR_BIT] = 1'b1;
      // HFENCE.GVMA takes the guest physical address shifted right by two
      decode[BSW_FMSG_VPN_LSB+:BSW_VPN_W] = gvma ? rs1[BSW_VPN_W+9:10] : rs1[BSW_VPN_W+11:12];
    end
    if ((sfence || vvma) && !rs2_x0) begin
      decode[BSW_FMSG_USE_ASID_BIT] = 1'b1;
      decode[BSW_FMSG_ASID_LSB+:BSW_ASID_W] = rs2[BSW_ASID_W-1:0];
    end
    if (gvma) begin
      decode[BSW_FMSG_ALL_VMID_BIT] = rs2_x0;
      decode[BSW_FMSG_VMID_LSB+:BSW_VMID_W] = rs2_x0 ? '0 : rs2[BSW_VMID_W-1:0];
    end else if (vvma || (sfence && virt)) begin
      decode[BSW_FMSG_VMID_LSB+:BSW_VMID_W] = vmid;
    end
  endfunction

  wire [NUM_TARGETS-1:0] ack = {slice_ack, l1_ack};

  // Check reset values from the second cycle of reset. The flops model the asynchronous
  // reset on its edge, and a reset held from time zero has none before the first clock.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) reset_seen <= !rst_n;

  // The checker samples reset as data, beside the design's asynchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_reset_ready :
  assert property (@(posedge clk) !rst_n && reset_seen |-> fence_ready == '0 && !fb_valid && fence_done == '0)
  else $error("bsw_shoot: fence port active in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_guard :
  assert property (@(posedge clk) disable iff (!rst_n) |starve |=> fence_ready == '0)
  else $error("bsw_shoot: fence accepted while the starvation guard is closed");

  // Keep A/D updates and fences apart
  a_ac_accept :
  assert property (@(posedge clk) disable iff (!rst_n) |(fence_valid & fence_ready) |-> ac_issued == '0)
  else $error("bsw_shoot: fence accepted while an AtomicCompare is outstanding");

  a_ac_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fence_ready != '0 |-> ac_hold && $past(ac_hold))
  else $error("bsw_shoot: fence port open while AtomicCompares may launch");

  a_ac_bcast :
  assert property (@(posedge clk) disable iff (!rst_n) fb_valid |-> $past(ac_issued) == '0 && $past(ac_hold))
  else $error("bsw_shoot: fence broadcast while an AtomicCompare is outstanding");

  a_aged :
  assert property (@(posedge clk) disable iff (!rst_n) aged_hold |=> !fb_valid)
  else $error("bsw_shoot: fence broadcast while the aged hold is raised");

  a_aged_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_aged || (|l1_aged) || (|slice_aged) |=> aged_hold)
  else $error("bsw_shoot: an aged flag did not raise the hold");

  a_aged_ready :
  assert property (@(posedge clk) disable iff (!rst_n) aged_hold |=> fence_ready == '0)
  else $error("bsw_shoot: fence port open while the aged hold is raised");

  // Bound the wait of a held AtomicCompare by every fence that can be open, each done within the
  // longest fence latency of the run. Cycles with an AtomicCompare outstanding are not counted,
  // because the system sets how long it stays outstanding.
  int unsigned held;
  int unsigned longest_fence;
  longint wait_bound;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 0;
    end else if (ac_waiting == '0 || !ac_hold) begin
      held <= 0;
    end else if (ac_issued == '0) begin
      held <= held + 1;
    end
  end

  always_comb begin
    wait_bound = longint'(longest_fence);
    if (wait_bound < FENCE_LATENCY) wait_bound = FENCE_LATENCY;
    wait_bound = (4 * NUM_HARTS + 4) * wait_bound + 64;
  end

  a_ac_wait :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(held) < wait_bound)
  else $error("bsw_shoot: AtomicCompare held back for %0d cycles", held);

  // Corner cases
  c_ac_behind_ac :
  cover property (@(posedge clk) disable iff (!rst_n) ac_waiting != '0 && ac_hold && ac_issued != '0);

  c_fence_over_ac :
  cover property (@(posedge clk) disable iff (!rst_n) |(fence_valid & fence_ready) && ac_waiting != '0);

  c_aged_hold :
  cover property (@(posedge clk) disable iff (!rst_n) aged_hold && fence_valid != '0);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fence_done))
  else $error("bsw_shoot: two done pulses in one cycle");

  // Model the fence queues, the broadcast order and the acknowledgments
  typedef struct {
    logic [BSW_FMSG_W-1:0] msg;
    int unsigned           accepted;
  } fence_t;

  fence_t               queued          [NUM_HARTS] [$];
  int unsigned          open_count      [NUM_HARTS];
  fence_t               flight          [$];
  int unsigned          broadcasts;
  int unsigned          dones;
  int unsigned          acks            [NUM_TARGETS];
  int unsigned          latency         [NUM_SLICES] [$];
  int unsigned          now;
  logic [BSW_SEQ_W-1:0] next_seq;

  // The model below updates in program order, so it uses blocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        queued[h].delete();
        open_count[h] = 0;
      end
      for (int s = 0; s < NUM_SLICES; s++) latency[s].delete();
      for (int t = 0; t < NUM_TARGETS; t++) acks[t] = 0;
      flight.delete();
      broadcasts = 0;
      dones = 0;
      now = 0;
      next_seq = 1;
      longest_fence = 0;
    end else begin
      // Age the oldest open fence, including one done in this cycle
      if (flight.size() > 0 && now - flight[0].accepted > longest_fence) begin
        longest_fence = now - flight[0].accepted;
      end
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (queued[h].size() > 0 && now - queued[h][0].accepted > longest_fence) begin
          longest_fence = now - queued[h][0].accepted;
        end
      end

      // Check each done against the oldest fence broadcast
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (fence_done[h]) begin
          assert (flight.size() > 0 && int'(flight[0].msg[BSW_FMSG_HART_LSB+:BSW_HART_W]) == h)
          else $error("bsw_shoot: done on hart %0d is out of global order", h);
          for (int t = 0; t < NUM_TARGETS; t++) begin
            assert (acks[t] > dones)
            else $error("bsw_shoot: done on hart %0d before target %0d acknowledged", h, t);
          end
          assert (open_count[h] > 0)
          else $error("bsw_shoot: done on hart %0d with no fence open", h);
          if (flight.size() > 0) void'(flight.pop_front());
          if (open_count[h] > 0) open_count[h]--;
          dones++;
        end
      end

      // Check the broadcast against the hart's oldest queued fence
      if (fb_valid) begin
        int hart;
        hart = int'(fb_msg[BSW_FMSG_HART_LSB+:BSW_HART_W]);
        assert (fb_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == next_seq)
        else $error("bsw_shoot: broadcast seq %0d, expected %0d", fb_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W],
                    next_seq);
        assert (hart < NUM_HARTS && queued[hart].size() > 0)
        else $error("bsw_shoot: broadcast for hart %0d, which has no fence queued", hart);
        if (hart < NUM_HARTS && queued[hart].size() > 0) begin
          logic [BSW_FMSG_W-1:0] expected;
          expected = queued[hart][0].msg;
          expected[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] = next_seq;
          assert (fb_msg == expected)
          else $error("bsw_shoot: broadcast 0x%0h, expected 0x%0h", fb_msg, expected);
          flight.push_back(queued[hart].pop_front());
        end
        next_seq++;
        broadcasts++;
      end
      assert (broadcasts - dones <= MAX_FLIGHT)
      else $error("bsw_shoot: %0d fences broadcast and not done", broadcasts - dones);

      // Count acknowledgments and predict each slice's latency
      for (int t = 0; t < NUM_TARGETS; t++) begin
        if (ack[t]) begin
          assert (acks[t] < broadcasts)
          else $error("bsw_shoot: target %0d acknowledged a fence never broadcast", t);
          if (t >= NUM_L1 && acks[t] >= dones && acks[t] - dones < flight.size()) begin
            latency[t-NUM_L1].push_back(now - flight[acks[t]-dones].accepted);
          end
          acks[t]++;
        end
      end

      // Check the reported latency
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (lat_valid[s]) begin
          assert (latency[s].size() > 0)
          else $error("bsw_shoot: latency reported for slice %0d without an acknowledgment", s);
          if (latency[s].size() > 0) begin
            int unsigned expected;
            expected = latency[s].pop_front();
            assert (lat_cycles[s*16+:16] == expected[15:0])
            else $error("bsw_shoot: slice %0d latency %0d, expected %0d", s, lat_cycles[s*16+:16],
                        expected);
          end
        end
      end

      // Record each accepted fence
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (fence_valid[h] && fence_ready[h]) begin
          fence_t entry;
          entry.msg = decode(fence_type[h*3+:3], fence_rs1[h*64+:64], fence_rs2[h*64+:64],
                             fence_rs1_x0[h], fence_rs2_x0[h], fence_virt[h],
                             fence_vmid[h*BSW_VMID_W+:BSW_VMID_W], bcast_en[h]);
          entry.msg[BSW_FMSG_HART_LSB+:BSW_HART_W] = h[BSW_HART_W-1:0];
          entry.accepted = now;
          queued[h].push_back(entry);
          open_count[h]++;
          assert (queued[h].size() <= MAX_QUEUE)
          else $error("bsw_shoot: hart %0d has %0d fences queued", h, queued[h].size());
        end
      end

      now++;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
