// L2 bank watched-row check binding
`default_nettype none

bind bsw_l2_sa bsw_formal_l2_sa_row #(
    .L2_ROWS(L2_ROWS),
    .L2_WAYS(L2_WAYS)
) u_formal_l2_sa_row (
    .clk           (clk),
    .rst_n         (rst_n),
    .ent_valid     (ent_valid),
    .sa_hits_p2    (sa_hits_p2),
    .sa_read_p1    (sa_read_p1),
    .sa_vpn_p1     (sa_vpn_p1),
    .sa_valid_p2   (sa_valid_p2),
    .sa_op_p2      (sa_op_p2),
    .sa_vpn_p2     (sa_vpn_p2),
    .sa_key_p2     (sa_key_p2),
    .ram_rdata_0   (ram_rdata[0]),
    .ram_rdata_1   (ram_rdata[1]),
    .ent_virt      (ent_virt),
    .ent_g         (ent_g),
    .ent_ahash     (ent_ahash),
    .ent_vhash     (ent_vhash),
    .ent_small     (ent_small),
    .ent_thash     (ent_thash),
    .p3_write      (p3_write),
    .p3_range      (p3_range),
    .p3_bank       (p3_bank),
    .p3_row        (p3_row),
    .p3_bank_4k    (p3_bank_4k),
    .p3_row_4k     (p3_row_4k),
    .p3_row_napot  (p3_row_napot),
    .p3_victim     (p3_victim),
    .p3_clear_4k   (p3_clear_4k),
    .p3_clear_napot(p3_clear_napot),
    .p3_row_data   (p3_row_data),
    .p3_new_virt   (p3_new_virt),
    .p3_new_g      (p3_new_g),
    .p3_new_ahash  (p3_new_ahash),
    .p3_new_vhash  (p3_new_vhash),
    .p3_new_small  (p3_new_small),
    .p3_new_thash  (p3_new_thash)
);

`default_nettype wire
