// L2 superpage CAM formal check binding
`default_nettype none

bind bsw_l2_cam bsw_formal_l2_cam #(
    .L2_CAM(L2_CAM)
) u_formal_l2_cam (
    .clk          (clk),
    .rst_n        (rst_n),
    .cam_valid_p1 (cam_valid_p1),
    .cam_op_p1    (cam_op_p1),
    .cam_commit_p3(cam_commit_p3),
    .cam_hits_p2  (cam_hits_p2),
    .cam_valid    (cam_valid),
    .cam_tag      (cam_tag),
    .cam_data     (cam_data),
    .fill_overlap (fill_overlap),
    .fill_tag     (fill_tag),
    .fill_data    (fill_data)
);

`default_nettype wire
