// L2 fence removal twin binding
`default_nettype none

bind bsw_l2 bsw_formal_twin_l2_fenced #(
    .L2_ROWS(L2_ROWS),
    .L2_WAYS(L2_WAYS),
    .L2_CAM (L2_CAM)
) u_twin_l2_fenced (
    .clk            (clk),
    .rst_n          (rst_n),
    .sf_start_valid (sf_start_valid),
    .sf_finish_valid(sf_finish_valid),
    .sf_msg         (sf_msg),
    .p1_seq         (p1_seq),
    .p1_vpn         (p1_vpn),
    .p1_key         (p1_key),
    .p3_valid       (p3_valid),
    .p3_op          (p3_op),
    .sa_commit_p3   (sa_commit_p3),
    .cam_commit_p3  (cam_commit_p3),
    .sa_valid       (u_sa.ent_valid),
    .sa_virt        (u_sa.ent_virt),
    .cam_valid      (u_cam.cam_valid),
    .cam_data       (u_cam.cam_data),
    .sa_write       (u_sa.ram_write),
    .sa_write_bank  (u_sa.p3_bank),
    .sa_write_row   (u_sa.p3_row),
    .sa_write_way   (u_sa.p3_victim),
    .cam_write      (u_cam.commit_set),
    .sa_key_p2      (u_sa.sa_key_p2)
);

`default_nettype wire
