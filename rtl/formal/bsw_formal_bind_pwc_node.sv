// Walk cache non-leaf array formal check binding
`default_nettype none

bind bsw_pwc_node bsw_formal_pwc_node #(
    .PWC_ENTRIES(PWC_ENTRIES)
) u_formal_pwc_node (
    .clk        (clk),
    .rst_n      (rst_n),
    .pwc_valid  (pwc_valid),
    .pwc_global (pwc_global),
    .pwc_virt   (pwc_virt),
    .pwc_vpn    (pwc_vpn),
    .pwc_vmid   (pwc_vmid),
    .pwc_asid   (pwc_asid),
    .pwc_s1_mode(pwc_s1_mode),
    .pwc_s2_mode(pwc_s2_mode),
    .pwc_space  (pwc_space),
    .pwc_level  (pwc_level),
    .wr_valid   (wr_valid),
    .wr_key     (wr_key),
    .wr_level   (wr_level),
    .wr_global  (wr_global),
    .wr_match   (wr_match)
);

`default_nettype wire
