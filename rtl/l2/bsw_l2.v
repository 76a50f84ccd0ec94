// L2 TLB slice
`default_nettype none

module bsw_l2 #(
    parameter L2_ROWS = 64,
    parameter L2_WAYS = 8,
    parameter L2_CAM = 64,
    // Cluster size, read only by the bound checker
    parameter NUM_HARTS = 8,
    parameter NUM_WALK = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        miss_valid,
    output wire                        miss_ready,
    input  wire [      BSW_MISS_W-1:0] miss_msg,
    output wire                        fill_valid,
    input  wire                        fill_ready,
    output wire [      BSW_FILL_W-1:0] fill_msg,
    input  wire                        fence_valid,
    input  wire [      BSW_FMSG_W-1:0] fence_msg,
    output wire                        fence_ack,
    output wire                        sf_start_valid,
    output wire                        sf_finish_valid,
    output wire [      BSW_FMSG_W-1:0] sf_msg,
    output wire [       BSW_SEQ_W-1:0] sf_seq,
    output wire                        mshr_look_valid,
    output wire [      BSW_MISS_W-1:0] mshr_look_msg,
    output wire                        mshr_alloc_valid,
    input  wire                        mshr_alloc_ready,
    input  wire [BSW_MSHR_COUNT_W-1:0] mshr_free_count,
    input  wire                        mshr_fill_valid,
    output wire                        mshr_fill_ready,
    input  wire [      BSW_FILL_W-1:0] mshr_fill_msg,
    input  wire [      BSW_MISS_W-1:0] mshr_fill_miss,
    input  wire                        mshr_rsp_valid,
    output wire                        mshr_rsp_ready,
    input  wire [      BSW_FILL_W-1:0] mshr_rsp_msg,
    output wire                        cnt_l2_hit,
    output wire                        cnt_l2_miss,
    output wire                        l2_aged
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam ROW_W = $clog2(L2_ROWS);
  localparam FQ_W = BSW_FILL_W + BSW_MISS_W;
  localparam [1:0] RSP_NONE = 2'd0;
  localparam [1:0] RSP_ENTRY = 2'd1;
  localparam [1:0] RSP_FAULT = 2'd2;
  localparam [1:0] RSP_RETRY = 2'd3;

  // Entry key of a miss, or the new entry of a fill
  function automatic [BSW_L2E_W-1:0] make_key;
    input [BSW_MISS_W-1:0] miss;
    input [BSW_FILL_W-1:0] fill;
    input use_fill;
    begin
      make_key = {BSW_L2E_W{1'b0}};
      make_key[BSW_L2E_VIRT_BIT] = miss[BSW_MISS_VIRT_BIT];
      make_key[BSW_L2E_VMID_LSB+:BSW_VMID_W] = miss[BSW_MISS_VMID_LSB+:BSW_VMID_W];
      make_key[BSW_L2E_ASID_LSB+:BSW_ASID_W] = miss[BSW_MISS_ASID_LSB+:BSW_ASID_W];
      make_key[BSW_L2E_SPACE_LSB+:BSW_SPACE_W] = miss[BSW_MISS_SPACE_LSB+:BSW_SPACE_W];
      // A V=0 translation does not depend on hgatp, so its G-stage mode is left out of the tag
      make_key[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W] = {
        miss[BSW_MISS_VIRT_BIT] ? miss[BSW_MISS_S2_MODE_LSB+:BSW_MODE_W] : BSW_MODE_BARE,
        miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W]
      };
      if (use_fill) begin
        make_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] = fill[BSW_FILL_SIZE_LSB+:BSW_SIZE_W];
        make_key[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W] = fill[BSW_FILL_VS_SIZE_LSB+:BSW_SIZE_W];
        make_key[BSW_L2E_G_BIT] = fill[BSW_FILL_S1_G_BIT];
        make_key[BSW_L2E_PPN_LSB+:BSW_PPN_W] = fill[BSW_FILL_PPN_LSB+:BSW_PPN_W];
        make_key[BSW_L2E_PBMT_LSB+:BSW_PBMT_W] = fill[BSW_FILL_PBMT_LSB+:BSW_PBMT_W];
        make_key[BSW_L2E_S1_R_BIT] = fill[BSW_FILL_S1_R_BIT];
        make_key[BSW_L2E_S1_W_BIT] = fill[BSW_FILL_S1_W_BIT];
        make_key[BSW_L2E_S1_X_BIT] = fill[BSW_FILL_S1_X_BIT];
        make_key[BSW_L2E_S1_U_BIT] = fill[BSW_FILL_S1_U_BIT];
        make_key[BSW_L2E_S1_A_BIT] = fill[BSW_FILL_S1_A_BIT];
        make_key[BSW_L2E_S1_D_BIT] = fill[BSW_FILL_S1_D_BIT];
        make_key[BSW_L2E_S2_R_BIT] = fill[BSW_FILL_S2_R_BIT];
        make_key[BSW_L2E_S2_W_BIT] = fill[BSW_FILL_S2_W_BIT];
        make_key[BSW_L2E_S2_X_BIT] = fill[BSW_FILL_S2_X_BIT];
        make_key[BSW_L2E_S2_D_BIT] = fill[BSW_FILL_S2_D_BIT];
      end
    end
  endfunction

  // Index functions for the row interlock
  /* verilator lint_off UNUSEDSIGNAL */  // each takes a whole VPN and keeps its index bits
  function automatic [ROW_W:0] loc_4k;
    input [BSW_VPN_W-1:0] vpn;
    reg [BSW_VPN_W-2:0] vpn_no_bank;
    begin
      vpn_no_bank = {vpn[BSW_VPN_W-1:5], vpn[3:0]};
      loc_4k = {vpn[4], vpn_no_bank[ROW_W-1:0]};
    end
  endfunction

  function automatic [ROW_W:0] loc_napot;
    input [BSW_VPN_W-1:0] vpn;
    begin
      loc_napot = {!vpn[4], vpn[ROW_W+4:5]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [BSW_VPN_W-1:0] page_mask;
    input [BSW_SIZE_W-1:0] size;
    begin
      page_mask = {BSW_VPN_W{1'b0}};
      if (size >= BSW_SIZE_64K) page_mask[3:0] = 4'hf;
      if (size >= BSW_SIZE_2M) page_mask[8:4] = 5'h1f;
      if (size >= BSW_SIZE_1G) page_mask[17:9] = 9'h1ff;
      if (size >= BSW_SIZE_512G) page_mask[26:18] = 9'h1ff;
    end
  endfunction

  // Pipeline stage registers
  reg                   p1_valid;
  reg  [           2:0] p1_op;
  reg  [ BSW_VPN_W-1:0] p1_vpn;
  reg  [ BSW_L2E_W-1:0] p1_key;
  reg  [BSW_MISS_W-1:0] p1_miss;
  reg  [ BSW_SEQ_W-1:0] p1_seq;
  reg                   p1_counted;
  reg                   p1_parked;

  reg                   p2_valid;
  reg  [           2:0] p2_op;
  reg  [ BSW_VPN_W-1:0] p2_vpn;
  reg  [ BSW_L2E_W-1:0] p2_key;
  reg  [BSW_MISS_W-1:0] p2_miss;
  reg  [ BSW_SEQ_W-1:0] p2_stamp;
  reg                   p2_counted;
  reg                   p2_parked;
  reg                   p2_covered;

  reg                   p3_valid;
  reg  [           2:0] p3_op;
  reg  [ BSW_VPN_W-1:0] p3_vpn;
  reg  [BSW_MISS_W-1:0] p3_miss;
  reg  [ BSW_SEQ_W-1:0] p3_stamp;
  reg                   p3_counted;
  reg                   p3_parked;
  reg                   p3_covered;
  reg                   p3_retry;
  reg  [ BSW_SEQ_W-1:0] p3_started;
  reg                   p3_sa_hit;
  reg                   p3_cam_hit;
  reg  [ BSW_L2E_W-1:0] p3_sa_entry;
  reg  [ BSW_L2E_W-1:0] p3_cam_entry;

  // Fence sequencer
  wire                  fence_flash;
  wire                  fence_probe_req;
  wire                  fence_probe_grant;
  wire                  fence_probe_done;
  wire                  fence_busy;
  wire                  fill_covered_p1;
  wire                  look_retry_p2;
  wire [ BSW_SEQ_W-1:0] fence_started_seq;

  bsw_l2_fence u_fence (
      .clk              (clk),
      .rst_n            (rst_n),
      .fence_valid      (fence_valid),
      .fence_msg        (fence_msg),
      .fence_ack        (fence_ack),
      .sf_start_valid   (sf_start_valid),
      .sf_finish_valid  (sf_finish_valid),
      .sf_msg           (sf_msg),
      .sf_seq           (sf_seq),
      .fence_flash      (fence_flash),
      .fence_probe_req  (fence_probe_req),
      .fence_probe_grant(fence_probe_grant),
      .fence_probe_done (fence_probe_done),
      .fence_busy       (fence_busy),
      .fill_seq_p1      (p1_seq),
      .fill_vpn_p1      (p1_vpn),
      .fill_size_p1     (p1_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]),
      .fill_vs_size_p1  (p1_key[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W]),
      .fill_virt_p1     (p1_key[BSW_L2E_VIRT_BIT]),
      .fill_vmid_p1     (p1_key[BSW_L2E_VMID_LSB+:BSW_VMID_W]),
      .fill_asid_p1     (p1_key[BSW_L2E_ASID_LSB+:BSW_ASID_W]),
      .fill_g_p1        (p1_key[BSW_L2E_G_BIT]),
      .fill_covered_p1  (fill_covered_p1),
      .look_virt_p1     (p1_key[BSW_L2E_VIRT_BIT]),
      .look_vmid_p1     (p1_key[BSW_L2E_VMID_LSB+:BSW_VMID_W]),
      .look_asid_p1     (p1_key[BSW_L2E_ASID_LSB+:BSW_ASID_W]),
      .look_seq_p2      (p2_miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W]),
      .look_virt_p2     (p2_key[BSW_L2E_VIRT_BIT]),
      .look_vmid_p2     (p2_key[BSW_L2E_VMID_LSB+:BSW_VMID_W]),
      .look_asid_p2     (p2_key[BSW_L2E_ASID_LSB+:BSW_ASID_W]),
      .look_retry_p2    (look_retry_p2),
      .fence_started_seq(fence_started_seq)
  );

  // Fences that start while a fill is in P1 or P2
  wire start_cover_p1;
  wire start_cover_p2;

  bsw_l2_cover_entry u_start_cover_p1 (
      .cov_fence  (sf_msg),
      .cov_vpn    (p1_vpn),
      .cov_size   (p1_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]),
      .cov_vs_size(p1_key[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W]),
      .cov_virt   (p1_key[BSW_L2E_VIRT_BIT]),
      .cov_vmid   (p1_key[BSW_L2E_VMID_LSB+:BSW_VMID_W]),
      .cov_asid   (p1_key[BSW_L2E_ASID_LSB+:BSW_ASID_W]),
      .cov_g      (p1_key[BSW_L2E_G_BIT]),
      .cov_hit    (start_cover_p1)
  );

  bsw_l2_cover_entry u_start_cover_p2 (
      .cov_fence  (sf_msg),
      .cov_vpn    (p2_vpn),
      .cov_size   (p2_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]),
      .cov_vs_size(p2_key[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W]),
      .cov_virt   (p2_key[BSW_L2E_VIRT_BIT]),
      .cov_vmid   (p2_key[BSW_L2E_VMID_LSB+:BSW_VMID_W]),
      .cov_asid   (p2_key[BSW_L2E_ASID_LSB+:BSW_ASID_W]),
      .cov_g      (p2_key[BSW_L2E_G_BIT]),
      .cov_hit    (start_cover_p2)
  );

  // Fill queue from the MSHR
  wire            fq_empty;
  wire            fq_full;
  wire [FQ_W-1:0] fq_head;
  wire            fq_pop;
  wire [     1:0] fq_count;

  bsw_fifo #(
      .WIDTH(FQ_W),
      .DEPTH(BSW_L2_FILL_DEPTH)
  ) u_fill_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mshr_fill_valid && !fq_full),
      .push_data({mshr_fill_miss, mshr_fill_msg}),
      .full     (fq_full),
      .pop      (fq_pop),
      .pop_data (fq_head),
      .empty    (fq_empty),
      .count    (fq_count)
  );

  assign mshr_fill_ready = !fq_full;

  wire [BSW_FILL_W-1:0] fq_fill = fq_head[BSW_FILL_W-1:0];
  wire [BSW_MISS_W-1:0] fq_miss = fq_head[BSW_FILL_W+:BSW_MISS_W];
  wire [ BSW_VPN_W-1:0] fq_vpn = fq_miss[BSW_MISS_VPN_LSB+:BSW_VPN_W];
  wire [BSW_SIZE_W-1:0] fq_size = fq_fill[BSW_FILL_SIZE_LSB+:BSW_SIZE_W];
  wire                  fq_is_4k = (fq_size == BSW_SIZE_4K);
  wire                  fq_is_napot = (fq_size == BSW_SIZE_64K);
  wire                  fq_is_cam = !fq_is_4k && !fq_is_napot;

  // Miss intake
  wire                  intake_valid;
  wire [BSW_MISS_W-1:0] intake_msg;
  wire                  intake_aged;
  wire                  issue_new;

  bsw_l2_intake u_intake (
      .clk                (clk),
      .rst_n              (rst_n),
      .miss_valid         (miss_valid),
      .miss_ready         (miss_ready),
      .miss_msg           (miss_msg),
      .intake_take        (issue_new),
      .intake_finished_seq(sf_seq),
      .intake_valid       (intake_valid),
      .intake_msg         (intake_msg),
      .intake_aged        (intake_aged)
  );

  // Parked misses
  wire                  p3_early;
  wire                  park_push;
  wire                  park_pop;
  wire [           2:0] park_count;
  wire [BSW_MISS_W-1:0] park_head_msg;
  wire                  park_head_counted;
  wire                  park_head_ahead;
  wire                  park_head_early;
  wire                  park_aged;

  bsw_l2_park u_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .park_push        (park_push),
      .park_push_msg    (p3_miss),
      .park_push_counted(p3_counted || !p3_early),
      .park_push_ahead  (p3_early),
      .park_pop         (park_pop),
      .park_finished_seq(sf_seq),
      .park_count       (park_count),
      .park_head_msg    (park_head_msg),
      .park_head_counted(park_head_counted),
      .park_head_ahead  (park_head_ahead),
      .park_head_early  (park_head_early),
      .park_aged        (park_aged)
  );

  // Rows that fills in P1 to P3 will write
  wire [ROW_W:0] p1_write_loc = (p1_op == BSW_L2_OP_INSTALL) ? loc_napot(p1_vpn) : loc_4k(p1_vpn);
  wire [ROW_W:0] p2_write_loc = (p2_op == BSW_L2_OP_INSTALL) ? loc_napot(p2_vpn) : loc_4k(p2_vpn);
  wire [ROW_W:0] p3_write_loc = (p3_op == BSW_L2_OP_INSTALL) ? loc_napot(p3_vpn) : loc_4k(p3_vpn);
  wire p1_writes = p1_valid && (p1_op == BSW_L2_OP_FILL || p1_op == BSW_L2_OP_INSTALL);
  wire p2_writes = p2_valid && (p2_op == BSW_L2_OP_FILL || p2_op == BSW_L2_OP_INSTALL);
  wire p3_writes = p3_valid && (p3_op == BSW_L2_OP_FILL || p3_op == BSW_L2_OP_INSTALL);

  function automatic row_busy;
    input [BSW_VPN_W-1:0] vpn;
    input w1;
    input [ROW_W:0] l1;
    input w2;
    input [ROW_W:0] l2;
    input w3;
    input [ROW_W:0] l3;
    reg [ROW_W:0] a;
    reg [ROW_W:0] n;
    begin
      a = loc_4k(vpn);
      n = loc_napot(vpn);
      row_busy = (w1 && (l1 == a || l1 == n)) || (w2 && (l2 == a || l2 == n)) ||
          (w3 && (l3 == a || l3 == n));
    end
  endfunction

  // The RAM port is busy when the fill in P2 writes next cycle
  wire ram_bubble = p2_writes;
  wire cam_fill_busy = (p1_valid && p1_op == BSW_L2_OP_CAMFILL) ||
                       (p2_valid && p2_op == BSW_L2_OP_CAMFILL) ||
                       (p3_valid && p3_op == BSW_L2_OP_CAMFILL);

  wire [1:0] look_flight = {1'b0, p1_valid && p1_op == BSW_L2_OP_LOOK} +
                           {1'b0, p2_valid && p2_op == BSW_L2_OP_LOOK} +
                           {1'b0, p3_valid && p3_op == BSW_L2_OP_LOOK};
  wire [2:0] rsp_count;
  wire rsp_room = ({1'b0, rsp_count} + {2'b00, look_flight}) < BSW_L2_RSP_DEPTH;
  wire park_room = ({1'b0, park_count} + {2'b00, look_flight}) < BSW_L2_PARK_DEPTH;

  // P0 arbitration: fence probe, fill, parked, new
  wire fence_vpn_busy = row_busy(
      sf_msg[BSW_FMSG_VPN_LSB+:BSW_VPN_W],
      p1_writes,
      p1_write_loc,
      p2_writes,
      p2_write_loc,
      p3_writes,
      p3_write_loc
  );
  wire fq_vpn_busy = row_busy(
      fq_vpn, p1_writes, p1_write_loc, p2_writes, p2_write_loc, p3_writes, p3_write_loc
  );
  // A lookup waiting behind BSW_L2_FILL_RUN fills in a row gets the next slot
  reg [1:0] fill_run;
  wire look_due = (fill_run == BSW_L2_FILL_RUN);

  wire issue_probe = fence_probe_req && !ram_bubble && !fence_vpn_busy;
  wire issue_fill = !issue_probe && !look_due && !fq_empty && !fq_is_cam && !ram_bubble &&
                    !fq_vpn_busy;
  wire issue_cam_fill = !issue_probe && !look_due && !fq_empty && fq_is_cam && !cam_fill_busy;
  wire slot_taken = issue_probe || issue_fill || issue_cam_fill;
  // A parked miss waits for a free MSHR entry, or for the finished count to reach its own
  // Wake the head only for an entry that no parked miss in P1 to P3 will take. Two heads woken by one
  // entry would send the second back to the tail, behind any new miss that parked in between.
  wire [1:0] park_flight = {1'b0, p1_valid && p1_parked} + {1'b0, p2_valid && p2_parked} +
                           {1'b0, p3_valid && p3_parked};
  wire park_entry = (mshr_free_count > {{(BSW_MSHR_COUNT_W - 2) {1'b0}}, park_flight});
  wire park_wake = !park_head_early && (park_entry || park_head_ahead);
  wire park_ready = (park_count != 0) && park_wake;
  wire issue_park = !slot_taken && park_ready && !ram_bubble && rsp_room;
  wire new_ok = !slot_taken && !issue_park && !ram_bubble && rsp_room && park_room;
  wire look_waiting = rsp_room && ((intake_valid && park_room) || park_ready);

  assign issue_new = new_ok && intake_valid;
  assign fence_probe_grant = issue_probe;
  assign fq_pop = issue_fill || issue_cam_fill;
  assign park_pop = issue_park;

  // Count fills issued while a lookup waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_run <= 2'd0;
    end else if (issue_new || issue_park || !look_waiting) begin
      fill_run <= 2'd0;
    end else if (issue_fill || issue_cam_fill) begin
      fill_run <= fill_run + 2'd1;
    end
  end

  wire                  issue_any = slot_taken || issue_park || issue_new;
  reg  [           2:0] p0_op;
  reg  [ BSW_VPN_W-1:0] p0_vpn;
  reg  [ BSW_L2E_W-1:0] p0_key;
  reg  [BSW_MISS_W-1:0] p0_miss;
  reg  [ BSW_SEQ_W-1:0] p0_seq;

  always @(*) begin
    p0_op   = BSW_L2_OP_LOOK;
    p0_vpn  = intake_msg[BSW_MISS_VPN_LSB+:BSW_VPN_W];
    p0_key  = make_key(intake_msg, fq_fill, 1'b0);
    p0_miss = intake_msg;
    p0_seq  = fq_fill[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
    if (issue_probe) begin
      p0_op  = BSW_L2_OP_PROBE;
      p0_vpn = sf_msg[BSW_FMSG_VPN_LSB+:BSW_VPN_W];
    end else if (issue_fill || issue_cam_fill) begin
      p0_op = issue_cam_fill ? BSW_L2_OP_CAMFILL : fq_is_napot ? BSW_L2_OP_INSTALL : BSW_L2_OP_FILL;
      p0_vpn = fq_vpn;
      p0_key = make_key(fq_miss, fq_fill, 1'b1);
      p0_miss = fq_miss;
    end else if (issue_park) begin
      p0_vpn  = park_head_msg[BSW_MISS_VPN_LSB+:BSW_VPN_W];
      p0_key  = make_key(park_head_msg, fq_fill, 1'b0);
      p0_miss = park_head_msg;
    end
  end

  // P0 to P1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p1_op    <= BSW_L2_OP_LOOK;
      p1_counted <= 1'b0;
      p1_parked <= 1'b0;
    end else begin
      p1_valid <= issue_any;
      p1_op    <= p0_op;
      p1_counted <= issue_park && park_head_counted;
      p1_parked <= issue_park;
    end
  end

  always @(posedge clk) begin
    p1_vpn  <= p0_vpn;
    p1_key  <= p0_key;
    p1_miss <= p0_miss;
    p1_seq  <= p0_seq;
  end

  // P1: RAM read and CAM compare
  wire sa_read_p1 = p1_valid && (p1_op != BSW_L2_OP_CAMFILL);
  wire cam_hit_p2;
  wire [BSW_L2E_W-1:0] cam_entry_p2;
  wire [L2_CAM-1:0] cam_hits_p2;
  wire cam_commit_p3;

  bsw_l2_cam #(
      .L2_CAM(L2_CAM)
  ) u_cam (
      .clk          (clk),
      .rst_n        (rst_n),
      .cam_valid_p1 (p1_valid),
      .cam_op_p1    (p1_op),
      .cam_vpn_p1   (p1_vpn),
      .cam_key_p1   (p1_key),
      .cam_hit_p2   (cam_hit_p2),
      .cam_entry_p2 (cam_entry_p2),
      .cam_hits_p2  (cam_hits_p2),
      .cam_commit_p3(cam_commit_p3),
      .cam_flash    (fence_flash),
      .cam_fence    (sf_msg)
  );

  wire p1_fill_op = p1_op == BSW_L2_OP_FILL || p1_op == BSW_L2_OP_INSTALL ||
                    p1_op == BSW_L2_OP_CAMFILL;

  // Send the lookup to the MSHR a stage early, for its boundary register and P2 compare
  assign mshr_look_valid = p1_valid && (p1_op == BSW_L2_OP_LOOK);
  assign mshr_look_msg   = p1_miss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid   <= 1'b0;
      p2_op      <= BSW_L2_OP_LOOK;
      p2_counted <= 1'b0;
      p2_parked  <= 1'b0;
      p2_covered <= 1'b0;
    end else begin
      p2_valid   <= p1_valid;
      p2_op      <= p1_op;
      p2_counted <= p1_counted;
      p2_parked  <= p1_parked;
      p2_covered <= p1_fill_op && (fill_covered_p1 || (sf_start_valid && start_cover_p1));
    end
  end

  // The finished count is sampled no later than the entry flops are read
  always @(posedge clk) begin
    p2_vpn   <= p1_vpn;
    p2_key   <= p1_key;
    p2_miss  <= p1_miss;
    p2_stamp <= sf_seq;
  end

  // P2: tag compare, way select and MSHR compare
  wire sa_hit_p2;
  wire [BSW_L2E_W-1:0] sa_entry_p2;
  wire [2*L2_WAYS-1:0] sa_hits_p2;
  wire sa_commit_p3;

  bsw_l2_sa #(
      .L2_ROWS(L2_ROWS),
      .L2_WAYS(L2_WAYS)
  ) u_sa (
      .clk         (clk),
      .rst_n       (rst_n),
      .sa_read_p1  (sa_read_p1),
      .sa_vpn_p1   (p1_vpn),
      .sa_valid_p2 (p2_valid),
      .sa_op_p2    (p2_op),
      .sa_vpn_p2   (p2_vpn),
      .sa_key_p2   (p2_key),
      .sa_fence    (sf_msg),
      .sa_hit_p2   (sa_hit_p2),
      .sa_entry_p2 (sa_entry_p2),
      .sa_hits_p2  (sa_hits_p2),
      .sa_commit_p3(sa_commit_p3),
      .sa_flash    (fence_flash)
  );

  wire p2_look = p2_valid && (p2_op == BSW_L2_OP_LOOK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid   <= 1'b0;
      p3_op      <= BSW_L2_OP_LOOK;
      p3_counted <= 1'b0;
      p3_parked  <= 1'b0;
      p3_covered <= 1'b0;
      p3_retry   <= 1'b0;
      p3_sa_hit  <= 1'b0;
      p3_cam_hit <= 1'b0;
    end else begin
      p3_valid   <= p2_valid;
      p3_op      <= p2_op;
      p3_counted <= p2_counted;
      p3_parked  <= p2_parked;
      p3_covered <= p2_covered || (sf_start_valid && start_cover_p2);
      p3_retry   <= p2_look && look_retry_p2;
      p3_sa_hit  <= sa_hit_p2;
      p3_cam_hit <= p2_look && cam_hit_p2;
    end
  end

  always @(posedge clk) begin
    p3_vpn       <= p2_vpn;
    p3_miss      <= p2_miss;
    p3_stamp     <= p2_stamp;
    p3_started   <= fence_started_seq;
    p3_sa_entry  <= sa_entry_p2;
    p3_cam_entry <= cam_entry_p2;
  end

  // P3: qualify the hit through the shared check
  wire [BSW_L2E_W-1:0] hit_entry = p3_sa_hit ? p3_sa_entry : p3_cam_entry;
  wire hit_any = p3_sa_hit || p3_cam_hit;
  wire p3_virt = p3_miss[BSW_MISS_VIRT_BIT];
  wire [1:0] p3_acc = p3_miss[BSW_MISS_ACC_LSB+:BSW_ACC_W];
  wire chk_s1_deny;
  wire chk_s2_deny;
  wire chk_s1_update;
  wire chk_s2_update;
  wire chk_qualify;
  wire [4:0] chk_cause_page;
  wire [4:0] chk_cause_guest;
  wire [4:0] chk_cause_access;

  bsw_chk u_chk (
      .chk_acc         (p3_acc),
      .chk_priv        (p3_miss[BSW_MISS_PRIV_LSB+:BSW_PRIV_W]),
      .chk_virt        (p3_virt),
      .chk_sum         (p3_miss[BSW_MISS_SUM_BIT]),
      .chk_mxr         (p3_miss[BSW_MISS_MXR_BIT]),
      .chk_vsum        (p3_miss[BSW_MISS_VSUM_BIT]),
      .chk_vmxr        (p3_miss[BSW_MISS_VMXR_BIT]),
      .chk_hlvx        (p3_miss[BSW_MISS_HLVX_BIT]),
      .chk_s1_on       (p3_miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE),
      .chk_s2_on       (p3_virt && (p3_miss[BSW_MISS_S2_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE)),
      .chk_s1_adue     (p3_miss[BSW_MISS_S1_ADUE_BIT]),
      .chk_s2_adue     (p3_miss[BSW_MISS_S2_ADUE_BIT]),
      .chk_s1_r        (hit_entry[BSW_L2E_S1_R_BIT]),
      .chk_s1_w        (hit_entry[BSW_L2E_S1_W_BIT]),
      .chk_s1_x        (hit_entry[BSW_L2E_S1_X_BIT]),
      .chk_s1_u        (hit_entry[BSW_L2E_S1_U_BIT]),
      .chk_s1_a        (hit_entry[BSW_L2E_S1_A_BIT]),
      .chk_s1_d        (hit_entry[BSW_L2E_S1_D_BIT]),
      .chk_s2_r        (hit_entry[BSW_L2E_S2_R_BIT]),
      .chk_s2_w        (hit_entry[BSW_L2E_S2_W_BIT]),
      .chk_s2_x        (hit_entry[BSW_L2E_S2_X_BIT]),
      .chk_s2_u        (1'b1),
      .chk_s2_a        (1'b1),
      .chk_s2_d        (hit_entry[BSW_L2E_S2_D_BIT]),
      .chk_s1_deny     (chk_s1_deny),
      .chk_s2_deny     (chk_s2_deny),
      .chk_s1_update   (chk_s1_update),
      .chk_s2_update   (chk_s2_update),
      .chk_qualify     (chk_qualify),
      .chk_cause_page  (chk_cause_page),
      .chk_cause_guest (chk_cause_guest),
      .chk_cause_access(chk_cause_access)
  );

  // Decide the lookup outcome
  wire p3_look = p3_valid && (p3_op == BSW_L2_OP_LOOK);
  wire hit_fault = hit_any && chk_s1_deny;
  wire hit_serve = hit_any && chk_qualify;
  // A miss stamped ahead of the finished count waits, so no answer predates a fence its L1 applied
  wire [BSW_SEQ_W-1:0] p3_lead = p3_miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W] - p3_stamp;
  assign p3_early = p3_look && (p3_lead != 0) && !p3_lead[BSW_SEQ_W-1];
  wire to_walk = p3_look && !p3_early && !hit_fault && !hit_serve && !p3_retry;

  // Give free MSHR entries to parked misses first
  // A new miss that needs a walk parks behind any miss that is parked or on its way back from the
  // park buffer. Otherwise a new miss already in P1 or P2 takes the entry that woke the parked
  // one, which goes back to the tail, and under steady traffic it can lose every time.
  wire park_older = (park_count != 3'd0) || (p1_valid && p1_parked) || (p2_valid && p2_parked);
  wire alloc_turn = mshr_alloc_ready && (p3_parked || !park_older);
  reg [1:0] rsp_kind;
  always @(*) begin
    rsp_kind = RSP_NONE;
    if (p3_look && !p3_early) begin
      if (hit_fault) rsp_kind = RSP_FAULT;
      else if (hit_serve) rsp_kind = RSP_ENTRY;
      else if (p3_retry) rsp_kind = RSP_RETRY;
    end
  end

  assign mshr_alloc_valid = to_walk && alloc_turn;
  assign park_push = p3_early || (to_walk && !alloc_turn);
  assign cnt_l2_hit = p3_look && !p3_early && !p3_counted && (hit_fault || hit_serve);
  assign cnt_l2_miss = p3_look && !p3_early && !p3_counted && !hit_fault && !hit_serve;

  // Build the answer, with the PPN of the requested 4 KiB page
  wire [BSW_VPN_W-1:0] hit_mask = page_mask(hit_entry[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]);
  wire [BSW_PPN_W-1:0] hit_ppn = (hit_entry[BSW_L2E_PPN_LSB+:BSW_PPN_W] &
                                  ~{{(BSW_PPN_W - BSW_VPN_W) {1'b0}}, hit_mask}) |
                                 {{(BSW_PPN_W - BSW_VPN_W) {1'b0}}, p3_vpn & hit_mask};
  reg [BSW_FILL_W-1:0] rsp_msg;
  always @(*) begin
    rsp_msg = {BSW_FILL_W{1'b0}};
    rsp_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W] = p3_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W];
    rsp_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] = (rsp_kind == RSP_RETRY) ? p3_started : p3_stamp;
    case (rsp_kind)
      RSP_FAULT: begin
        rsp_msg[BSW_FILL_KIND_LSB+:2] = BSW_FILL_FAULT;
        rsp_msg[BSW_FILL_CAUSE_LSB+:BSW_CAUSE_W] = chk_cause_page;
      end
      RSP_RETRY: begin
        rsp_msg[BSW_FILL_KIND_LSB+:2] = BSW_FILL_RETRY;
      end
      default: begin
        rsp_msg[BSW_FILL_KIND_LSB+:2] = BSW_FILL_ENTRY;
        rsp_msg[BSW_FILL_SIZE_LSB+:BSW_SIZE_W] = hit_entry[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
        rsp_msg[BSW_FILL_VS_SIZE_LSB+:BSW_SIZE_W] = hit_entry[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W];
        rsp_msg[BSW_FILL_PPN_LSB+:BSW_PPN_W] = hit_ppn;
        rsp_msg[BSW_FILL_PBMT_LSB+:BSW_PBMT_W] = hit_entry[BSW_L2E_PBMT_LSB+:BSW_PBMT_W];
        rsp_msg[BSW_FILL_S1_R_BIT] = hit_entry[BSW_L2E_S1_R_BIT];
        rsp_msg[BSW_FILL_S1_W_BIT] = hit_entry[BSW_L2E_S1_W_BIT];
        rsp_msg[BSW_FILL_S1_X_BIT] = hit_entry[BSW_L2E_S1_X_BIT];
        rsp_msg[BSW_FILL_S1_U_BIT] = hit_entry[BSW_L2E_S1_U_BIT];
        rsp_msg[BSW_FILL_S1_G_BIT] = hit_entry[BSW_L2E_G_BIT];
        rsp_msg[BSW_FILL_S1_A_BIT] = hit_entry[BSW_L2E_S1_A_BIT];
        rsp_msg[BSW_FILL_S1_D_BIT] = hit_entry[BSW_L2E_S1_D_BIT];
        rsp_msg[BSW_FILL_S2_R_BIT] = hit_entry[BSW_L2E_S2_R_BIT];
        rsp_msg[BSW_FILL_S2_W_BIT] = hit_entry[BSW_L2E_S2_W_BIT];
        rsp_msg[BSW_FILL_S2_X_BIT] = hit_entry[BSW_L2E_S2_X_BIT];
        rsp_msg[BSW_FILL_S2_D_BIT] = hit_entry[BSW_L2E_S2_D_BIT];
      end
    endcase
  end

  // Install fills that pass rule 2
  wire p3_fill = p3_valid && (p3_op == BSW_L2_OP_FILL);
  wire p3_install = p3_valid && (p3_op == BSW_L2_OP_INSTALL);
  wire p3_cam_fill = p3_valid && (p3_op == BSW_L2_OP_CAMFILL);
  wire p3_clears = p3_valid && (p3_op == BSW_L2_OP_PROBE);

  assign sa_commit_p3 = p3_clears || (p3_install && !p3_covered) || (p3_fill && !p3_covered);
  assign cam_commit_p3 = p3_cam_fill && !p3_covered;
  assign fence_probe_done = p3_valid && (p3_op == BSW_L2_OP_PROBE);

  // Responses
  wire rsp_aged;

  bsw_l2_rsp u_rsp (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsp_push        (rsp_kind != RSP_NONE),
      .rsp_push_msg    (rsp_msg),
      .rsp_count       (rsp_count),
      .mshr_rsp_valid  (mshr_rsp_valid),
      .mshr_rsp_ready  (mshr_rsp_ready),
      .mshr_rsp_msg    (mshr_rsp_msg),
      .fill_valid      (fill_valid),
      .fill_ready      (fill_ready),
      .fill_msg        (fill_msg),
      .rsp_finished_seq(sf_seq),
      .rsp_aged        (rsp_aged)
  );

  // Report aged state to the shootdown unit from a flop
  reg l2_aged_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) l2_aged_q <= 1'b0;
    else l2_aged_q <= intake_aged || park_aged || rsp_aged;
  end

  assign l2_aged = l2_aged_q;

  /* verilator lint_off UNUSEDSIGNAL */  // fields the slice does not use
  wire unused_signals = &{1'b0, fq_count, fence_busy, cam_hits_p2, sa_hits_p2, chk_s2_deny,
                          chk_s1_update, chk_s2_update, chk_cause_guest, chk_cause_access};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

`default_nettype wire
