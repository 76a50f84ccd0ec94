// L2 set-associative bank formal check binding
`default_nettype none

bind bsw_l2_sa bsw_formal_l2_sa #(
    .L2_ROWS(L2_ROWS),
    .L2_WAYS(L2_WAYS)
) u_formal_l2_sa (
    .clk       (clk),
    .rst_n     (rst_n),
    .ent_valid (ent_valid),
    .sa_hits_p2(sa_hits_p2)
);

`default_nettype wire
