// Slice old-lookup judgement formal checks
`default_nettype none

module bsw_formal_l2_far (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        sf_start_valid,
    input wire [      BSW_FMSG_W-1:0] sf_msg,
    input wire [       BSW_SEQ_W-1:0] fence_started,
    input wire                        look_virt_p1,
    input wire [      BSW_VMID_W-1:0] look_vmid_p1,
    input wire [      BSW_ASID_W-1:0] look_asid_p1,
    input wire [       BSW_SEQ_W-1:0] look_seq_p2,
    input wire                        look_virt_p2,
    input wire [      BSW_VMID_W-1:0] look_vmid_p2,
    input wire [      BSW_ASID_W-1:0] look_asid_p2,
    input wire                        look_far,
    input wire                        far_hit,
    input wire [       BSW_SEQ_W-1:0] far_seq        [0:BSW_L2_FAR-1],
    input wire [BSW_L2_FAR_LAP_W-1:0] far_lap        [0:BSW_L2_FAR-1]
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam TICK_W = BSW_L2_FAR_TICK_W;
  localparam LAP_HIGH_W = BSW_SEQ_W - TICK_W;
  localparam H = BSW_L2_HASH_W;

  integer b;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Take the numbering of starts from the sequencer proof
  // Every fence starts with the number after the started count, as the seq task proves.
  wire [BSW_SEQ_W-1:0] sf_msg_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  always @(*) begin
    if (rst_n && sf_start_valid) assume (sf_msg_seq == fence_started + 1'b1);
  end

  // Present each lookup in P2 with the context it had in P1, as the slice pipeline does
  reg                  look_virt_q;
  reg [BSW_VMID_W-1:0] look_vmid_q;
  reg [BSW_ASID_W-1:0] look_asid_q;
  reg                  look_known_q;

  always @(posedge clk) begin
    look_virt_q  <= look_virt_p1;
    look_vmid_q  <= look_vmid_p1;
    look_asid_q  <= look_asid_p1;
    look_known_q <= started;
  end

  always @(*) begin
    if (look_known_q) begin
      assume (look_virt_p2 == look_virt_q);
      assume (look_vmid_p2 == look_vmid_q);
      assume (look_asid_p2 == look_asid_q);
    end
  end

  // Check the lap count of every bucket
  // A bucket lies its lap count of laps behind the started count, rounded down to whole laps, so
  // it is never half the number range behind and the lookup compare does not wrap.
  always @(*) begin
    if (rst_n) begin
      for (b = 0; b < BSW_L2_FAR; b = b + 1) begin
        assert (far_seq[b][BSW_SEQ_W-1:TICK_W] + LAP_HIGH_W'(far_lap[b]) ==
                fence_started[BSW_SEQ_W-1:TICK_W]);
      end
    end
  end

  // Pick the watched fence and follow it from its start
  wire [31:0] watch_value;
  bsw_formal_anyconst u_watch (.value(watch_value));
  wire [BSW_SEQ_W-1:0] watch_seq = watch_value[BSW_SEQ_W-1:0];
  wire watch_start = sf_start_valid && (sf_msg_seq == watch_seq);
  reg watch_seen_q;
  reg [BSW_FMSG_W-1:0] watch_msg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_seen_q <= 1'b0;
      watch_msg_q  <= {BSW_FMSG_W{1'b0}};
    end else if (watch_start) begin
      watch_seen_q <= 1'b1;
      watch_msg_q  <= sf_msg;
    end
  end

  function automatic [H-1:0] fold_asid(input [BSW_ASID_W-1:0] asid);
    fold_asid = asid[3:0] ^ asid[7:4] ^ asid[11:8] ^ asid[15:12];
  endfunction

  function automatic [H-1:0] fold_vmid(input [BSW_VMID_W-1:0] vmid);
    fold_vmid = vmid[3:0] ^ vmid[7:4] ^ vmid[11:8] ^ {2'b00, vmid[13:12]};
  endfunction

  // Name the buckets of the watched fence
  wire watch_whole = !watch_msg_q[BSW_FMSG_NOP_BIT] && !watch_msg_q[BSW_FMSG_USE_ADDR_BIT];
  wire watch_virt = watch_msg_q[BSW_FMSG_VIRT_BIT];
  wire watch_by_asid = watch_msg_q[BSW_FMSG_USE_ASID_BIT] && !watch_msg_q[BSW_FMSG_GSTAGE_BIT];
  wire [BSW_L2_FAR_IDX_W-1:0] watch_asid_slot =
      !watch_by_asid ? (watch_virt ? BSW_L2_FAR_V1_ALL_ASID : BSW_L2_FAR_V0_ALL) :
      (watch_virt ? BSW_L2_FAR_V1_ASID : BSW_L2_FAR_V0_ASID) +
      fold_asid(watch_msg_q[BSW_FMSG_ASID_LSB+:BSW_ASID_W]);
  wire [BSW_L2_FAR_IDX_W-1:0] watch_vmid_slot =
      watch_msg_q[BSW_FMSG_ALL_VMID_BIT] ? BSW_L2_FAR_V1_ALL_VMID :
      BSW_L2_FAR_V1_VMID + fold_vmid(watch_msg_q[BSW_FMSG_VMID_LSB+:BSW_VMID_W]);
  wire [BSW_SEQ_W-1:0] watch_behind = fence_started - watch_seq;

  // Check that the buckets of the watched rs1=x0 fence lie between its number and the started count
  always @(*) begin
    if (rst_n && watch_seen_q && watch_whole) begin
      p_far_asid_held : assert (far_seq[watch_asid_slot] - watch_seq <= watch_behind);
      if (watch_virt) begin
        p_far_vmid_held : assert (far_seq[watch_vmid_slot] - watch_seq <= watch_behind);
      end
    end
  end

  // Carry the watched fence and the started count of P1 into P2
  reg                  watch_seen_p2;
  reg [BSW_FMSG_W-1:0] watch_msg_p2;
  reg [ BSW_SEQ_W-1:0] started_p2;

  always @(posedge clk) begin
    watch_seen_p2 <= rst_n && watch_seen_q && look_known_q;
    watch_msg_p2  <= watch_msg_q;
    started_p2    <= fence_started;
  end

  // Check rule 3 for a lookup older than the short forms
  // A covering rs1=x0 fence that started after the lookup's number and before its P1 cycle must
  // retry it, however old the number is within half the number range. The buckets decide alone
  // for such a lookup, so their hit is checked rather than the whole judgement.
  wire [BSW_SEQ_W-1:0] look_gap = fence_started - look_seq_p2;
  wire [BSW_SEQ_W-1:0] watch_lead = watch_seq - look_seq_p2;
  wire [BSW_SEQ_W-1:0] p1_lead = started_p2 - look_seq_p2;
  wire watch_covers = !watch_msg_p2[BSW_FMSG_NOP_BIT] && !watch_msg_p2[BSW_FMSG_USE_ADDR_BIT] &&
      (watch_msg_p2[BSW_FMSG_VIRT_BIT] == look_virt_p2) &&
      (!look_virt_p2 || watch_msg_p2[BSW_FMSG_ALL_VMID_BIT] ||
       (watch_msg_p2[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == look_vmid_p2)) &&
      (watch_msg_p2[BSW_FMSG_GSTAGE_BIT] || !watch_msg_p2[BSW_FMSG_USE_ASID_BIT] ||
       (watch_msg_p2[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == look_asid_p2));
  wire look_old = !look_gap[BSW_SEQ_W-1] && (look_gap > BSW_SEQ_W'(BSW_L2_OLD));

  always @(*) begin
    if (rst_n) begin
      p_far_window : assert (look_far == (look_gap > BSW_SEQ_W'(BSW_L2_OLD)));
      if (watch_seen_p2 && watch_covers && look_old && (watch_lead != '0) && (watch_lead <= p1_lead)) begin
        p_far_retry : assert (far_hit);
      end
    end
  end

endmodule

`default_nettype wire
