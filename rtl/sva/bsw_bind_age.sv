// Stamp age checker bindings

// L1 miss slots until their answer, replay entries, miss register and fill buffers
bind bsw_l1_slots bsw_age_sva #(
    .NUM  (BSW_L1_SLOTS),
    .PLACE("L1 slot")
) u_age_slot_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fc_count),
    .age_valid(sl_busy),
    .age_msg  ({sl_seq[3], sl_seq[2], sl_seq[1], sl_seq[0]})
);

bind bsw_l1_slots bsw_age_sva #(
    .NUM  (BSW_L1_REPLAY),
    .PLACE("L1 replay entry")
) u_age_replay_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fc_count),
    .age_valid(rp_valid),
    .age_msg  ({rp_seq[1], rp_seq[0]})
);

bind bsw_l1_slots bsw_age_sva #(
    .PLACE  ("L1 miss register"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB)
) u_age_miss_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fc_count),
    .age_valid(mo_valid_q),
    .age_msg  (mo_msg_q)
);

bind bsw_l1_slots bsw_age_sva #(
    .NUM    (BSW_L1_SLOTS),
    .PLACE  ("L1 fill buffer"),
    .MSG_W  (BSW_FILL_W),
    .SEQ_LSB(BSW_FILL_SEQ_LSB)
) u_age_fill_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fc_count),
    .age_valid(fb_valid),
    .age_msg  ({fb_msg[3], fb_msg[2], fb_msg[1], fb_msg[0]})
);

bind bsw_l1_slots bsw_age_sva #(
    .PLACE  ("L1 arriving fill"),
    .MSG_W  (BSW_FILL_W),
    .SEQ_LSB(BSW_FILL_SEQ_LSB)
) u_age_arrive_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fc_count),
    .age_valid(fill_valid),
    .age_msg  (fill_msg)
);

// Network: misses presented by the L1s, skid registers, slice buffers and fill buffers
bind bsw_net bsw_age_sva #(
    .NUM    (NUM_L1),
    .PLACE  ("presented miss"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB)
) u_age_l1_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fence_next_seq - 1'b1),
    .age_valid(l1_miss_valid),
    .age_msg  (l1_miss_msg)
);

bind bsw_net bsw_age_sva #(
    .NUM    (NUM_L1),
    .PLACE  ("skid miss"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB)
) u_age_skid_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fence_next_seq - 1'b1),
    .age_valid(net_skid_valid_q),
    .age_msg  (net_skid_msg_q)
);

bind bsw_net bsw_age_sva #(
    .NUM    (NUM_SLICES),
    .PLACE  ("slice buffer miss"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB)
) u_age_buf_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fence_next_seq - 1'b1),
    .age_valid(sl_miss_valid),
    .age_msg  (sl_miss_msg)
);

bind bsw_net bsw_age_net_sva #(
    .NUM_SLICES(NUM_SLICES)
) u_age_tail_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fence_next_seq - 1'b1)
);

// MSHR result being answered and its answer register
bind bsw_mshr bsw_age_sva #(
    .PLACE  ("MSHR result"),
    .MSG_W  (BSW_FILL_W),
    .SEQ_LSB(BSW_FILL_SEQ_LSB)
) u_age_result_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(sf_seq),
    .age_valid(eng_busy),
    .age_msg  (eng_result)
);

bind bsw_mshr bsw_age_sva #(
    .PLACE  ("MSHR answer"),
    .MSG_W  (BSW_FILL_W),
    .SEQ_LSB(BSW_FILL_SEQ_LSB)
) u_age_answer_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(sf_seq),
    .age_valid(out_valid),
    .age_msg  (out_msg)
);

// Walk engines
bind bsw_walk bsw_age_sva #(
    .NUM    (NUM_WALK),
    .PLACE  ("walk engine"),
    .MSG_W  (BSW_WRSP_W),
    .SEQ_LSB(BSW_WRSP_FILL_LSB + BSW_FILL_SEQ_LSB)
) u_age_engine_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(sf_seq),
    .age_valid(~eng_idle),
    .age_msg  (eng_rsp_msg)
);

// Walk result waiting in the output register
bind bsw_walk bsw_age_sva #(
    .PLACE  ("walk output register"),
    .MSG_W  (BSW_WRSP_W),
    .SEQ_LSB(BSW_WRSP_FILL_LSB + BSW_FILL_SEQ_LSB)
) u_age_output_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(sf_seq),
    .age_valid(rsp_valid_q),
    .age_msg  (rsp_msg_q)
);

// Every parked miss
bind bsw_l2_park bsw_age_ring_sva #(
    .NUM    (BSW_L2_PARK_DEPTH),
    .PLACE  ("park buffer entry"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB),
    .PTR_W  (PARK_IDX_W),
    .FILL_W (PARK_IDX_W + 1)
) u_age_park_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(park_finished_seq),
    .ring_head(park_head),
    .ring_fill(park_fill),
    .ring_msg (park_msg)
);

// Every miss in the L2 intake buffer
bind bsw_l2_intake bsw_age_ring_sva #(
    .NUM    (BSW_L2_INTAKE_DEPTH),
    .PLACE  ("L2 intake buffer entry"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB),
    .PTR_W  (INTAKE_IDX_W),
    .FILL_W (INTAKE_IDX_W + 1)
) u_age_intake_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(intake_finished_seq),
    .ring_head(intake_head),
    .ring_fill(intake_fill),
    .ring_msg (intake_buf)
);

// Every answer in the L2 response queue
// Only the head reports an aged stamp, and no tighter figure bounds the answers behind it, so they
// are held to the same window as the head.
bind bsw_l2_rsp bsw_age_ring_sva #(
    .NUM    (BSW_L2_RSP_DEPTH),
    .PLACE  ("L2 response queue entry"),
    .MSG_W  (BSW_FILL_W),
    .SEQ_LSB(BSW_FILL_SEQ_LSB),
    .PTR_W  ($clog2(BSW_L2_RSP_DEPTH)),
    .FILL_W ($clog2(BSW_L2_RSP_DEPTH + 1))
) u_age_queue_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(rsp_finished_seq),
    .ring_head(u_queue.fifo_rd_ptr),
    .ring_fill(u_queue.fifo_count),
    .ring_msg (u_queue.fifo_mem)
);

// L2 response output register
bind bsw_l2_rsp bsw_age_sva #(
    .PLACE  ("L2 response register"),
    .MSG_W  (BSW_FILL_W),
    .SEQ_LSB(BSW_FILL_SEQ_LSB)
) u_age_out_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(rsp_finished_seq),
    .age_valid(out_valid),
    .age_msg  (out_msg)
);
