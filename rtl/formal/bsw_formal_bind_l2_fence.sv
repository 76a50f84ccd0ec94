// Slice fence sequencer formal check binding
`default_nettype none

bind bsw_l2_fence bsw_formal_l2_fence u_formal_l2_fence (
    .clk            (clk),
    .rst_n          (rst_n),
    .fence_valid    (fence_valid),
    .fence_msg      (fence_msg),
    .fence_ack      (fence_ack),
    .sf_start_valid (sf_start_valid),
    .sf_finish_valid(sf_finish_valid),
    .sf_msg         (sf_msg),
    .sf_seq         (sf_seq),
    .fence_busy     (fence_busy),
    .fence_started  (fence_started),
    .fence_cur      (fence_cur),
    .queue_full     (queue_full),
    .queue_count    (queue_count),
    .queue_read     (u_queue.fifo_rd_ptr),
    .queue_write    (u_queue.fifo_wr_ptr),
    .queue_entry_0  (u_queue.fifo_mem[0]),
    .queue_entry_1  (u_queue.fifo_mem[1]),
    .queue_entry_2  (u_queue.fifo_mem[2]),
    .queue_entry_3  (u_queue.fifo_mem[3])
);

`default_nettype wire
