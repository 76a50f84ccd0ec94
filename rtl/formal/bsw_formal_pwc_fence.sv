// Walk cache fence formal checks
`default_nettype none

module bsw_formal_pwc_fence #(
    parameter PWC_ENTRIES = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   sf_start_valid,
    input wire [ BSW_FMSG_W-1:0] sf_msg,
    input wire [PWC_ENTRIES-1:0] vs_valid,
    input wire [PWC_ENTRIES-1:0] vs_global,
    input wire [PWC_ENTRIES-1:0] vs_virt,
    input wire [ BSW_VMID_W-1:0] vs_vmid       [0:PWC_ENTRIES-1],
    input wire [ BSW_ASID_W-1:0] vs_asid       [0:PWC_ENTRIES-1],
    input wire [PWC_ENTRIES-1:0] vs_write,
    input wire                   vs_fire,
    input wire [PWC_ENTRIES-1:0] gnode_valid,
    input wire [PWC_ENTRIES-1:0] gnode_virt,
    input wire [ BSW_VMID_W-1:0] gnode_vmid    [0:PWC_ENTRIES-1],
    input wire [PWC_ENTRIES-1:0] gnode_write,
    input wire                   gnode_fire,
    input wire [PWC_ENTRIES-1:0] gleaf_valid,
    input wire [  BSW_VPN_W-1:0] gleaf_page    [0:PWC_ENTRIES-1],
    input wire [ BSW_SIZE_W-1:0] gleaf_size    [0:PWC_ENTRIES-1],
    input wire [ BSW_VMID_W-1:0] gleaf_vmid    [0:PWC_ENTRIES-1],
    input wire [PWC_ENTRIES-1:0] gleaf_write,
    input wire                   gleaf_fire
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  integer i;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Pick the watched fence
  wire [31:0] watch_value;
  bsw_formal_anyconst u_watch (.value(watch_value));
  wire [BSW_SEQ_W-1:0] watch_seq = watch_value[BSW_SEQ_W-1:0];
  wire watch_start = sf_start_valid && (sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq);

  // Fence fields
  wire fence_live = !sf_msg[BSW_FMSG_NOP_BIT];
  wire fence_virt = sf_msg[BSW_FMSG_VIRT_BIT];
  wire fence_gstage = sf_msg[BSW_FMSG_GSTAGE_BIT];
  wire fence_use_addr = sf_msg[BSW_FMSG_USE_ADDR_BIT];
  wire fence_use_asid = sf_msg[BSW_FMSG_USE_ASID_BIT];
  wire fence_all_vmid = sf_msg[BSW_FMSG_ALL_VMID_BIT];
  wire [BSW_VPN_W-1:0] fence_page = sf_msg[BSW_FMSG_VPN_LSB+:BSW_VPN_W];
  wire [BSW_ASID_W-1:0] fence_asid = sf_msg[BSW_FMSG_ASID_LSB+:BSW_ASID_W];
  wire [BSW_VMID_W-1:0] fence_vmid = sf_msg[BSW_FMSG_VMID_LSB+:BSW_VMID_W];

  // Pages differ only below the size
  function automatic same_page(input [BSW_VPN_W-1:0] page_a, input [BSW_VPN_W-1:0] page_b,
                               input [BSW_SIZE_W-1:0] size);
    reg [BSW_VPN_W-1:0] mask;
    begin
      case (size)
        BSW_SIZE_4K: mask = {BSW_VPN_W{1'b1}};
        BSW_SIZE_64K: mask = {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
        BSW_SIZE_2M: mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
        BSW_SIZE_1G: mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
        default: mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
      endcase
      same_page = ((page_a ^ page_b) & mask) == {BSW_VPN_W{1'b0}};
    end
  endfunction

  // Decide what the watched fence must remove
  // A non-leaf entry goes only on a fence without an address, and HFENCE.GVMA also removes every
  // VS-stage entry of its VMID. G-stage entries exist only for V 1 walks.
  reg [PWC_ENTRIES-1:0] vs_cover;
  reg [PWC_ENTRIES-1:0] gnode_cover;
  reg [PWC_ENTRIES-1:0] gleaf_cover;

  always @(*) begin
    for (i = 0; i < PWC_ENTRIES; i = i + 1) begin
      vs_cover[i] = fence_live && (fence_gstage ?
          (vs_virt[i] && (fence_all_vmid || (vs_vmid[i] == fence_vmid))) :
          (!fence_use_addr && (vs_virt[i] == fence_virt) &&
           (!fence_virt || (vs_vmid[i] == fence_vmid)) &&
           (!fence_use_asid || (!vs_global[i] && (vs_asid[i] == fence_asid)))));
      gnode_cover[i] = fence_live && fence_gstage && !fence_use_addr && gnode_virt[i] &&
          (fence_all_vmid || (gnode_vmid[i] == fence_vmid));
      gleaf_cover[i] = fence_live && fence_gstage &&
          (fence_all_vmid || (gleaf_vmid[i] == fence_vmid)) &&
          (!fence_use_addr || same_page(gleaf_page[i], fence_page, gleaf_size[i]));
    end
  end

  // Mark the entries the watched fence finds, until they are written again
  reg [PWC_ENTRIES-1:0] vs_stale_q;
  reg [PWC_ENTRIES-1:0] gnode_stale_q;
  reg [PWC_ENTRIES-1:0] gleaf_stale_q;
  reg                   start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vs_stale_q    <= {PWC_ENTRIES{1'b0}};
      gnode_stale_q <= {PWC_ENTRIES{1'b0}};
      gleaf_stale_q <= {PWC_ENTRIES{1'b0}};
      start_q       <= 1'b0;
    end else begin
      vs_stale_q <= (vs_stale_q | (watch_start ? (vs_valid & vs_cover) : {PWC_ENTRIES{1'b0}})) &
          ~vs_write;
      gnode_stale_q <= (gnode_stale_q |
                        (watch_start ? (gnode_valid & gnode_cover) : {PWC_ENTRIES{1'b0}})) &
          ~gnode_write;
      gleaf_stale_q <= (gleaf_stale_q |
                        (watch_start ? (gleaf_valid & gleaf_cover) : {PWC_ENTRIES{1'b0}})) &
          ~gleaf_write;
      start_q <= sf_start_valid;
    end
  end

  // Check the removal and the dropped installs
  always @(*) begin
    if (rst_n) begin
      p_vs_removed : assert ((vs_valid & vs_stale_q) == {PWC_ENTRIES{1'b0}});
      p_gnode_removed : assert ((gnode_valid & gnode_stale_q) == {PWC_ENTRIES{1'b0}});
      p_gleaf_removed : assert ((gleaf_valid & gleaf_stale_q) == {PWC_ENTRIES{1'b0}});
      p_install_dropped :
      assert (!(sf_start_valid || start_q) || !(vs_fire || gnode_fire || gleaf_fire));
    end
  end

endmodule

`default_nettype wire
