// Slice fence sequencer
`default_nettype none

module bsw_l2_fence (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  fence_valid,
    input  wire [BSW_FMSG_W-1:0] fence_msg,
    output wire                  fence_ack,
    output wire                  sf_start_valid,
    output wire                  sf_finish_valid,
    output wire [BSW_FMSG_W-1:0] sf_msg,
    output wire [ BSW_SEQ_W-1:0] sf_seq,
    output wire                  fence_flash,
    output wire                  fence_probe_req,
    input  wire                  fence_probe_grant,
    input  wire                  fence_probe_done,
    output wire                  fence_busy,
    input  wire [ BSW_SEQ_W-1:0] fill_seq_p1,
    input  wire [ BSW_VPN_W-1:0] fill_vpn_p1,
    input  wire [BSW_SIZE_W-1:0] fill_size_p1,
    input  wire [BSW_SIZE_W-1:0] fill_vs_size_p1,
    input  wire                  fill_virt_p1,
    input  wire [BSW_VMID_W-1:0] fill_vmid_p1,
    input  wire [BSW_ASID_W-1:0] fill_asid_p1,
    input  wire                  fill_g_p1,
    output wire                  fill_covered_p1,
    input  wire                  look_virt_p1,
    input  wire [BSW_VMID_W-1:0] look_vmid_p1,
    input  wire [BSW_ASID_W-1:0] look_asid_p1,
    input  wire [ BSW_SEQ_W-1:0] look_seq_p2,
    input  wire                  look_virt_p2,
    input  wire [BSW_VMID_W-1:0] look_vmid_p2,
    input  wire [BSW_ASID_W-1:0] look_asid_p2,
    output wire                  look_retry_p2,
    output wire [ BSW_SEQ_W-1:0] fence_started_seq
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_FLASH = 3'd1;
  localparam [2:0] F_PROBE = 3'd2;
  localparam [2:0] F_WAIT = 3'd3;
  localparam [2:0] F_FINISH = 3'd4;
  localparam HIST_IDX_W = 3;
  localparam OLD_IDX_W = BSW_L2_OLD_W;
  localparam OLD = BSW_L2_OLD;
  localparam H = BSW_L2_HASH_W;

  reg  [           2:0] fence_state;
  reg  [BSW_FMSG_W-1:0] fence_cur;
  reg  [ BSW_SEQ_W-1:0] fence_started;
  reg  [ BSW_SEQ_W-1:0] fence_finished;
  reg                   fence_ack_q;
  reg  [BSW_FMSG_W-1:0] fence_hist     [0:BSW_L2_HIST-1];

  // Queue of broadcast fences
  wire                  queue_empty;
  wire                  queue_full;
  wire [BSW_FMSG_W-1:0] queue_head;
  wire                  queue_pop;
  wire [           2:0] queue_count;

  bsw_fifo #(
      .WIDTH(BSW_FMSG_W),
      .DEPTH(BSW_L2_FENCE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fence_valid),
      .push_data(fence_msg),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // Start the next fence when idle
  wire fence_start = (fence_state == F_IDLE) && !queue_empty;
  wire [BSW_SEQ_W-1:0] head_seq = queue_head[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
  wire                 cur_probe = fence_cur[BSW_FMSG_USE_ADDR_BIT] && !fence_cur[BSW_FMSG_GSTAGE_BIT]
                                   && !fence_cur[BSW_FMSG_NOP_BIT];
  wire fence_finish = (fence_state == F_FINISH) || ((fence_state == F_WAIT) && fence_probe_done);

  assign queue_pop = fence_start;
  assign sf_start_valid = fence_start;
  assign sf_finish_valid = fence_finish;
  assign sf_msg = (fence_state == F_IDLE) ? queue_head : fence_cur;
  assign sf_seq = fence_finished;
  assign fence_ack = fence_ack_q;
  assign fence_flash = (fence_state == F_FLASH);
  assign fence_probe_req = (fence_state == F_FLASH || fence_state == F_PROBE) && cur_probe;
  assign fence_busy = (fence_state != F_IDLE);
  assign fence_started_seq = fence_started;

  // Sequence one fence at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_state <= F_IDLE;
      fence_cur <= {BSW_FMSG_W{1'b0}};
      fence_started <= {BSW_SEQ_W{1'b0}};
      fence_finished <= {BSW_SEQ_W{1'b0}};
      fence_ack_q <= 1'b0;
    end else begin
      fence_ack_q <= fence_finish;
      case (fence_state)
        F_IDLE: begin
          if (fence_start) begin
            fence_cur <= queue_head;
            fence_started <= head_seq;
            fence_state <= F_FLASH;
          end
        end
        F_FLASH: begin
          if (!cur_probe) fence_state <= F_FINISH;
          else if (fence_probe_grant) fence_state <= F_WAIT;
          else fence_state <= F_PROBE;
        end
        F_PROBE: begin
          if (fence_probe_grant) fence_state <= F_WAIT;
        end
        F_WAIT: begin
          if (fence_probe_done) begin
            fence_finished <= fence_cur[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
            fence_state <= F_IDLE;
          end
        end
        default: begin
          fence_finished <= fence_cur[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
          fence_state <= F_IDLE;
        end
      endcase
    end
  end

  // Record the filters of started fences
  always @(posedge clk or negedge rst_n) begin : record_history
    integer h;
    if (!rst_n) begin
      for (h = 0; h < BSW_L2_HIST; h = h + 1) fence_hist[h] <= {BSW_FMSG_W{1'b0}};
    end else if (fence_start) begin
      fence_hist[head_seq[HIST_IDX_W-1:0]] <= queue_head;
    end
  end

  function automatic [H-1:0] fold_asid;
    input [BSW_ASID_W-1:0] asid;
    begin
      fold_asid = asid[3:0] ^ asid[7:4] ^ asid[11:8] ^ asid[15:12];
    end
  endfunction

  function automatic [H-1:0] fold_vmid;
    input [BSW_VMID_W-1:0] vmid;
    begin
      fold_vmid = vmid[3:0] ^ vmid[7:4] ^ vmid[11:8] ^ {2'b00, vmid[13:12]};
    end
  endfunction

  // Keep the context of the last BSW_L2_OLD fences in short form, without addresses
  reg  [      OLD-1:0] old_live;
  reg  [      OLD-1:0] old_whole;
  reg  [      OLD-1:0] old_virt;
  reg  [      OLD-1:0] old_by_asid;
  reg  [      OLD-1:0] old_all_vmid;
  reg  [    OLD*H-1:0] old_ahash;
  reg  [    OLD*H-1:0] old_vhash;
  wire [OLD_IDX_W-1:0] head_slot = head_seq[OLD_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin : record_old
    integer o;
    if (!rst_n) begin
      old_live <= {OLD{1'b0}};
      old_whole <= {OLD{1'b0}};
      old_virt <= {OLD{1'b0}};
      old_by_asid <= {OLD{1'b0}};
      old_all_vmid <= {OLD{1'b0}};
      old_ahash <= {(OLD * H) {1'b0}};
      old_vhash <= {(OLD * H) {1'b0}};
    end else if (fence_start) begin
      for (o = 0; o < OLD; o = o + 1) begin
        if (head_slot == o[OLD_IDX_W-1:0]) begin
          old_live[o] <= !queue_head[BSW_FMSG_NOP_BIT];
          old_whole[o] <= !queue_head[BSW_FMSG_USE_ADDR_BIT];
          old_virt[o] <= queue_head[BSW_FMSG_VIRT_BIT];
          old_by_asid[o] <= queue_head[BSW_FMSG_USE_ASID_BIT] && !queue_head[BSW_FMSG_GSTAGE_BIT];
          old_all_vmid[o] <= queue_head[BSW_FMSG_ALL_VMID_BIT];
          old_ahash[o*H+:H] <= fold_asid(queue_head[BSW_FMSG_ASID_LSB+:BSW_ASID_W]);
          old_vhash[o*H+:H] <= fold_vmid(queue_head[BSW_FMSG_VMID_LSB+:BSW_VMID_W]);
        end
      end
    end
  end

  // Select the history slots between a stamp and the started count
  function automatic [BSW_L2_HIST:0] hist_range;
    input [BSW_SEQ_W-1:0] started;
    input [BSW_SEQ_W-1:0] stamp;
    reg [BSW_SEQ_W-1:0] gap;
    reg [HIST_IDX_W-1:0] slot_age;
    integer k;
    begin
      gap = started - stamp;
      hist_range = {(BSW_L2_HIST + 1) {1'b0}};
      if (!gap[BSW_SEQ_W-1]) begin
        hist_range[BSW_L2_HIST] = (gap > BSW_L2_HIST);
        for (k = 0; k < BSW_L2_HIST; k = k + 1) begin
          slot_age = started[HIST_IDX_W-1:0] - k[HIST_IDX_W-1:0];
          hist_range[k] = ({{(BSW_SEQ_W - HIST_IDX_W) {1'b0}}, slot_age} < gap);
        end
      end
    end
  endfunction

  // Rule 2 check of a fill
  wire [  BSW_L2_HIST:0] fill_range = hist_range(fence_started, fill_seq_p1);
  wire [BSW_L2_HIST-1:0] fill_hit;
  wire [  BSW_L2_HIST:0] look_range = hist_range(fence_started, look_seq_p2);
  wire [BSW_L2_HIST-1:0] look_hit;

  genvar g;
  generate
    for (g = 0; g < BSW_L2_HIST; g = g + 1) begin : g_hist
      bsw_l2_cover_entry u_fill_cover (
          .cov_fence  (fence_hist[g]),
          .cov_vpn    (fill_vpn_p1),
          .cov_size   (fill_size_p1),
          .cov_vs_size(fill_vs_size_p1),
          .cov_virt   (fill_virt_p1),
          .cov_vmid   (fill_vmid_p1),
          .cov_asid   (fill_asid_p1),
          .cov_g      (fill_g_p1),
          .cov_hit    (fill_hit[g])
      );

      bsw_l2_cover_miss u_look_cover (
          .cov_fence(fence_hist[g]),
          .cov_virt (look_virt_p2),
          .cov_vmid (look_vmid_p2),
          .cov_asid (look_asid_p2),
          .cov_hit  (look_hit[g])
      );
    end
  endgenerate

  // Judge a fill older than the history by the short forms of the fences before the last eight
  localparam [OLD_IDX_W-1:0] HIST_AGE = BSW_L2_HIST;
  wire [BSW_SEQ_W-1:0] fill_gap = fence_started - fill_seq_p1;
  wire [H-1:0] fill_asid_hash = fold_asid(fill_asid_p1);
  wire [H-1:0] fill_vmid_hash = fold_vmid(fill_vmid_p1);
  reg [OLD-1:0] fill_old_hit;

  always @(*) begin : judge_old
    integer o;
    reg [OLD_IDX_W-1:0] age;
    for (o = 0; o < OLD; o = o + 1) begin
      age = fence_started[OLD_IDX_W-1:0] - o[OLD_IDX_W-1:0];
      fill_old_hit[o] = ({{(BSW_SEQ_W - OLD_IDX_W) {1'b0}}, age} < fill_gap) && (age >= HIST_AGE) &&
          old_live[o] && (old_virt[o] == fill_virt_p1) &&
          (!fill_virt_p1 || old_all_vmid[o] || (old_vhash[o*H+:H] == fill_vmid_hash)) &&
          (!old_by_asid[o] || (!fill_g_p1 && (old_ahash[o*H+:H] == fill_asid_hash)));
    end
  end

  // Treat a fill from before the oldest recorded fence as covered. The record holds far fewer
  // fences than a number can fall behind, so the fences past it are unknown.
  wire fill_beyond = (fill_gap > OLD);

  assign fill_covered_p1 = (fill_range[BSW_L2_HIST] && (fill_beyond || |fill_old_hit)) ||
                           |(fill_range[BSW_L2_HIST-1:0] & fill_hit);

  // Judge an old lookup by the short forms of the rs1=x0 fences before the last eight
  // Retrying it for the gap alone would let fences of other contexts retry a miss that waits
  // behind other walks again and again, and close the starvation guard for nothing.
  wire [BSW_SEQ_W-1:0] look_gap = fence_started - look_seq_p2;
  wire [H-1:0] look_asid_hash = fold_asid(look_asid_p2);
  wire [H-1:0] look_vmid_hash = fold_vmid(look_vmid_p2);
  reg [OLD-1:0] look_old_hit;

  always @(*) begin : judge_old_look
    integer o;
    reg [OLD_IDX_W-1:0] age;
    for (o = 0; o < OLD; o = o + 1) begin
      age = fence_started[OLD_IDX_W-1:0] - o[OLD_IDX_W-1:0];
      look_old_hit[o] = ({{(BSW_SEQ_W - OLD_IDX_W) {1'b0}}, age} < look_gap) && (age >= HIST_AGE) &&
          old_live[o] && old_whole[o] && (old_virt[o] == look_virt_p2) &&
          (!look_virt_p2 || old_all_vmid[o] || (old_vhash[o*H+:H] == look_vmid_hash)) &&
          (!old_by_asid[o] || (old_ahash[o*H+:H] == look_asid_hash));
    end
  end

  // Keep the number of the last rs1=x0 fence of each hashed context, for lookups older than the
  // short forms. A V=1 fence is kept once by its VMID hash and once by its ASID hash.
  localparam FAR = BSW_L2_FAR;
  localparam FAR_IDX_W = BSW_L2_FAR_IDX_W;
  localparam LAP_W = BSW_L2_FAR_LAP_W;
  localparam TICK_W = BSW_L2_FAR_TICK_W;
  localparam [FAR_IDX_W-1:0] FAR_V0_ASID = BSW_L2_FAR_V0_ASID;
  localparam [FAR_IDX_W-1:0] FAR_V0_ALL = BSW_L2_FAR_V0_ALL;
  localparam [FAR_IDX_W-1:0] FAR_V1_VMID = BSW_L2_FAR_V1_VMID;
  localparam [FAR_IDX_W-1:0] FAR_V1_ALL_VMID = BSW_L2_FAR_V1_ALL_VMID;
  localparam [FAR_IDX_W-1:0] FAR_V1_ASID = BSW_L2_FAR_V1_ASID;
  localparam [FAR_IDX_W-1:0] FAR_V1_ALL_ASID = BSW_L2_FAR_V1_ALL_ASID;
  localparam [LAP_W-1:0] LAP_LAST = {LAP_W{1'b1}};
  localparam [LAP_W-1:0] LAP_ONE = 1;
  localparam [BSW_SEQ_W-TICK_W-1:0] CLAMP_LAPS = 3;

  reg [BSW_SEQ_W-1:0] far_seq[0:FAR-1];
  reg [LAP_W-1:0] far_lap[0:FAR-1];

  wire head_whole = !queue_head[BSW_FMSG_NOP_BIT] && !queue_head[BSW_FMSG_USE_ADDR_BIT];
  wire head_virt = queue_head[BSW_FMSG_VIRT_BIT];
  wire head_by_asid = queue_head[BSW_FMSG_USE_ASID_BIT] && !queue_head[BSW_FMSG_GSTAGE_BIT];
  wire head_all_vmid = queue_head[BSW_FMSG_ALL_VMID_BIT];
  wire [H-1:0] head_ahash = fold_asid(queue_head[BSW_FMSG_ASID_LSB+:BSW_ASID_W]);
  wire [H-1:0] head_vhash = fold_vmid(queue_head[BSW_FMSG_VMID_LSB+:BSW_VMID_W]);
  wire [ FAR_IDX_W-1:0] head_asid_slot = (head_virt ? FAR_V1_ASID : FAR_V0_ASID) + {2'b00, head_ahash};
  wire [FAR_IDX_W-1:0] head_vmid_slot = FAR_V1_VMID + {2'b00, head_vhash};

  // Tick every BSW_L2_FAR_LAP numbers, counted on the number of the fence that starts
  wire far_tick = fence_start && (head_seq[TICK_W-1:0] == {TICK_W{1'b0}});
  wire [BSW_SEQ_W-1:0] far_clamp = {head_seq[BSW_SEQ_W-1:TICK_W] - CLAMP_LAPS, {TICK_W{1'b0}}};

  // Name the buckets a starting fence writes
  reg [FAR-1:0] far_write;

  always @(*) begin : pick_far
    integer b;
    reg [FAR_IDX_W-1:0] slot;
    for (b = 0; b < FAR; b = b + 1) begin
      slot = b[FAR_IDX_W-1:0];
      if (slot == FAR_V0_ALL) far_write[b] = !head_virt && !head_by_asid;
      else if (slot == FAR_V1_ALL_VMID) far_write[b] = head_virt && head_all_vmid;
      else if (slot == FAR_V1_ALL_ASID) far_write[b] = head_virt && !head_by_asid;
      else if (slot >= FAR_V1_ASID)
        far_write[b] = head_virt && head_by_asid && (head_asid_slot == slot);
      else if (slot >= FAR_V1_VMID)
        far_write[b] = head_virt && !head_all_vmid && (head_vmid_slot == slot);
      else far_write[b] = !head_virt && head_by_asid && (head_asid_slot == slot);
      far_write[b] = far_write[b] && head_whole && fence_start;
    end
  end

  // Write the buckets, and move a bucket three laps old forward at every tick
  // A bucket only ever moves to a later number, so a stale value can add a retry but never hide a
  // covering fence. The clamp keeps every bucket within four laps, half the number range, of the
  // started count, so the modulo compare never wraps, and no miss is three laps behind while the
  // aged hold stands.
  always @(posedge clk or negedge rst_n) begin : record_far
    integer b;
    if (!rst_n) begin
      for (b = 0; b < FAR; b = b + 1) begin
        far_seq[b] <= {BSW_SEQ_W{1'b0}};
        far_lap[b] <= {LAP_W{1'b0}};
      end
    end else begin
      for (b = 0; b < FAR; b = b + 1) begin
        if (far_write[b]) begin
          far_seq[b] <= head_seq;
          far_lap[b] <= {LAP_W{1'b0}};
        end else if (far_tick) begin
          if (far_lap[b] == LAP_LAST) far_seq[b] <= far_clamp;
          else far_lap[b] <= far_lap[b] + LAP_ONE;
        end
      end
    end
  end

  // Select the buckets of the lookup in P1
  // A fence that starts in the P1 cycle is missed here, and the history judges it in full in P2.
  wire [H-1:0] look_asid_hash_p1 = fold_asid(look_asid_p1);
  wire [H-1:0] look_vmid_hash_p1 = fold_vmid(look_vmid_p1);
  wire [ FAR_IDX_W-1:0] look_asid_slot_p1 = (look_virt_p1 ? FAR_V1_ASID : FAR_V0_ASID) +
                                            {2'b00, look_asid_hash_p1};
  wire [FAR_IDX_W-1:0] look_vmid_slot_p1 = FAR_V1_VMID + {2'b00, look_vmid_hash_p1};
  reg [BSW_SEQ_W-1:0] far_asid_p2;
  reg [BSW_SEQ_W-1:0] far_any_asid_p2;
  reg [BSW_SEQ_W-1:0] far_vmid_p2;
  reg [BSW_SEQ_W-1:0] far_any_vmid_p2;

  always @(posedge clk) begin
    far_asid_p2     <= far_seq[look_asid_slot_p1];
    far_any_asid_p2 <= look_virt_p1 ? far_seq[FAR_V1_ALL_ASID] : far_seq[FAR_V0_ALL];
    far_vmid_p2     <= far_seq[look_vmid_slot_p1];
    far_any_vmid_p2 <= far_seq[FAR_V1_ALL_VMID];
  end

  function automatic after_stamp;
    input [BSW_SEQ_W-1:0] number;
    input [BSW_SEQ_W-1:0] stamp;
    reg [BSW_SEQ_W-1:0] lead;
    begin
      lead = number - stamp;
      after_stamp = (number != stamp) && !lead[BSW_SEQ_W-1];
    end
  endfunction

  // Judge a lookup older than the short forms by its buckets
  wire asid_after = after_stamp(far_asid_p2, look_seq_p2);
  wire any_asid_after = after_stamp(far_any_asid_p2, look_seq_p2);
  wire vmid_after = after_stamp(far_vmid_p2, look_seq_p2);
  wire any_vmid_after = after_stamp(far_any_vmid_p2, look_seq_p2);
  wire far_hit = (asid_after || any_asid_after) && (!look_virt_p2 || vmid_after || any_vmid_after);
  wire look_far = (look_gap > OLD);

  // Rule 3 check of a lookup
  assign look_retry_p2 = (look_range[BSW_L2_HIST] &&
                          (|look_old_hit || (look_far && far_hit))) ||
                         |(look_range[BSW_L2_HIST-1:0] & look_hit);

  /* verilator lint_off UNUSEDSIGNAL */  // overflow is flagged by the bound checker
  wire unused_queue = &{1'b0, queue_full, queue_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

`default_nettype wire
