// Sequencer contract binding
`default_nettype none

// The monitor outputs serve the formal checkers, so the simulation bind leaves them open
/* verilator lint_off PINCONNECTEMPTY */
bind bsw_l2_fence bsw_contract_seq #(
    .SEQ_ASSERT(1)
) u_contract_seq (
    .clk            (clk),
    .rst_n          (rst_n),
    .sf_start_valid (sf_start_valid),
    .sf_finish_valid(sf_finish_valid),
    .sf_msg         (sf_msg),
    .sf_seq         (sf_seq),
    .seq_busy       (),
    .seq_start      (),
    .seq_finish     (),
    .seq_msg        (),
    .seq_finished   ()
);
/* verilator lint_on PINCONNECTEMPTY */

`default_nettype wire
