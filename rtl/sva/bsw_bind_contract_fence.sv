// Fence contract binding
`default_nettype none

// The monitor outputs serve the formal checkers, so the simulation binds leave them open
/* verilator lint_off PINCONNECTEMPTY */
bind bsw_l1 bsw_contract_fence #(
    .SHOOT_ASSERT (1),
    .TARGET_ASSERT(1),
    .SLICE        (0)
) u_contract_fence (
    .clk        (clk),
    .rst_n      (rst_n),
    .fence_valid(fence_valid),
    .fence_msg  (fence_msg),
    .fence_ack  (fence_ack),
    .aged       (aged),
    .ac_hold    (1'b1),
    .ac_issued  (1'b0),
    .ac_waiting (1'b0),
    .last_seq   (),
    .open_count (),
    .acked_seq  ()
);

bind bsw_slice bsw_contract_fence #(
    .SHOOT_ASSERT (1),
    .TARGET_ASSERT(1),
    .SLICE        (1)
) u_contract_fence (
    .clk        (clk),
    .rst_n      (rst_n),
    .fence_valid(fence_valid),
    .fence_msg  (fence_msg),
    .fence_ack  (fence_ack),
    .aged       (aged),
    .ac_hold    (ac_hold),
    .ac_issued  (ac_issued),
    .ac_waiting (ac_waiting),
    .last_seq   (),
    .open_count (),
    .acked_seq  ()
);
/* verilator lint_on PINCONNECTEMPTY */

`default_nettype wire
