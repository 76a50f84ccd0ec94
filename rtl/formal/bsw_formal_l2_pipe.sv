// L2 slice pipeline formal checks
`default_nettype none

module bsw_formal_l2_pipe #(
    parameter L2_ROWS = 16
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 p1_valid,
    input wire [          2:0] p1_op,
    input wire [BSW_VPN_W-1:0] p1_vpn,
    input wire [BSW_L2E_W-1:0] p1_key,
    input wire                 p2_valid,
    input wire [          2:0] p2_op,
    input wire [BSW_VPN_W-1:0] p2_vpn,
    input wire [BSW_L2E_W-1:0] p2_key,
    input wire                 sa_read_p1,
    input wire                 sa_p3_write,
    input wire                 sa_p3_bank,
    input wire [    ROW_W-1:0] sa_p3_row
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam ROW_W = $clog2(L2_ROWS);

  // Index functions of a VPN, as {bank, row}
  function automatic [ROW_W:0] home_4k(input [BSW_VPN_W-1:0] vpn);
    reg [BSW_VPN_W-1:0] low;
    begin
      low = ((vpn >> 5) << 4) | (vpn & 15);
      home_4k = {vpn[4], low[ROW_W-1:0]};
    end
  endfunction

  function automatic [ROW_W:0] home_napot(input [BSW_VPN_W-1:0] vpn);
    reg [BSW_VPN_W-1:0] high;
    begin
      high = vpn >> 5;
      home_napot = {!vpn[4], high[ROW_W-1:0]};
    end
  endfunction

  // Keep the last bank read
  reg read_q;
  reg [BSW_VPN_W-1:0] read_vpn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= 1'b0;
    else read_q <= sa_read_p1;
  end

  always @(posedge clk) begin
    read_vpn <= p1_vpn;
  end

  wire p1_fill = p1_valid && (p1_op == BSW_L2_OP_FILL);
  wire p1_install = p1_valid && (p1_op == BSW_L2_OP_INSTALL);
  wire p2_fill = p2_valid && (p2_op == BSW_L2_OP_FILL);
  wire p2_install = p2_valid && (p2_op == BSW_L2_OP_INSTALL);
  wire p2_reads = p2_valid && (p2_op != BSW_L2_OP_CAMFILL);
  wire [ROW_W:0] p2_home = p2_install ? home_napot(p2_vpn) : home_4k(p2_vpn);
  wire [ROW_W:0] p3_home = {sa_p3_bank, sa_p3_row};
  wire [BSW_SIZE_W-1:0] p1_size = p1_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
  wire [BSW_SIZE_W-1:0] p2_size = p2_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
  wire p1_meets_p2 = (home_4k(p1_vpn) == p2_home) || (home_napot(p1_vpn) == p2_home);
  wire p2_meets_p3 = (home_4k(p2_vpn) == p3_home) || (home_napot(p2_vpn) == p3_home);

  // The port rules of the bank proof, and the P1 lemmas that make them inductive
  always @(*) begin
    if (rst_n) begin
      assert (!p2_reads || (read_q && (read_vpn == p2_vpn)));
      assert (!(sa_p3_write && sa_read_p1));
      assert (!p2_fill || (p2_size == BSW_SIZE_4K));
      assert (!p2_install || (p2_size == BSW_SIZE_64K));
      assert (!(sa_p3_write && (p2_fill || p2_install) && p2_meets_p3));
      assert (!p1_fill || (p1_size == BSW_SIZE_4K));
      assert (!p1_install || (p1_size == BSW_SIZE_64K));
      assert (!((p1_fill || p1_install) && (p2_fill || p2_install) && p1_meets_p2));
    end
  end

endmodule

`default_nettype wire
