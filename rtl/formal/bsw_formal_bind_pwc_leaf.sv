// Walk cache G-stage leaf array formal check binding
`default_nettype none

bind bsw_pwc_leaf bsw_formal_pwc_leaf #(
    .PWC_ENTRIES(PWC_ENTRIES)
) u_formal_pwc_leaf (
    .clk       (clk),
    .rst_n     (rst_n),
    .leaf_valid(leaf_valid),
    .leaf_page (leaf_page),
    .leaf_size (leaf_size),
    .leaf_vmid (leaf_vmid),
    .leaf_mode (leaf_mode),
    .leaf_space(leaf_space),
    .wr_valid  (wr_valid),
    .wr_key    (wr_key),
    .wr_size   (wr_size),
    .wr_match  (wr_match)
);

`default_nettype wire
