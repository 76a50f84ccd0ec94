// L2 miss path exactly-once formal check binding
`default_nettype none

bind bsw_l2 bsw_formal_slice_l2 #(
    .ID_W(BSW_MISS_ID_W)
) u_formal_slice_l2 (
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
    .rsp_push(rsp_kind != RSP_NONE),
    .park_push(park_push),
    .mshr_alloc_valid(mshr_alloc_valid),
    .mshr_alloc_ready(mshr_alloc_ready),
    .mshr_rsp_valid(mshr_rsp_valid),
    .mshr_rsp_ready(mshr_rsp_ready),
    .mshr_rsp_id(mshr_rsp_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W]),
    .look_flight(look_flight),
    .park_head(u_park.park_head),
    .park_tail(u_park.park_tail),
    .park_fill(u_park.park_fill),
    .park_ids({
      u_park.park_msg[3][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_park.park_msg[2][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_park.park_msg[1][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_park.park_msg[0][BSW_MISS_ID_LSB+:BSW_MISS_ID_W]
    }),
    .queue_rd(u_rsp.u_queue.fifo_rd_ptr),
    .queue_wr(u_rsp.u_queue.fifo_wr_ptr),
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
    .intake_tail(u_intake.intake_tail),
    .intake_fill(u_intake.intake_fill),
    .intake_ids({
      u_intake.intake_buf[1][BSW_MISS_ID_LSB+:BSW_MISS_ID_W],
      u_intake.intake_buf[0][BSW_MISS_ID_LSB+:BSW_MISS_ID_W]
    })
);

`default_nettype wire
