// L2 slice pipeline twin checks
`default_nettype none

module bsw_formal_twin_l2_pipe #(
    parameter L2_ROWS = 64
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 p1_valid,
    input wire [          2:0] p1_op,
    input wire [BSW_VPN_W-1:0] p1_vpn,
    input wire [BSW_L2E_W-1:0] p1_key,
    input wire                 p2_valid,
    input wire [          2:0] p2_op,
    input wire [BSW_VPN_W-1:0] p2_vpn
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam ROW_W = $clog2(L2_ROWS);

  // Index functions of a VPN, as {bank, row}
  function automatic logic [ROW_W:0] home_4k(input logic [BSW_VPN_W-1:0] vpn);
    logic [BSW_VPN_W-1:0] low = ((vpn >> 5) << 4) | (vpn & 15);
    return {vpn[4], low[ROW_W-1:0]};
  endfunction

  function automatic logic [ROW_W:0] home_napot(input logic [BSW_VPN_W-1:0] vpn);
    logic [BSW_VPN_W-1:0] high = vpn >> 5;
    return {!vpn[4], high[ROW_W-1:0]};
  endfunction

  logic p1_fill;
  logic p1_install;
  logic p2_writes;
  logic [ROW_W:0] p2_home;
  logic [BSW_SIZE_W-1:0] p1_size;

  assign p1_fill = p1_valid && (p1_op == BSW_L2_OP_FILL);
  assign p1_install = p1_valid && (p1_op == BSW_L2_OP_INSTALL);
  assign p2_writes = p2_valid && (p2_op == BSW_L2_OP_FILL || p2_op == BSW_L2_OP_INSTALL);
  assign p2_home = (p2_op == BSW_L2_OP_INSTALL) ? home_napot(p2_vpn) : home_4k(p2_vpn);
  assign p1_size = p1_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];

  // Check the fill sizes in P1 and the row interlock between P1 and P2
  a_l2_fill_size_p1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!p1_fill || p1_size == BSW_SIZE_4K) &&
                   (!p1_install || p1_size == BSW_SIZE_64K))
  else $error("bsw_l2: a fill in P1 carries size %0d", p1_size);

  a_l2_row_interlock_p1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !((p1_fill || p1_install) && p2_writes &&
                     (home_4k(
      p1_vpn
  ) == p2_home || home_napot(
      p1_vpn
  ) == p2_home)))
  else $error("bsw_l2: a fill in P1 reads the row that the fill in P2 writes");

endmodule

`default_nettype wire
