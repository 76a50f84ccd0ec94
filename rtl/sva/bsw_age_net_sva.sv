// Stamp age checker for the network buffers
`default_nettype none

module bsw_age_net_sva #(
    parameter NUM_SLICES = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [BSW_SEQ_W-1:0] age_count
);

  `include "bsw_defs.vh"

  // Check the tail entry of each buffer, which the slice port does not show
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    bsw_age_sva #(
        .PLACE  ("slice buffer tail miss"),
        .MSG_W  (BSW_MISS_W),
        .SEQ_LSB(BSW_MISS_SEQ_LSB)
    ) u_age_tail (
        .clk      (clk),
        .rst_n    (rst_n),
        .age_count(age_count),
        .age_valid(g_req[s].net_buf_valid_q[1]),
        .age_msg  (g_req[s].net_buf_tail_q)
    );

    // Check both entries of each fill buffer
    bsw_age_sva #(
        .NUM    (2),
        .PLACE  ("fill buffer entry"),
        .MSG_W  (BSW_FILL_W),
        .SEQ_LSB(BSW_FILL_SEQ_LSB)
    ) u_age_fill (
        .clk      (clk),
        .rst_n    (rst_n),
        .age_count(age_count),
        .age_valid(g_fill_buf[s].net_fill_buf_valid_q),
        .age_msg  ({g_fill_buf[s].net_fill_buf_msg1_q, g_fill_buf[s].net_fill_buf_msg0_q})
    );
  end

endmodule

`default_nettype wire
