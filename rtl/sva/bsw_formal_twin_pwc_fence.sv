// Walk cache fence twin checks
`default_nettype none

module bsw_formal_twin_pwc_fence #(
    parameter PWC_ENTRIES = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sf_start_valid,
    input logic [ BSW_FMSG_W-1:0] sf_msg,
    input logic [PWC_ENTRIES-1:0] vs_valid,
    input logic [PWC_ENTRIES-1:0] vs_global,
    input logic [PWC_ENTRIES-1:0] vs_virt,
    input logic [ BSW_VMID_W-1:0] vs_vmid       [PWC_ENTRIES],
    input logic [ BSW_ASID_W-1:0] vs_asid       [PWC_ENTRIES],
    input logic [PWC_ENTRIES-1:0] vs_write,
    input logic                   vs_fire,
    input logic [PWC_ENTRIES-1:0] vs_hit,
    input logic [PWC_ENTRIES-1:0] gnode_valid,
    input logic [PWC_ENTRIES-1:0] gnode_virt,
    input logic [ BSW_VMID_W-1:0] gnode_vmid    [PWC_ENTRIES],
    input logic [PWC_ENTRIES-1:0] gnode_write,
    input logic                   gnode_fire,
    input logic [PWC_ENTRIES-1:0] gnode_hit,
    input logic [PWC_ENTRIES-1:0] gleaf_valid,
    input logic [  BSW_VPN_W-1:0] gleaf_page    [PWC_ENTRIES],
    input logic [ BSW_SIZE_W-1:0] gleaf_size    [PWC_ENTRIES],
    input logic [ BSW_VMID_W-1:0] gleaf_vmid    [PWC_ENTRIES],
    input logic [PWC_ENTRIES-1:0] gleaf_write,
    input logic                   gleaf_fire,
    input logic [PWC_ENTRIES-1:0] gleaf_hit
);

  `include "bsw_defs.vh"

  // Fence fields
  wire                  fence_live = !sf_msg[BSW_FMSG_NOP_BIT];
  wire                  fence_virt = sf_msg[BSW_FMSG_VIRT_BIT];
  wire                  fence_gstage = sf_msg[BSW_FMSG_GSTAGE_BIT];
  wire                  fence_use_addr = sf_msg[BSW_FMSG_USE_ADDR_BIT];
  wire                  fence_use_asid = sf_msg[BSW_FMSG_USE_ASID_BIT];
  wire                  fence_all_vmid = sf_msg[BSW_FMSG_ALL_VMID_BIT];
  wire [ BSW_VPN_W-1:0] fence_page = sf_msg[BSW_FMSG_VPN_LSB+:BSW_VPN_W];
  wire [BSW_ASID_W-1:0] fence_asid = sf_msg[BSW_FMSG_ASID_LSB+:BSW_ASID_W];
  wire [BSW_VMID_W-1:0] fence_vmid = sf_msg[BSW_FMSG_VMID_LSB+:BSW_VMID_W];

  // Pages differ only below the size
  function automatic logic same_page(input logic [BSW_VPN_W-1:0] page_a,
                                     input logic [BSW_VPN_W-1:0] page_b,
                                     input logic [BSW_SIZE_W-1:0] size);
    logic [BSW_VPN_W-1:0] mask;
    case (size)
      BSW_SIZE_4K: mask = {BSW_VPN_W{1'b1}};
      BSW_SIZE_64K: mask = {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
      BSW_SIZE_2M: mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
      BSW_SIZE_1G: mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
      default: mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
    endcase
    return ((page_a ^ page_b) & mask) == '0;
  endfunction

  // Decide what every fence must remove at its start
  // A non-leaf entry goes only on a fence without an address, and HFENCE.GVMA also removes every
  // VS-stage entry of its VMID.
  logic [PWC_ENTRIES-1:0] vs_cover;
  logic [PWC_ENTRIES-1:0] gnode_cover;
  logic [PWC_ENTRIES-1:0] gleaf_cover;

  always_comb begin
    for (int entry = 0; entry < PWC_ENTRIES; entry++) begin
      vs_cover[entry] = fence_live && (fence_gstage ?
          (vs_virt[entry] && (fence_all_vmid || (vs_vmid[entry] == fence_vmid))) :
          (!fence_use_addr && (vs_virt[entry] == fence_virt) &&
           (!fence_virt || (vs_vmid[entry] == fence_vmid)) &&
           (!fence_use_asid || (!vs_global[entry] && (vs_asid[entry] == fence_asid)))));
      gnode_cover[entry] = fence_live && fence_gstage && !fence_use_addr && gnode_virt[entry] &&
          (fence_all_vmid || (gnode_vmid[entry] == fence_vmid));
      gleaf_cover[entry] = fence_live && fence_gstage &&
          (fence_all_vmid || (gleaf_vmid[entry] == fence_vmid)) &&
          (!fence_use_addr || same_page(gleaf_page[entry], fence_page, gleaf_size[entry]));
    end
  end

  // Mark the entries every fence finds, until they are written again
  logic [PWC_ENTRIES-1:0] vs_stale;
  logic [PWC_ENTRIES-1:0] gnode_stale;
  logic [PWC_ENTRIES-1:0] gleaf_stale;
  logic                   start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vs_stale    <= '0;
      gnode_stale <= '0;
      gleaf_stale <= '0;
      start_q     <= 1'b0;
    end else begin
      vs_stale <= (vs_stale | (sf_start_valid ? (vs_valid & vs_cover) : '0)) & ~vs_write;
      gnode_stale <= (gnode_stale | (sf_start_valid ? (gnode_valid & gnode_cover) : '0)) &
          ~gnode_write;
      gleaf_stale <= (gleaf_stale | (sf_start_valid ? (gleaf_valid & gleaf_cover) : '0)) &
          ~gleaf_write;
      start_q <= sf_start_valid;
    end
  end

  // Covered entries are gone from the cycle after the start
  a_twin_pwc_vs_removed :
  assert property (@(posedge clk) disable iff (!rst_n) (vs_valid & vs_stale) == '0)
  else
    $error("bsw_pwc: VS-stage entries %h still valid after a covering fence", vs_valid & vs_stale);

  a_twin_pwc_gnode_removed :
  assert property (@(posedge clk) disable iff (!rst_n) (gnode_valid & gnode_stale) == '0)
  else
    $error(
        "bsw_pwc: G-stage node entries %h still valid after a covering fence",
        gnode_valid & gnode_stale
    );

  a_twin_pwc_gleaf_removed :
  assert property (@(posedge clk) disable iff (!rst_n) (gleaf_valid & gleaf_stale) == '0)
  else
    $error(
        "bsw_pwc: G-stage leaf entries %h still valid after a covering fence",
        gleaf_valid & gleaf_stale
    );

  // No lookup answered after the start hits a covered entry
  a_twin_pwc_vs_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (vs_hit & vs_stale) == '0)
  else $error("bsw_pwc: VS-stage lookup hit covered entries %h", vs_hit & vs_stale);

  a_twin_pwc_gnode_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (gnode_hit & gnode_stale) == '0)
  else $error("bsw_pwc: G-stage node lookup hit covered entries %h", gnode_hit & gnode_stale);

  a_twin_pwc_gleaf_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (gleaf_hit & gleaf_stale) == '0)
  else $error("bsw_pwc: G-stage leaf lookup hit covered entries %h", gleaf_hit & gleaf_stale);

  a_twin_pwc_install_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sf_start_valid || start_q) || !(vs_fire || gnode_fire || gleaf_fire))
  else $error("bsw_pwc: walk-cache install written in a fence start cycle or the cycle after");

endmodule

`default_nettype wire
