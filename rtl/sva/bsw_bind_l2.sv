// L2 and MSHR checker bindings
bind bsw_l2 bsw_l2_sva #(
    .L2_ROWS  (L2_ROWS),
    .L2_WAYS  (L2_WAYS),
    .L2_CAM   (L2_CAM),
    .NUM_HARTS(NUM_HARTS),
    .NUM_WALK (NUM_WALK)
) u_l2_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .miss_valid      (miss_valid),
    .miss_ready      (miss_ready),
    .miss_msg        (miss_msg),
    .fill_valid      (fill_valid),
    .fill_ready      (fill_ready),
    .fill_msg        (fill_msg),
    .fence_valid     (fence_valid),
    .fence_ack       (fence_ack),
    .sf_start_valid  (sf_start_valid),
    .sf_finish_valid (sf_finish_valid),
    .mshr_rsp_valid  (mshr_rsp_valid),
    .mshr_rsp_ready  (mshr_rsp_ready),
    .mshr_rsp_msg    (mshr_rsp_msg),
    .fence_queue_full(u_fence.queue_full),
    .rsp_push        (u_rsp.queue_push),
    .rsp_queue_full  (u_rsp.queue_full),
    .park_push       (park_push),
    .park_pop        (park_pop),
    .park_count      (park_count),
    .p2_look         (p2_look),
    .sa_hits_p2      (sa_hits_p2),
    .cam_hits_p2     (cam_hits_p2),
    .fence_cur       (u_fence.fence_cur),
    .sa_valid        (u_sa.ent_valid),
    .sa_write        (u_sa.ram_write),
    .sa_write_bank   (u_sa.p3_bank),
    .sa_write_row    (u_sa.p3_row),
    .sa_write_data   (u_sa.p3_row_data),
    .cam_valid       (u_cam.cam_valid),
    .cam_tag         (u_cam.cam_tag),
    .cam_data        (u_cam.cam_data)
);

bind bsw_mshr bsw_mshr_sva #(
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_mshr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .walk_req_valid  (walk_req_valid),
    .walk_req_ready  (walk_req_ready),
    .walk_req_msg    (walk_req_msg),
    .walk_rsp_valid  (walk_rsp_valid),
    .walk_rsp_ready  (walk_rsp_ready),
    .walk_rsp_msg    (walk_rsp_msg),
    .mshr_alloc_valid(mshr_alloc_valid),
    .mshr_alloc_ready(mshr_alloc_ready),
    .sf_finish_valid (sf_finish_valid),
    .free_ptr        (free_ptr),
    .is_free         (is_free),
    .ent_state       (ent_state),
    .rsp_waiters     (rsp_waiters)
);
