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

// Network: misses presented by the L1s, skid registers and slice buffer heads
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

// Park buffer head, where a parked miss is compared with the finished count
bind bsw_l2_park bsw_age_sva #(
    .PLACE  ("park buffer head"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB)
) u_age_park_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(park_finished_seq),
    .age_valid(park_fill != 0),
    .age_msg  (park_head_msg)
);
