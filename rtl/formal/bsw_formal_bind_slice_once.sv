// Slice exactly-once formal check binding
`default_nettype none

bind bsw_slice bsw_formal_slice_once #(
    .NUM_L1     (2 * NUM_HARTS),
    .NUM_SLICES (2),
    .SLICE_INDEX(SLICE_INDEX)
) u_formal_slice_once (
    .clk(clk),
    .rst_n(rst_n),
    .miss_valid(miss_valid),
    .miss_ready(miss_ready),
    .miss_msg(miss_msg),
    .fill_valid(fill_valid),
    .fill_ready(fill_ready),
    .fill_msg(fill_msg),
    .fence_valid(fence_valid),
    .fence_msg(fence_msg),
    .fence_ack(fence_ack),
    .aged(aged),
    .ac_hold(ac_hold),
    .ac_issued(ac_issued),
    .ac_waiting(ac_waiting),
    .l2_watch_id(u_l2.u_formal_slice_l2.watch_id),
    .mshr_watch_id(u_mshr.u_formal_slice_mshr.watch_id),
    .l2_watch_in_mshr(u_l2.u_formal_slice_l2.watch_in_mshr),
    .mshr_watch_open(u_mshr.u_formal_slice_mshr.watch_open),
    .mshr_walk_open(u_mshr.u_formal_slice_mshr.walk_open),
    .walk_open(u_walk.u_formal_slice_walk.walk_open),
    .place_id({
      u_l2.p1_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_l2.p2_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_l2.p3_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_intake.intake_buf[1][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_intake.intake_buf[0][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_park.park_msg[3][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_park.park_msg[2][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_park.park_msg[1][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_park.park_msg[0][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_rsp.u_queue.fifo_mem[5][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_rsp.u_queue.fifo_mem[4][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_rsp.u_queue.fifo_mem[3][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_rsp.u_queue.fifo_mem[2][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_rsp.u_queue.fifo_mem[1][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_l2.u_rsp.u_queue.fifo_mem[0][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      fill_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_mshr.ent_miss[0][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_mshr.ent_miss[1][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_mshr.out_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W]
    }),
    .place_used({
      u_l2.p1_valid && (u_l2.p1_op == 3'd0),
      u_l2.p2_valid && (u_l2.p2_op == 3'd0),
      u_l2.p3_look,
      u_l2.u_formal_slice_l2.intake_slot_used,
      u_l2.u_formal_slice_l2.park_slot_used,
      u_l2.u_formal_slice_l2.queue_slot_used,
      fill_valid,
      u_mshr.ent_state[0] != 3'd0,
      u_mshr.ent_state[1] != 3'd0,
      u_mshr.out_valid
    }),
    .place_stamp({
      u_l2.p1_miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W],
      u_l2.p2_miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W],
      u_l2.p3_miss[BSW_MISS_SEQ_LSB+:BSW_SEQ_W],
      u_l2.u_intake.intake_buf[1][BSW_MISS_SEQ_LSB+:BSW_SEQ_W],
      u_l2.u_intake.intake_buf[0][BSW_MISS_SEQ_LSB+:BSW_SEQ_W],
      u_l2.u_park.park_msg[3][BSW_MISS_SEQ_LSB+:BSW_SEQ_W],
      u_l2.u_park.park_msg[2][BSW_MISS_SEQ_LSB+:BSW_SEQ_W],
      u_l2.u_park.park_msg[1][BSW_MISS_SEQ_LSB+:BSW_SEQ_W],
      u_l2.u_park.park_msg[0][BSW_MISS_SEQ_LSB+:BSW_SEQ_W]
    }),
    .seq_state(u_l2.u_fence.fence_state),
    .seq_queue_count(u_l2.u_fence.u_queue.fifo_count),
    .seq_queue_rd(u_l2.u_fence.u_queue.fifo_rd_ptr),
    .seq_queue_wr(u_l2.u_fence.u_queue.fifo_wr_ptr),
    .seq_ack(u_l2.u_fence.fence_ack_q)
);

`default_nettype wire
