// L2 NAPOT install sequencer
`default_nettype none

module bsw_l2_napot (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 napot_take,
    input  wire [BSW_VPN_W-1:0] napot_take_vpn,
    input  wire [BSW_L2E_W-1:0] napot_take_key,
    input  wire [BSW_SEQ_W-1:0] napot_take_seq,
    input  wire                 napot_scrub_issue,
    input  wire                 napot_install_issue,
    input  wire                 napot_install_p3,
    output wire                 napot_pend_valid,
    output wire [BSW_VPN_W-1:0] napot_pend_vpn,
    output wire [BSW_L2E_W-1:0] napot_pend_key,
    output wire [BSW_SEQ_W-1:0] napot_pend_seq,
    output wire                 napot_install_req,
    output wire                 napot_scrub_req,
    output wire [BSW_VPN_W-1:0] napot_scrub_vpn,
    output wire                 napot_scrub_due
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam SCRUB_W = 5;
  localparam WAIT_W = $clog2(BSW_L2_SCRUB_WAIT);
  localparam integer WAIT_LAST = BSW_L2_SCRUB_WAIT - 1;

  // NAPOT install waiting for its scrubs
  reg pend_valid;
  reg [BSW_VPN_W-1:0] pend_vpn;
  reg [BSW_L2E_W-1:0] pend_key;
  reg [BSW_SEQ_W-1:0] pend_seq;
  reg [SCRUB_W-1:0] pend_scrubbed;
  reg pend_issued;
  reg [WAIT_W-1:0] scrub_wait;
  reg scrub_due;
  wire scrubs_done = pend_scrubbed[SCRUB_W-1];

  assign napot_pend_valid = pend_valid;
  assign napot_pend_vpn = pend_vpn;
  assign napot_pend_key = pend_key;
  assign napot_pend_seq = pend_seq;
  assign napot_install_req = pend_valid && scrubs_done && !pend_issued;
  assign napot_scrub_req = pend_valid && !scrubs_done;
  assign napot_scrub_vpn = {pend_vpn[BSW_VPN_W-1:4], pend_scrubbed[3:0]};
  assign napot_scrub_due = scrub_due;

  // NAPOT scrub sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid    <= 1'b0;
      pend_scrubbed <= {SCRUB_W{1'b0}};
      pend_issued   <= 1'b0;
      pend_vpn      <= {BSW_VPN_W{1'b0}};
      pend_key      <= {BSW_L2E_W{1'b0}};
      pend_seq      <= {BSW_SEQ_W{1'b0}};
    end else begin
      if (napot_install_p3) begin
        pend_valid <= 1'b0;
      end else if (napot_take && !pend_valid) begin
        pend_valid    <= 1'b1;
        pend_scrubbed <= {SCRUB_W{1'b0}};
        pend_issued   <= 1'b0;
        pend_vpn      <= napot_take_vpn;
        pend_key      <= napot_take_key;
        pend_seq      <= napot_take_seq;
      end
      if (napot_scrub_issue) pend_scrubbed <= pend_scrubbed + 1'b1;
      if (napot_install_issue) pend_issued <= 1'b1;
    end
  end

  // Count the cycles a scrub has waited
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait <= {WAIT_W{1'b0}};
      scrub_due  <= 1'b0;
    end else if (!pend_valid || scrubs_done || napot_scrub_issue) begin
      scrub_wait <= {WAIT_W{1'b0}};
      scrub_due  <= 1'b0;
    end else if (!scrub_due) begin
      scrub_wait <= scrub_wait + 1'b1;
      scrub_due  <= (scrub_wait == WAIT_LAST[WAIT_W-1:0]);
    end
  end

endmodule

`default_nettype wire
