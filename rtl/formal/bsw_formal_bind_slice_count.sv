// Slice fence number formal check binding
`default_nettype none

bind bsw_slice bsw_formal_slice_count u_formal_slice_count (
    .clk            (clk),
    .rst_n          (rst_n),
    .fence_valid    (fence_valid),
    .fence_msg      (fence_msg),
    .fence_ack      (fence_ack),
    .aged           (aged),
    .ac_hold        (ac_hold),
    .ac_issued      (ac_issued),
    .ac_waiting     (ac_waiting),
`ifdef BSW_SLICE_NET_CONTRACT
    .net_fence_seq  (u_formal_slice_once.net_fence_seq),
`endif
    .sf_seq         (sf_seq),
    .seq_state      (u_l2.u_fence.fence_state),
    .seq_started    (u_l2.u_fence.fence_started),
    .seq_cur        (u_l2.u_fence.fence_cur),
    .seq_queue_count(u_l2.u_fence.u_queue.fifo_count),
    .seq_queue_read (u_l2.u_fence.u_queue.fifo_rd_ptr),
    .seq_queue_write(u_l2.u_fence.u_queue.fifo_wr_ptr),
    .seq_queue_msg  ({
      u_l2.u_fence.u_queue.fifo_mem[3],
      u_l2.u_fence.u_queue.fifo_mem[2],
      u_l2.u_fence.u_queue.fifo_mem[1],
      u_l2.u_fence.u_queue.fifo_mem[0]
    }),
    .walk_finish_q  (u_walk.sf_finish_q),
    .walk_fence_q   (u_walk.sf_msg_q),
    .engine_idle    (u_walk.eng_idle[0]),
    .engine_stamp   (u_walk.g_engine[0].u_engine.eng_stamp),
    .engine_msg     (u_walk.eng_rsp_msg[BSW_WRSP_W-1:0]),
    .walk_out_valid (u_walk.rsp_valid_q),
    .walk_out_msg   (u_walk.rsp_msg_q),
    .mshr_eng_busy  (u_mshr.eng_busy),
    .mshr_eng_result(u_mshr.eng_result),
    .mshr_out_valid (u_mshr.out_valid),
    .mshr_out_msg   (u_mshr.out_msg),
    .p2_valid       (u_l2.p2_valid),
    .p2_stamp       (u_l2.p2_stamp),
    .p3_valid       (u_l2.p3_valid),
    .p3_stamp       (u_l2.p3_stamp),
    .p3_started     (u_l2.p3_started),
    .look_flight    (u_l2.look_flight),
    .queue_push     (u_l2.u_rsp.queue_push),
    .queue_read     (u_l2.u_rsp.u_queue.fifo_rd_ptr),
    .queue_write    (u_l2.u_rsp.u_queue.fifo_wr_ptr),
    .queue_count    (u_l2.u_rsp.u_queue.fifo_count),
    .queue_msg      ({
      u_l2.u_rsp.u_queue.fifo_mem[5],
      u_l2.u_rsp.u_queue.fifo_mem[4],
      u_l2.u_rsp.u_queue.fifo_mem[3],
      u_l2.u_rsp.u_queue.fifo_mem[2],
      u_l2.u_rsp.u_queue.fifo_mem[1],
      u_l2.u_rsp.u_queue.fifo_mem[0]
    }),
    .rsp_out_valid  (fill_valid),
    .rsp_out_msg    (fill_msg)
);

`default_nettype wire
