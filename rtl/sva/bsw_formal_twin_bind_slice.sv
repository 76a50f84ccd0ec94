// Slice exactly-once twin bindings
`default_nettype none

bind bsw_l2 bsw_formal_twin_slice_l2 u_twin_slice_l2 (
    .clk(clk),
    .rst_n(rst_n),
    .miss_valid(miss_valid),
    .miss_ready(miss_ready),
    .miss_id(miss_msg[BSW_MISS_ID_LSB+:BSW_MISS_ID_W]),
    .fill_valid(fill_valid),
    .fill_ready(fill_ready),
    .fill_id(fill_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W]),
    .p1_look(p1_valid && (p1_op == BSW_L2_OP_LOOK)),
    .p1_id(p1_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W]),
    .p2_look(p2_valid && (p2_op == BSW_L2_OP_LOOK)),
    .p2_id(p2_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W]),
    .p3_look(p3_look),
    .p3_id(p3_miss[BSW_MISS_ID_LSB+:BSW_MISS_ID_W]),
    .mshr_alloc_valid(mshr_alloc_valid),
    .mshr_alloc_ready(mshr_alloc_ready),
    .mshr_rsp_valid(mshr_rsp_valid),
    .mshr_rsp_ready(mshr_rsp_ready),
    .mshr_rsp_id(mshr_rsp_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W]),
    .park_head(u_park.park_head),
    .park_fill(u_park.park_fill),
    .park_ids({
      u_park.park_msg[3][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_park.park_msg[2][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_park.park_msg[1][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_park.park_msg[0][BSW_MISS_ID_LSB+:BSW_MISS_ID_W]
    }),
    .queue_rd(u_rsp.u_queue.fifo_rd_ptr),
    .queue_count(u_rsp.u_queue.fifo_count),
    .queue_ids({
      u_rsp.u_queue.fifo_mem[5][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_rsp.u_queue.fifo_mem[4][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_rsp.u_queue.fifo_mem[3][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_rsp.u_queue.fifo_mem[2][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_rsp.u_queue.fifo_mem[1][BSW_FILL_ID_LSB+:BSW_MISS_ID_W],
      u_rsp.u_queue.fifo_mem[0][BSW_FILL_ID_LSB+:BSW_MISS_ID_W]
    }),
    .intake_head(u_intake.intake_head),
    .intake_fill(u_intake.intake_fill),
    .intake_ids({
      u_intake.intake_buf[1][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_intake.intake_buf[0][BSW_MISS_ID_LSB+:BSW_MISS_ID_W]
    })
);

bind bsw_mshr bsw_formal_twin_slice_mshr #(
    .MSHR_ENTRIES(MSHR_ENTRIES),
    .IDX_W       (IDX_W)
) u_twin_slice_mshr (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc         (alloc),
    .alloc_id      (p3_msg[BSW_MISS_ID_LSB+:BSW_MISS_ID_W]),
    .ent_state     (ent_state),
    .ent_miss      (ent_miss),
    .out_valid     (out_valid),
    .out_id        (out_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W]),
    .mshr_rsp_ready(mshr_rsp_ready),
    .walk_req_valid(walk_req_valid),
    .walk_req_ready(walk_req_ready),
    .walk_req_index(issue_index),
    .walk_rsp_valid(walk_rsp_valid),
    .walk_rsp_ready(walk_rsp_ready),
    .walk_rsp_index(rsp_index)
);

bind bsw_walk bsw_formal_twin_slice_walk #(
    .NUM_WALK(NUM_WALK)
) u_twin_slice_walk (
    .clk           (clk),
    .rst_n         (rst_n),
    .walk_req_valid(walk_req_valid),
    .walk_req_ready(walk_req_ready),
    .walk_req_index(walk_req_msg[BSW_WREQ_MSHR_LSB+:BSW_WREQ_MSHR_W]),
    .walk_rsp_valid(walk_rsp_valid),
    .walk_rsp_ready(walk_rsp_ready),
    .walk_rsp_index(walk_rsp_msg[BSW_WRSP_MSHR_LSB+:BSW_WREQ_MSHR_W]),
    .eng_idle      (eng_idle),
    .eng_rsp_msg   (eng_rsp_msg)
);

`default_nettype wire
