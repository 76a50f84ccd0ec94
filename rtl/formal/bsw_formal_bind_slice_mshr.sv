// MSHR exactly-once formal check binding
`default_nettype none

bind bsw_mshr bsw_formal_slice_mshr #(
    .MSHR_ENTRIES(MSHR_ENTRIES),
    .CTX_W       (1 + BSW_VMID_W + BSW_ASID_W)
) u_formal_slice_mshr (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .alloc_id(p3_msg[BSW_MISS_ID_LSB+:BSW_MISS_ID_W]),
    .free_ptr(free_ptr),
    .ent_state({ent_state[1], ent_state[0]}),
    .ent_leader({ent_leader[1], ent_leader[0]}),
    .ent_id({
      ent_miss[1][BSW_MISS_ID_LSB+:BSW_MISS_ID_W], ent_miss[0][BSW_MISS_ID_LSB+:BSW_MISS_ID_W]
    }),
    .ent_ctx({
      ent_miss[1][BSW_MISS_VIRT_BIT],
      ent_miss[1][BSW_MISS_VMID_LSB+:BSW_VMID_W],
      ent_miss[1][BSW_MISS_ASID_LSB+:BSW_ASID_W],
      ent_miss[0][BSW_MISS_VIRT_BIT],
      ent_miss[0][BSW_MISS_VMID_LSB+:BSW_VMID_W],
      ent_miss[0][BSW_MISS_ASID_LSB+:BSW_ASID_W]
    }),
    .eng_busy(eng_busy),
    .eng_mask(eng_mask),
    .out_valid(out_valid),
    .out_id(out_msg[BSW_FILL_ID_LSB+:BSW_MISS_ID_W]),
    .mshr_rsp_ready(mshr_rsp_ready),
    .walk_req_valid(walk_req_valid),
    .walk_req_ready(walk_req_ready),
    .walk_req_index(issue_index),
    .issue_valid(issue_valid),
    .issue_grant(issue_onehot),
    .walk_rsp_valid(walk_rsp_valid),
    .walk_rsp_ready(walk_rsp_ready),
    .walk_rsp_index(rsp_index)
);

`default_nettype wire
