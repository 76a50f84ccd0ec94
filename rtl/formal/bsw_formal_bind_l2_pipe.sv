// L2 slice pipeline formal check binding
`default_nettype none

bind bsw_l2 bsw_formal_l2_pipe #(
    .L2_ROWS(L2_ROWS)
) u_formal_l2_pipe (
    .clk        (clk),
    .rst_n      (rst_n),
    .p1_valid   (p1_valid),
    .p1_op      (p1_op),
    .p1_vpn     (p1_vpn),
    .p1_key     (p1_key),
    .p2_valid   (p2_valid),
    .p2_op      (p2_op),
    .p2_vpn     (p2_vpn),
    .p2_key     (p2_key),
    .sa_read_p1 (sa_read_p1),
    .sa_p3_write(u_sa.p3_write),
    .sa_p3_bank (u_sa.p3_bank),
    .sa_p3_row  (u_sa.p3_row)
);

`default_nettype wire
