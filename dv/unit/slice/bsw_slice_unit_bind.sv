// Slice pipeline testbench contract binding
`default_nettype none

// Bind the network and slice contract with both sides asserted. The testbench stands in for the
// network and the shootdown unit, so the network side checks its misses and fence numbers. Its
// misses go to every home, so the contract is instanced for a cluster of one slice.
bind bsw_slice_unit_tb bsw_contract_slice #(
    .NUM_L1      (16),
    .NUM_SLICES  (1),
    .SLICE_INDEX (0),
    .NET_ASSERT  (1),
    .SLICE_ASSERT(1)
) u_contract_slice (
    .clk        (dut_clk),
    .rst_n      (rst_n),
    .miss_valid (miss_valid),
    .miss_ready (miss_ready),
    .miss_msg   (miss_msg),
    .fill_valid (fill_valid),
    .fill_ready (fill_ready),
    .fill_msg   (fill_msg),
    .fence_valid(fence_valid),
    .fence_msg  (fence_msg),
    // The monitor outputs serve the formal checkers only.
    /* verilator lint_off PINCONNECTEMPTY */
    .miss_open  (),
    .miss_stamp (),
    .fence_seq  ()
    /* verilator lint_on PINCONNECTEMPTY */
);

// Bind the sequencer twin, which judges old lookups by exact contexts
bind bsw_l2_fence bsw_formal_twin_l2_fence u_twin_l2_fence (
    .clk            (clk),
    .rst_n          (rst_n),
    .fence_valid    (fence_valid),
    .fence_ack      (fence_ack),
    .sf_start_valid (sf_start_valid),
    .sf_finish_valid(sf_finish_valid),
    .sf_msg         (sf_msg),
    .sf_seq         (sf_seq),
    .fence_busy     (fence_busy),
    .fence_started  (fence_started),
    .queue_full     (queue_full),
    .look_virt_p1   (look_virt_p1),
    .look_vmid_p1   (look_vmid_p1),
    .look_asid_p1   (look_asid_p1),
    .look_seq_p2    (look_seq_p2),
    .look_retry_p2  (look_retry_p2),
    .far_seq        (far_seq),
    .far_lap        (far_lap)
);

`default_nettype wire
