// L1 fill judgement twin checks
`default_nettype none

module bsw_formal_twin_l1_fill #(
    parameter NSLOT = 4,
    parameter HART_INDEX = 0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   fill_valid,
    input wire [ BSW_FILL_W-1:0] fill_msg,
    input wire                   fq_take,
    input wire [ BSW_FMSG_W-1:0] fq_msg,
    input wire [  BSW_SEQ_W-1:0] fc_count,
    input wire                   fo_take,
    input wire [ BSW_SLOT_W-1:0] fo_slot,
    input wire [ BSW_FILL_W-1:0] fo_msg,
    input wire [BSW_L1_RQ_W-1:0] fo_req,
    input wire [BSW_L1_CX_W-1:0] fo_ctx,
    input wire [      NSLOT-1:0] rs_answer,
    input wire [  BSW_SEQ_W-1:0] fo_req_seq,
    input wire                   wr_en,
    input wire [            1:0] kind_s1
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  // Keep the last 128 fences, far more than the eight whose filters the L1 keeps
  localparam KEEP_W = 7;
  localparam KEEP = 1 << KEEP_W;

  // Compare a VPN under an ignore mask
  function automatic logic vpn_hit(input logic [BSW_VPN_W-1:0] a, input logic [BSW_VPN_W-1:0] b,
                                   input logic [BSW_L1_IGN_W-1:0] ign);
    vpn_hit = (a[37:27] == b[37:27]) && (ign[3] || (a[26:18] == b[26:18])) &&
        (ign[2] || (a[17:9] == b[17:9])) && (ign[1] || (a[8:4] == b[8:4])) &&
        (ign[0] || (a[3:0] == b[3:0]));
  endfunction

  // Decode a page-size code into its ignore mask
  function automatic logic [BSW_L1_IGN_W-1:0] size_ign(input logic [BSW_SIZE_W-1:0] size);
    case (size)
      BSW_SIZE_64K: size_ign = BSW_L1_IGN_64K;
      BSW_SIZE_2M: size_ign = BSW_L1_IGN_2M;
      BSW_SIZE_1G: size_ign = BSW_L1_IGN_1G;
      BSW_SIZE_512G: size_ign = BSW_L1_IGN_512G;
      default: size_ign = BSW_L1_IGN_4K;
    endcase
  endfunction

  // Decide whether a fence covers the translation of the offered fill
  function automatic logic fill_covered(input logic [BSW_FMSG_W-1:0] f);
    logic fault;
    logic virt;
    logic gbit;
    logic [BSW_L1_IGN_W-1:0] ign;
    logic asid_ok;
    logic addr_ok;
    fault = (fo_msg[BSW_FILL_KIND_LSB+:2] != BSW_FILL_ENTRY);
    virt = fo_req[BSW_L1_RQ_VIRT_BIT];
    gbit = fo_msg[BSW_FILL_S1_G_BIT] ||
        (fo_ctx[BSW_L1_CX_S1_MODE_LSB+:BSW_MODE_W] == BSW_MODE_BARE);
    ign = fault ?
        BSW_L1_IGN_512G : (size_ign(fo_msg[BSW_FILL_SIZE_LSB+:BSW_SIZE_W]) |
                           (virt ? size_ign(fo_msg[BSW_FILL_VS_SIZE_LSB+:BSW_SIZE_W]) : '0));
    asid_ok = !f[BSW_FMSG_USE_ASID_BIT] ||
        (!gbit && (fo_ctx[BSW_L1_CX_ASID_LSB+:BSW_ASID_W] == f[BSW_FMSG_ASID_LSB+:BSW_ASID_W]));
    addr_ok = !f[BSW_FMSG_USE_ADDR_BIT] || vpn_hit(
        f[BSW_FMSG_VPN_LSB+:BSW_VPN_W], fo_req[BSW_L1_RQ_VA_LSB+BSW_PAGE_SHIFT+:BSW_VPN_W], ign);
    if (!f[BSW_FMSG_VIRT_BIT]) begin
      fill_covered = !virt && addr_ok && asid_ok;
    end else if (f[BSW_FMSG_GSTAGE_BIT]) begin
      fill_covered = virt && (f[BSW_FMSG_ALL_VMID_BIT] ||
          (fo_ctx[BSW_L1_CX_VMID_LSB+:BSW_VMID_W] == f[BSW_FMSG_VMID_LSB+:BSW_VMID_W]));
    end else begin
      fill_covered = virt &&
          (fo_ctx[BSW_L1_CX_VMID_LSB+:BSW_VMID_W] == f[BSW_FMSG_VMID_LSB+:BSW_VMID_W]) &&
          addr_ok && asid_ok;
    end
  endfunction

  // Decide the scope of the fence at the compare port from its message and this L1's hart
  wire fence_in_scope = (fq_msg[BSW_FMSG_BCAST_BIT] ||
      (fq_msg[BSW_FMSG_HART_LSB+:BSW_HART_W] == HART_INDEX[BSW_HART_W-1:0])) &&
      !fq_msg[BSW_FMSG_NOP_BIT];

  // Keep the recent fences in scope by sequence number, and where each fill came from
  logic [BSW_FMSG_W-1:0] applied_msg[KEEP];
  logic [KEEP-1:0] applied;
  logic [NSLOT-1:0] from_slice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied    <= '0;
      from_slice <= '0;
    end else begin
      if (fq_take) begin
        applied[fq_msg[BSW_FMSG_SEQ_LSB+:KEEP_W]] <= fence_in_scope;
        applied_msg[fq_msg[BSW_FMSG_SEQ_LSB+:KEEP_W]] <= fq_msg;
      end
      for (int s = 0; s < NSLOT; s++) begin
        if (fill_valid && (fill_msg[BSW_FILL_ID_LSB+:BSW_SLOT_W] == BSW_SLOT_W'(s))) begin
          from_slice[s] <= 1'b1;
        end else if (rs_answer[s]) begin
          from_slice[s] <= 1'b0;
        end
      end
    end
  end

  // Find a fence in scope after the fill's count, up to the L1 count, that covers the fill. A fill
  // from before the kept fences is taken as stale, because the L1 drops any fill more than
  // BSW_FENCE_HIST fences behind its count.
  logic stale;

  always_comb begin
    logic [BSW_SEQ_W-1:0] behind;
    logic [BSW_SEQ_W-1:0] seq;
    stale  = 1'b0;
    seq    = '0;
    behind = fc_count - fo_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
    if (fo_take && from_slice[fo_slot] && !behind[BSW_SEQ_W-1]) begin
      if (behind > BSW_SEQ_W'(KEEP)) stale = 1'b1;
      for (int k = 0; k < KEEP; k++) begin
        seq = fc_count - BSW_SEQ_W'(k);
        if ((k < int'(behind)) && applied[seq[KEEP_W-1:0]] && fill_covered(
                applied_msg[seq[KEEP_W-1:0]]
            )) begin
          stale = 1'b1;
        end
      end
    end
  end

  // Find a fence in scope after the request's count that covers an installing fill. Only the kept
  // fences are searched, so a request older than they are is checked against part of its fences.
  logic covered_install;

  always_comb begin
    logic [BSW_SEQ_W-1:0] behind;
    logic [BSW_SEQ_W-1:0] seq;
    covered_install = 1'b0;
    seq = '0;
    behind = fc_count - fo_req_seq;
    if (wr_en && !behind[BSW_SEQ_W-1]) begin
      for (int k = 0; k < KEEP; k++) begin
        seq = fc_count - BSW_SEQ_W'(k);
        if ((k < int'(behind)) && applied[seq[KEEP_W-1:0]] && fill_covered(
                applied_msg[seq[KEEP_W-1:0]]
            )) begin
          covered_install = 1'b1;
        end
      end
    end
  end

  a_fill_covered_install :
  assert property (@(posedge clk) disable iff (!rst_n) !covered_install)
  else $error("bsw_l1: a fill covered by a fence applied after its request was installed");

  a_fill_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) stale |=> (kind_s1 != BSW_L1_OP_FILL))
  else $error("bsw_l1: a fill older than a covering applied fence was answered or installed");

endmodule

`default_nettype wire
