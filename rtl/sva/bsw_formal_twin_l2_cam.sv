// L2 superpage CAM twin checks
`default_nettype none

module bsw_formal_twin_l2_cam #(
    parameter L2_CAM = 64
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            cam_valid_p1,
    input wire [                     2:0] cam_op_p1,
    input wire                            cam_commit_p3,
    input wire [              L2_CAM-1:0] cam_valid,
    input wire [L2_CAM*(BSW_VPN_W-9)-1:0] cam_tag,
    input wire [    L2_CAM*BSW_L2E_W-1:0] cam_data
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam TAG_W = BSW_VPN_W - 9;

  // Decode a page size into a tag mask
  function automatic logic [TAG_W-1:0] size_mask(input logic [BSW_SIZE_W-1:0] size);
    size_mask = '0;
    if (size >= BSW_SIZE_1G) size_mask[8:0] = 9'h1ff;
    if (size >= BSW_SIZE_512G) size_mask[17:9] = 9'h1ff;
  endfunction

  // Find pairs of valid entries that one lookup can match
  logic overlap_bad;

  always_comb begin
    overlap_bad = 1'b0;
    for (int a = 0; a < L2_CAM; a++) begin
      for (int b = a + 1; b < L2_CAM; b++) begin
        automatic logic [BSW_L2E_W-1:0] da = cam_data[a*BSW_L2E_W+:BSW_L2E_W];
        automatic logic [BSW_L2E_W-1:0] db = cam_data[b*BSW_L2E_W+:BSW_L2E_W];
        automatic
        logic [TAG_W-1:0]
        mask = size_mask(
            da[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]
        ) | size_mask(
            db[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]
        );
        if (cam_valid[a] && cam_valid[b] && (da[BSW_L2E_VIRT_BIT] == db[BSW_L2E_VIRT_BIT]) &&
            (da[BSW_L2E_SPACE_LSB+:BSW_SPACE_W] == db[BSW_L2E_SPACE_LSB+:BSW_SPACE_W]) &&
            (da[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W] == db[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W]) &&
            (!da[BSW_L2E_VIRT_BIT] ||
             (da[BSW_L2E_VMID_LSB+:BSW_VMID_W] == db[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
            (da[BSW_L2E_G_BIT] || db[BSW_L2E_G_BIT] ||
             (da[BSW_L2E_ASID_LSB+:BSW_ASID_W] == db[BSW_L2E_ASID_LSB+:BSW_ASID_W])) &&
            (((cam_tag[a*TAG_W+:TAG_W] ^ cam_tag[b*TAG_W+:TAG_W]) & ~mask) == '0)) begin
          overlap_bad = 1'b1;
        end
      end
    end
  end

  a_cam_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !overlap_bad)
  else $error("bsw_l2_cam: two valid entries match one lookup");

  // Check the port rules the CAM proof assumes
  logic fill_p2;
  logic fill_p3;

  wire  fill_p1 = cam_valid_p1 && (cam_op_p1 == BSW_L2_OP_CAMFILL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_p2 <= 1'b0;
      fill_p3 <= 1'b0;
    end else begin
      fill_p2 <= fill_p1;
      fill_p3 <= fill_p2;
    end
  end

  a_cam_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_p1 |-> !fill_p2 && !fill_p3)
  else $error("bsw_l2_cam: a second CAM fill entered P1 to P3");
  a_cam_commit_p3 :
  assert property (@(posedge clk) disable iff (!rst_n) cam_commit_p3 |-> fill_p3)
  else $error("bsw_l2_cam: commit without a CAM fill in P3");

endmodule

`default_nettype wire
