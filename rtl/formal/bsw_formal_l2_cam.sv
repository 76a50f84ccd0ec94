// L2 superpage CAM formal checks
`default_nettype none

module bsw_formal_l2_cam #(
    parameter L2_CAM = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            cam_valid_p1,
    input wire [                     2:0] cam_op_p1,
    input wire                            cam_commit_p3,
    input wire [              L2_CAM-1:0] cam_hits_p2,
    input wire [              L2_CAM-1:0] cam_valid,
    input wire [L2_CAM*(BSW_VPN_W-9)-1:0] cam_tag,
    input wire [    L2_CAM*BSW_L2E_W-1:0] cam_data,
    input wire [              L2_CAM-1:0] fill_overlap,
    input wire [         BSW_VPN_W-9-1:0] fill_tag,
    input wire [           BSW_L2E_W-1:0] fill_data
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam TAG_W = BSW_VPN_W - 9;

  integer i;
  integer j;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Decode a page size into a tag mask
  function automatic [TAG_W-1:0] size_mask(input [BSW_SIZE_W-1:0] size);
    begin
      size_mask = {TAG_W{1'b0}};
      if (size >= BSW_SIZE_1G) size_mask[8:0] = 9'h1ff;
      if (size >= BSW_SIZE_512G) size_mask[17:9] = 9'h1ff;
    end
  endfunction

  // Decide whether two entries can match one lookup
  function automatic overlap(input [TAG_W-1:0] ta, input [BSW_L2E_W-1:0] da, input [TAG_W-1:0] tb,
                             input [BSW_L2E_W-1:0] db);
    reg [TAG_W-1:0] mask;
    begin
      mask = size_mask(da[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]) |
          size_mask(db[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]);
      overlap = (da[BSW_L2E_VIRT_BIT] == db[BSW_L2E_VIRT_BIT]) &&
          (da[BSW_L2E_SPACE_LSB+:BSW_SPACE_W] == db[BSW_L2E_SPACE_LSB+:BSW_SPACE_W]) &&
          (da[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W] == db[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W]) &&
          (!da[BSW_L2E_VIRT_BIT] ||
           (da[BSW_L2E_VMID_LSB+:BSW_VMID_W] == db[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
          (da[BSW_L2E_G_BIT] || db[BSW_L2E_G_BIT] ||
           (da[BSW_L2E_ASID_LSB+:BSW_ASID_W] == db[BSW_L2E_ASID_LSB+:BSW_ASID_W])) &&
          (((ta ^ tb) & ~mask) == {TAG_W{1'b0}});
    end
  endfunction

  // Allow one CAM fill in P1 to P3, committed only from P3
  reg  fill_p2_q;
  reg  fill_p3_q;

  wire fill_p1 = cam_valid_p1 && (cam_op_p1 == BSW_L2_OP_CAMFILL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_p2_q <= 1'b0;
      fill_p3_q <= 1'b0;
    end else begin
      fill_p2_q <= fill_p1;
      fill_p3_q <= fill_p2_q;
    end
  end

  // Inside the cluster top the slice pipeline drives the port, so the rules are proved there
  always @(*) begin
    if (rst_n) begin
`ifdef BSW_FORMAL_TOP
      if (fill_p2_q || fill_p3_q) assert (!fill_p1);
      if (cam_commit_p3) assert (fill_p3_q);
`else
      if (fill_p2_q || fill_p3_q) assume (!fill_p1);
      if (cam_commit_p3) assume (fill_p3_q);
`endif
    end
  end

  // No two valid entries overlap
  // The fill in flight has marked every valid entry that overlaps it, which makes the check
  // inductive.
  always @(*) begin
`ifdef BSW_CHECK_MATCH
    if (rst_n) begin
      for (i = 0; i < L2_CAM; i = i + 1) begin
        for (j = i + 1; j < L2_CAM; j = j + 1) begin
          assert (!(cam_valid[i] && cam_valid[j] && overlap(
              cam_tag[i*TAG_W+:TAG_W],
              cam_data[i*BSW_L2E_W+:BSW_L2E_W],
              cam_tag[j*TAG_W+:TAG_W],
              cam_data[j*BSW_L2E_W+:BSW_L2E_W]
          )));
        end
      end
      assert ((cam_hits_p2 & (cam_hits_p2 - 1'b1)) == {L2_CAM{1'b0}});
    end
`endif
`ifdef BSW_CHECK_STRENGTHEN
    if (rst_n && (fill_p2_q || fill_p3_q)) begin
      for (i = 0; i < L2_CAM; i = i + 1) begin
        assert (!(cam_valid[i] && overlap(cam_tag[i*TAG_W+:TAG_W], cam_data[i*BSW_L2E_W+:BSW_L2E_W],
                                          fill_tag, fill_data)) || fill_overlap[i]);
      end
    end
`endif
  end

endmodule

`default_nettype wire
