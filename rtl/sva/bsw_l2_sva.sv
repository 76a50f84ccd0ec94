// L2 slice checker
module bsw_l2_sva #(
    parameter L2_ROWS = 64,
    parameter L2_WAYS = 8,
    parameter L2_CAM = 64,
    // Cluster size, passed from the cluster top through the slice, and least figures
    // of the system limits of the answer bound
    parameter NUM_HARTS = 8,
    parameter NUM_WALK = 4,
    parameter LAT_READ = 120,
    parameter LAT_ATOMIC = 120,
    parameter LAT_PMP = 8,
    parameter CORE_STALL = 16,
    parameter FENCE_LATENCY = 128,
    parameter LOST_COMPARES = 0
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       miss_valid,
    input logic                                                       miss_ready,
    input logic [                                     BSW_MISS_W-1:0] miss_msg,
    input logic                                                       fill_valid,
    input logic                                                       fill_ready,
    input logic [                                     BSW_FILL_W-1:0] fill_msg,
    input logic                                                       fence_valid,
    input logic                                                       fence_ack,
    input logic                                                       sf_start_valid,
    input logic                                                       sf_finish_valid,
    input logic                                                       mshr_alloc_valid,
    input logic [                                     BSW_MISS_W-1:0] alloc_miss,
    input logic                                                       mshr_rsp_valid,
    input logic                                                       mshr_rsp_ready,
    input logic [                                     BSW_FILL_W-1:0] mshr_rsp_msg,
    input logic                                                       fence_queue_full,
    input logic                                                       rsp_push,
    input logic                                                       rsp_queue_full,
    input logic                                                       park_push,
    input logic                                                       park_pop,
    input logic [                                                2:0] park_count,
    input logic                                                       p2_look,
    input logic [                                      2*L2_WAYS-1:0] sa_hits_p2,
    input logic [                                         L2_CAM-1:0] cam_hits_p2,
    input logic [                                     BSW_FMSG_W-1:0] fence_cur,
    input logic [                              2*L2_ROWS*L2_WAYS-1:0] sa_valid,
    input logic                                                       sa_write,
    input logic                                                       sa_write_bank,
    input logic [                                $clog2(L2_ROWS)-1:0] sa_write_row,
    input logic [L2_WAYS*(BSW_VPN_W-$clog2(L2_ROWS)-1+BSW_L2E_W)-1:0] sa_write_data,
    input logic [                                         L2_CAM-1:0] cam_valid,
    input logic [                           L2_CAM*(BSW_VPN_W-9)-1:0] cam_tag,
    input logic [                               L2_CAM*BSW_L2E_W-1:0] cam_data,
    input logic [                                        L2_WAYS-1:0] sa_write_way,
    input logic                                                       mshr_fill_valid,
    input logic                                                       mshr_fill_ready,
    input logic                                                       fill_queue_empty,
    input logic                                                       fill_queue_pop,
    input logic                                                       fill_issue,
    input logic                                                       fill_napot,
    input logic                                                       look_due,
    input logic                                                       sa_flash,
    input logic                                                       fill_p1,
    input logic [                                      BSW_SEQ_W-1:0] fill_seq_p1,
    input logic [                                      BSW_SEQ_W-1:0] started_seq,
    input logic                                                       intake_valid,
    input logic                                                       intake_push,
    input logic                                                       intake_pop,
    input logic [                                                1:0] intake_fill,
    input logic                                                       issue_new,
    input logic [                                     BSW_MISS_W-1:0] issue_new_msg
);

  `include "bsw_defs.vh"

  // The checker samples reset as data, beside the design's asynchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  `include "bsw_l2.vh"
  `include "bsw_bound.vh"

  // Size the bound for the largest MSHR that a walk request can name, because bsw_l2 has no
  // MSHR size parameter. The bound only grows with it, so this is never below the bound of the
  // build.
  localparam MSHR_LIMIT = 1 << BSW_WREQ_MSHR_W;

  localparam ROW_W = $clog2(L2_ROWS);
  localparam TAG_LSB = ROW_W + 1;
  localparam TAG_W = BSW_VPN_W - TAG_LSB;
  localparam WAY_W = TAG_W + BSW_L2E_W;
  localparam CAM_TAG_W = BSW_VPN_W - 9;

  function automatic logic [BSW_VPN_W-1:0] size_mask(input logic [BSW_SIZE_W-1:0] size);
    size_mask = '0;
    if (size >= BSW_SIZE_64K) size_mask[3:0] = '1;
    if (size >= BSW_SIZE_2M) size_mask[8:4] = '1;
    if (size >= BSW_SIZE_1G) size_mask[17:9] = '1;
    if (size >= BSW_SIZE_512G) size_mask[26:18] = '1;
  endfunction

  // Reference coverage of one entry by a fence, from the fence filters
  function automatic logic covers(input logic [BSW_FMSG_W-1:0] f, input logic [BSW_VPN_W-1:0] vpn,
                                  input logic [BSW_L2E_W-1:0] e);
    logic [BSW_VPN_W-1:0] mask;
    mask = size_mask(e[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]) |
        size_mask(e[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W]);
    covers = !f[BSW_FMSG_NOP_BIT] && (f[BSW_FMSG_VIRT_BIT] == e[BSW_L2E_VIRT_BIT]);
    if (e[BSW_L2E_VIRT_BIT] && !f[BSW_FMSG_ALL_VMID_BIT] &&
        f[BSW_FMSG_VMID_LSB+:BSW_VMID_W] != e[BSW_L2E_VMID_LSB+:BSW_VMID_W])
      covers = 1'b0;
    if (!f[BSW_FMSG_GSTAGE_BIT]) begin
      if (f[BSW_FMSG_USE_ASID_BIT] && (e[BSW_L2E_G_BIT] ||
          f[BSW_FMSG_ASID_LSB+:BSW_ASID_W] != e[BSW_L2E_ASID_LSB+:BSW_ASID_W]))
        covers = 1'b0;
      if (f[BSW_FMSG_USE_ADDR_BIT] && (((f[BSW_FMSG_VPN_LSB+:BSW_VPN_W] ^ vpn) & ~mask) != '0))
        covers = 1'b0;
    end
  endfunction

  // Nothing is accepted in reset, once a clock edge has applied it in simulation
  logic [1:0] reset_edges;
  initial reset_edges = 2'd0;
  always @(posedge clk)
    reset_edges <= rst_n ? 2'd0 : (reset_edges == 2'd2) ? 2'd2 : reset_edges + 2'd1;
  wire reset_held = !rst_n && (reset_edges == 2'd2);
  a_reset_miss :
  assert property (@(posedge clk) reset_held |-> !miss_ready)
  else $error("bsw_l2: miss accepted in reset");
  a_reset_fill :
  assert property (@(posedge clk) reset_held |-> !fill_valid)
  else $error("bsw_l2: fill valid in reset");

  // Handshakes hold until accepted
  a_miss_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_valid && !miss_ready |=> miss_valid && $stable(
      miss_msg
  ))
  else $error("bsw_l2: miss changed before it was accepted");
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_msg
  ))
  else $error("bsw_l2: fill changed before it was accepted");
  a_mshr_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_rsp_valid && !mshr_rsp_ready |=> mshr_rsp_valid && $stable(
      mshr_rsp_msg
  ))
  else $error("bsw_l2: MSHR answer changed before it was accepted");

  // Queues never overflow or underflow
  a_fence_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !(fence_valid && fence_queue_full))
  else $error("bsw_l2: fence queue overflow");
  a_rsp_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_push && rsp_queue_full))
  else $error("bsw_l2: response queue overflow");
  a_park_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(park_push && !park_pop && park_count == BSW_L2_PARK_DEPTH))
  else $error("bsw_l2: park buffer overflow");
  a_park_under :
  assert property (@(posedge clk) disable iff (!rst_n) !(park_pop && park_count == 0))
  else $error("bsw_l2: park buffer underflow");

  // Intake buffer never overflows or underflows
  a_intake_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(intake_push && !intake_pop && intake_fill == BSW_L2_INTAKE_DEPTH))
  else $error("bsw_l2: intake buffer overflow");
  a_intake_under :
  assert property (@(posedge clk) disable iff (!rst_n) !(intake_pop && intake_fill == 0))
  else $error("bsw_l2: intake buffer underflow");

  // Ready is the registered room of the intake buffer, low in the first cycle after reset
  logic ready_live;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_live <= 1'b0;
    else ready_live <= 1'b1;
  end
  a_intake_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_ready == (ready_live && intake_fill != BSW_L2_INTAKE_DEPTH))
  else $error("bsw_l2: miss_ready %0d with %0d misses in the intake", miss_ready, intake_fill);

  // Fence events
  a_start_finish :
  assert property (@(posedge clk) disable iff (!rst_n) !(sf_start_valid && sf_finish_valid))
  else $error("bsw_l2: fence start and finish in one cycle");
  a_ack_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) fence_ack |-> $past(sf_finish_valid))
  else $error("bsw_l2: acknowledgment without a finished fence");

  // No lookup matches two entries of one array
  a_sa_single :
  assert property (@(posedge clk) disable iff (!rst_n) p2_look |-> $onehot0(sa_hits_p2))
  else $error("bsw_l2: lookup matched %0d set-associative entries", $countones(sa_hits_p2));
  a_cam_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cam_hits_p2))
  else $error("bsw_l2: lookup matched %0d CAM entries", $countones(cam_hits_p2));

  // Each accepted miss is answered exactly once
  logic [(1<<BSW_MISS_ID_W)-1:0] open_ids;
  wire [BSW_MISS_ID_W-1:0] miss_id = miss_msg[BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
  wire [BSW_MISS_ID_W-1:0] fill_id = fill_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W];
  wire miss_fire = miss_valid && miss_ready;
  wire fill_fire = fill_valid && fill_ready;

  // Corner cases
  c_fence_at_walk_fill :
  cover property (@(posedge clk) disable iff (!rst_n) fence_valid && mshr_rsp_valid && mshr_rsp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_ids <= '0;
    end else begin
      if (fill_fire) begin
        a_answer_open :
        assert (open_ids[fill_id])
        else $error("bsw_l2: answer to ID %0d that has no miss open", fill_id);
        open_ids[fill_id] <= 1'b0;
      end
      if (miss_fire) begin
        a_miss_unique :
        assert (!open_ids[miss_id] || (fill_fire && fill_id == miss_id))
        else $error("bsw_l2: miss ID %0d accepted while still open", miss_id);
        open_ids[miss_id] <= 1'b1;
      end
    end
  end

  // Keep the accepted misses that have not entered P0, in arrival order
  localparam MODEL_DEPTH = BSW_L2_INTAKE_DEPTH + 1;
  logic [BSW_MISS_W-1:0] intake_model[MODEL_DEPTH];
  int intake_model_count;
  wire [BSW_MISS_W-1:0] intake_oldest = (intake_model_count == 0) ? miss_msg : intake_model[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_model_count <= 0;
    end else begin
      logic [BSW_MISS_W-1:0] next_model[MODEL_DEPTH];
      int next_count;
      next_model = intake_model;
      next_count = intake_model_count;
      if (miss_fire && next_count < MODEL_DEPTH) begin
        next_model[next_count] = miss_msg;
        next_count++;
      end
      if (issue_new && next_count > 0) begin
        for (int i = 0; i < MODEL_DEPTH - 1; i++) next_model[i] = next_model[i+1];
        next_count--;
      end
      intake_model <= next_model;
      intake_model_count <= next_count;
    end
  end

  // Misses enter P0 in arrival order, and at most two wait
  a_intake_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_new |-> (intake_model_count != 0 || miss_fire) && issue_new_msg == intake_oldest)
  else
    $error(
        "bsw_l2: miss ID %0d entered P0 ahead of an older miss",
        issue_new_msg[BSW_MISS_ID_LSB+:BSW_MISS_ID_W]
    );
  a_intake_depth :
  assert property (@(posedge clk) disable iff (!rst_n) intake_model_count <= BSW_L2_INTAKE_DEPTH)
  else $error("bsw_l2: %0d accepted misses wait for P0", intake_model_count);

  c_intake_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) miss_fire && issue_new && intake_model_count == 0);
  c_intake_full :
  cover property (@(posedge clk) disable iff (!rst_n) intake_fill == BSW_L2_INTAKE_DEPTH);

  // Measure the time each miss spends in the MSHR, from its allocation to the MSHR's answer
  // That time holds at least one whole walk, so the longest one so far, counting those still
  // open, stands in for the walk time.
  int unsigned run_clock;
  int unsigned longest_mshr;
  logic [(1<<BSW_MISS_ID_W)-1:0] mshr_open;
  int unsigned mshr_start[1<<BSW_MISS_ID_W];
  wire [BSW_MISS_ID_W-1:0] alloc_id = alloc_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
  wire [BSW_MISS_ID_W-1:0] mshr_rsp_id = mshr_rsp_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_clock <= 0;
      longest_mshr <= 0;
      mshr_open <= '0;
      for (int i = 0; i < (1 << BSW_MISS_ID_W); i++) mshr_start[i] <= 0;
    end else begin
      automatic int unsigned longest = longest_mshr;
      run_clock <= run_clock + 1;
      for (int i = 0; i < (1 << BSW_MISS_ID_W); i++) begin
        if (mshr_open[i] && (run_clock - mshr_start[i] > longest))
          longest = run_clock - mshr_start[i];
      end
      longest_mshr <= longest;
      if (mshr_rsp_valid && mshr_rsp_ready) mshr_open[mshr_rsp_id] <= 1'b0;
      if (mshr_alloc_valid) begin
        mshr_open[alloc_id]  <= 1'b1;
        mshr_start[alloc_id] <= run_clock;
      end
    end
  end

  // A miss is one attempt of a request, and its answer is taken before the
  // request is answered, so the request bound holds for it
  longint walk_limit;
  longint answer_limit;

  always_comb begin
    walk_limit = bsw_walk_bound(LAT_READ, LAT_ATOMIC, LAT_PMP, FENCE_LATENCY);
    if (longint'(longest_mshr) > walk_limit) walk_limit = longint'(longest_mshr);
    answer_limit = bsw_answer_walk_bound(NUM_HARTS, NUM_WALK, MSHR_LIMIT, walk_limit, CORE_STALL,
                                         LOST_COMPARES);
  end

  // Each open miss is answered within the bound
  // The ages stand still while the network holds off a presented answer, because no answer can
  // leave the slice then.
  logic [31:0] open_age[1<<BSW_MISS_ID_W];
  wire answer_held = fill_valid && !fill_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < (1 << BSW_MISS_ID_W); i++) open_age[i] <= '0;
    end else begin
      for (int i = 0; i < (1 << BSW_MISS_ID_W); i++) begin
        if (!open_ids[i]) open_age[i] <= '0;
        else if (!answer_held && (open_age[i] != '1)) open_age[i] <= open_age[i] + 32'd1;
        a_answer_bound :
        assert (!open_ids[i] || longint'(open_age[i]) < answer_limit)
        else $error("bsw_l2: miss ID %0d open for %0d cycles", i, open_age[i]);
      end
    end
  end

  // Shadow of the set-associative tags, kept from the RAM writes
  logic [L2_WAYS*WAY_W-1:0] shadow[2][L2_ROWS];
  always_ff @(posedge clk) begin
    if (sa_write) shadow[sa_write_bank][sa_write_row] <= sa_write_data;
  end

  // Nothing a fence covered is valid once the slice acknowledges it
  always_ff @(posedge clk) begin
    if (rst_n && fence_ack) begin
      for (int b = 0; b < 2; b++) begin
        for (int r = 0; r < L2_ROWS; r++) begin
          for (int w = 0; w < L2_WAYS; w++) begin
            if (sa_valid[(b*L2_ROWS+r)*L2_WAYS+w]) begin
              logic [WAY_W-1:0] way;
              logic [BSW_L2E_W-1:0] e;
              logic [BSW_VPN_W-1:0] vpn;
              way = shadow[b][r][w*WAY_W+:WAY_W];
              e = way[BSW_L2E_W-1:0];
              vpn = '0;
              vpn[BSW_VPN_W-1:TAG_LSB] = way[BSW_L2E_W+:TAG_W];
              if (e[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K) begin
                for (int k = 0; k < ROW_W; k++) vpn[(k<4)?k : k+1] = r[k];
                vpn[4] = b[0];
              end else begin
                vpn[ROW_W+4:5] = r[ROW_W-1:0];
                vpn[4] = !b[0];
              end
              a_sa_fenced :
              assert (!covers(fence_cur, vpn, e))
              else
                $error(
                    "bsw_l2: bank %0d row %0d way %0d still valid after fence %0d",
                    b,
                    r,
                    w,
                    fence_cur[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W]
                );
            end
          end
        end
      end
      for (int c = 0; c < L2_CAM; c++) begin
        if (cam_valid[c]) begin
          a_cam_fenced :
          assert (!covers(
              fence_cur, {cam_tag[c*CAM_TAG_W+:CAM_TAG_W], 9'd0}, cam_data[c*BSW_L2E_W+:BSW_L2E_W]
          ))
          else
            $error(
                "bsw_l2: CAM entry %0d still valid after fence %0d",
                c,
                fence_cur[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W]
            );
        end
      end
    end
  end

  // No walk result meets a full fill queue
  a_fill_queue :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_fill_valid |-> mshr_fill_ready)
  else $error("bsw_l2: walk result dropped on a full fill queue");

  // The fill at the head issues within BSW_L2_FILL_WAIT cycles
  logic [7:0] fill_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_wait <= '0;
    else if (fill_queue_empty || fill_queue_pop) fill_wait <= '0;
    else if (fill_wait != '1) fill_wait <= fill_wait + 8'd1;
  end
  a_fill_wait :
  assert property (@(posedge clk) disable iff (!rst_n) fill_wait <= BSW_L2_FILL_WAIT)
  else $error("bsw_l2: fill waited %0d cycles at the head of the fill queue", fill_wait);

  // Fill number against the started count in P1
  // The interface derives the limit: BSW_AGE_WAIT fences behind when the MSHR takes the result,
  // one fence in progress, and six more starts on the way to P1. A number ahead of the count wraps
  // above it.
  localparam int FILL_BEHIND_LIMIT = BSW_AGE_FILL;
  wire [BSW_SEQ_W-1:0] fill_behind_p1 = started_seq - fill_seq_p1;
  a_fill_age_p1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_p1 |-> int'(fill_behind_p1) <= FILL_BEHIND_LIMIT)
  else
    $error(
        "bsw_l2: fill stamped %0d in P1, %0d fences behind the started count %0d",
        fill_seq_p1,
        fill_behind_p1,
        started_seq
    );
  c_fill_past_history :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_p1 && int'(fill_behind_p1) > BSW_L2_HIST && int'(fill_behind_p1) <= FILL_BEHIND_LIMIT);

  // NAPOT installs and lookups sharing the P0 slot
  c_napot_over_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) fill_issue && fill_napot && intake_valid);
  c_look_due :
  cover property (@(posedge clk) disable iff (!rst_n) look_due && !fill_queue_empty);

  // Overlap of two set-associative entries, with the VPN of each rebuilt from its place
  function automatic logic [BSW_VPN_W-1:0] sa_vpn(input int b, input int r,
                                                  input logic [WAY_W-1:0] way);
    logic [BSW_L2E_W-1:0] e;
    e = way[BSW_L2E_W-1:0];
    sa_vpn = '0;
    sa_vpn[BSW_VPN_W-1:TAG_LSB] = way[BSW_L2E_W+:TAG_W];
    if (e[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K) begin
      for (int k = 0; k < ROW_W; k++) sa_vpn[(k<4)?k : k+1] = r[k];
      sa_vpn[4] = b[0];
    end else begin
      sa_vpn[ROW_W+4:5] = r[ROW_W-1:0];
      sa_vpn[4] = !b[0];
    end
  endfunction

  function automatic logic overlaps(
      input logic [BSW_VPN_W-1:0] vpn_a, input logic [BSW_L2E_W-1:0] a,
      input logic [BSW_VPN_W-1:0] vpn_b, input logic [BSW_L2E_W-1:0] b);
    logic [BSW_VPN_W-1:0] mask;
    mask = size_mask(a[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]) | size_mask(b[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]);
    overlaps = (((vpn_a ^ vpn_b) & ~mask) == '0) &&
        (a[BSW_L2E_VIRT_BIT] == b[BSW_L2E_VIRT_BIT]) &&
        (a[BSW_L2E_SPACE_LSB+:BSW_SPACE_W] == b[BSW_L2E_SPACE_LSB+:BSW_SPACE_W]) &&
        (a[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W] == b[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W]) &&
        (!a[BSW_L2E_VIRT_BIT] ||
         (a[BSW_L2E_VMID_LSB+:BSW_VMID_W] == b[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
        (a[BSW_L2E_G_BIT] || b[BSW_L2E_G_BIT] ||
         (a[BSW_L2E_ASID_LSB+:BSW_ASID_W] == b[BSW_L2E_ASID_LSB+:BSW_ASID_W]));
  endfunction

  // Keep the entry written last cycle
  logic written;
  logic written_bank;
  logic [ROW_W-1:0] written_row;
  logic [L2_WAYS-1:0] written_way;
  always_ff @(posedge clk) begin
    written <= rst_n && sa_write;
    written_bank <= sa_write_bank;
    written_row <= sa_write_row;
    written_way <= sa_write_way;
  end

  // A bank write wins over a clear of the same way in its cycle
  a_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      written |-> (sa_valid[(int'(written_bank)*L2_ROWS+int'(written_row))*L2_WAYS+:L2_WAYS] &
                   written_way) != '0)
  else $error("bsw_l2: way written at bank %0d row %0d is not valid", written_bank, written_row);

  // Compare it with every other valid entry
  always_ff @(posedge clk) begin
    if (rst_n && written) begin
      for (int v = 0; v < L2_WAYS; v++) begin
        if (written_way[v] && sa_valid[(int'(written_bank)*L2_ROWS+int'(written_row))*L2_WAYS+v]) begin
          logic [WAY_W-1:0] new_way;
          logic [BSW_VPN_W-1:0] new_vpn;
          new_way = shadow[written_bank][written_row][v*WAY_W+:WAY_W];
          new_vpn = sa_vpn(int'(written_bank), int'(written_row), new_way);
          for (int b = 0; b < 2; b++) begin
            for (int r = 0; r < L2_ROWS; r++) begin
              for (int w = 0; w < L2_WAYS; w++) begin
                if (sa_valid[(b*L2_ROWS+r)*L2_WAYS+w] &&
                    !(b == int'(written_bank) && r == int'(written_row) && w == v)) begin
                  logic [WAY_W-1:0] old_way;
                  old_way = shadow[b][r][w*WAY_W+:WAY_W];
                  a_sa_overlap :
                  assert (!overlaps(
                      new_vpn, new_way[BSW_L2E_W-1:0], sa_vpn(b, r, old_way), old_way[BSW_L2E_W-1:0]
                  ))
                  else
                    $error(
                        "bsw_l2: entry written at bank %0d row %0d way %0d overlaps bank %0d row %0d way %0d",
                        written_bank,
                        written_row,
                        v,
                        b,
                        r,
                        w
                    );
                end
              end
            end
          end
        end
      end
    end
  end

  // NAPOT installs next to 4 KiB fills of their range
  localparam ENTRIES = 2 * L2_ROWS * L2_WAYS;

  // Rebuild the entry of this cycle's bank write
  logic [WAY_W-1:0] write_entry;
  always_comb begin
    write_entry = '0;
    for (int w = 0; w < L2_WAYS; w++) begin
      if (sa_write_way[w]) write_entry = sa_write_data[w*WAY_W+:WAY_W];
    end
  end
  wire [BSW_L2E_W-1:0] write_key = write_entry[BSW_L2E_W-1:0];
  wire [BSW_VPN_W-1:0] write_vpn = sa_vpn(int'(sa_write_bank), int'(sa_write_row), write_entry);
  wire write_napot = sa_write && (write_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_64K);
  wire write_small = sa_write && (write_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K);

  // Keep the last write of each size and its age in cycles
  logic last_small_valid;
  logic [BSW_VPN_W-1:0] last_small_vpn;
  logic [BSW_L2E_W-1:0] last_small_key;
  logic [7:0] last_small_age;
  logic last_napot_valid;
  logic [BSW_VPN_W-1:0] last_napot_vpn;
  logic [BSW_L2E_W-1:0] last_napot_key;
  logic [7:0] last_napot_age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_small_valid <= 1'b0;
      last_small_age   <= '1;
      last_napot_valid <= 1'b0;
      last_napot_age   <= '1;
    end else begin
      if (write_small) begin
        last_small_valid <= 1'b1;
        last_small_age   <= 8'd1;
      end else if (last_small_age != '1) begin
        last_small_age <= last_small_age + 8'd1;
      end
      if (write_napot) begin
        last_napot_valid <= 1'b1;
        last_napot_age   <= 8'd1;
      end else if (last_napot_age != '1) begin
        last_napot_age <= last_napot_age + 8'd1;
      end
    end
  end
  always_ff @(posedge clk) begin
    if (write_small) begin
      last_small_vpn <= write_vpn;
      last_small_key <= write_key;
    end
    if (write_napot) begin
      last_napot_vpn <= write_vpn;
      last_napot_key <= write_key;
    end
  end

  // Report a meeting with the cycles from the install's P3 to the fill's, negative when the fill is first
  wire  fill_before = overlaps(write_vpn, write_key, last_small_vpn, last_small_key);
  wire  fill_after = overlaps(last_napot_vpn, last_napot_key, write_vpn, write_key);
  logic napot_meet;
  int   napot_meet_gap;
  always_comb begin
    napot_meet = 1'b0;
    napot_meet_gap = 0;
    if (write_napot && last_small_valid && (last_small_age != '1) && fill_before) begin
      napot_meet = 1'b1;
      napot_meet_gap = -int'(last_small_age);
    end
    if (write_small && last_napot_valid && (last_napot_age != '1) && fill_after) begin
      napot_meet = 1'b1;
      napot_meet_gap = int'(last_napot_age);
    end
  end

  c_napot_after_fill :
  cover property (@(posedge clk) disable iff (!rst_n) napot_meet && napot_meet_gap == -1);

  // Find the 4 KiB entries that an install's range clear removed without overlapping it
  logic install_last;
  logic [BSW_VPN_W-1:0] install_last_vpn;
  logic [BSW_L2E_W-1:0] install_last_key;
  logic [ENTRIES-1:0] valid_last;
  logic flash_last;
  always_ff @(posedge clk) begin
    install_last <= rst_n && write_napot;
    install_last_vpn <= write_vpn;
    install_last_key <= write_key;
    valid_last <= sa_valid;
    flash_last <= sa_flash;
  end

  logic range_collision;
  always_comb begin
    int e;
    logic [WAY_W-1:0] way;
    logic [BSW_VPN_W-1:0] vpn;
    logic small_gone;
    e = 0;
    way = '0;
    vpn = '0;
    small_gone = 1'b0;
    range_collision = 1'b0;
    for (int r = 0; r < L2_ROWS; r++) begin
      for (int w = 0; w < L2_WAYS; w++) begin
        e = (int'(install_last_vpn[4]) * L2_ROWS + r) * L2_WAYS + w;
        way = shadow[install_last_vpn[4]][r][w*WAY_W+:WAY_W];
        vpn = sa_vpn(int'(install_last_vpn[4]), r, way);
        small_gone = install_last && !flash_last && valid_last[e] && !sa_valid[e] &&
            (way[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K);
        if (small_gone && !overlaps(install_last_vpn, install_last_key, vpn, way[BSW_L2E_W-1:0]))
          range_collision = 1'b1;
      end
    end
  end

  // Count them for the tests
  int range_collisions;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) range_collisions <= 0;
    else if (range_collision) range_collisions <= range_collisions + 1;
  end

  c_napot_range_collision :
  cover property (@(posedge clk) disable iff (!rst_n) range_collision);

  /* verilator lint_on SYNCASYNCNET */

endmodule
