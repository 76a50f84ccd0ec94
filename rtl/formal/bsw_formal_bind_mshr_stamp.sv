// MSHR answer stamp formal check binding
`default_nettype none

bind bsw_mshr bsw_formal_mshr_stamp u_formal_mshr_stamp (
    .clk            (clk),
    .rst_n          (rst_n),
    .walk_rsp_valid (walk_rsp_valid),
    .walk_rsp_ready (walk_rsp_ready),
    .walk_rsp_msg   (walk_rsp_msg),
    .mshr_rsp_valid (mshr_rsp_valid),
    .mshr_rsp_ready (mshr_rsp_ready),
    .mshr_rsp_msg   (mshr_rsp_msg),
    .mshr_fill_valid(mshr_fill_valid),
    .mshr_fill_ready(mshr_fill_ready),
    .mshr_fill_msg  (mshr_fill_msg),
    .sf_seq         (sf_seq),
    .eng_busy       (eng_busy),
    .eng_result     (eng_result)
);

`default_nettype wire
