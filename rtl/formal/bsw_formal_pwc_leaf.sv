// Walk cache G-stage leaf array formal checks
`default_nettype none

module bsw_formal_pwc_leaf #(
    parameter PWC_ENTRIES = 4
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [  PWC_ENTRIES-1:0] leaf_valid,
    input wire [    BSW_VPN_W-1:0] leaf_page [0:PWC_ENTRIES-1],
    input wire [   BSW_SIZE_W-1:0] leaf_size [0:PWC_ENTRIES-1],
    input wire [   BSW_VMID_W-1:0] leaf_vmid [0:PWC_ENTRIES-1],
    input wire [   BSW_MODE_W-1:0] leaf_mode [0:PWC_ENTRIES-1],
    input wire [  BSW_SPACE_W-1:0] leaf_space[0:PWC_ENTRIES-1],
    input wire                     wr_valid,
    input wire [BSW_PWC_KEY_W-1:0] wr_key,
    input wire [   BSW_SIZE_W-1:0] wr_size,
    input wire [  PWC_ENTRIES-1:0] wr_match
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  integer i;
  integer j;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Page-number bits that name a page of one size
  function automatic [BSW_VPN_W-1:0] page_mask(input [BSW_SIZE_W-1:0] size);
    begin
      case (size)
        BSW_SIZE_4K: page_mask = {BSW_VPN_W{1'b1}};
        BSW_SIZE_64K: page_mask = {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
        BSW_SIZE_2M: page_mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
        BSW_SIZE_1G: page_mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
        default: page_mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
      endcase
    end
  endfunction

  // Decide whether an entry and a page can match one lookup
  function automatic overlap(input integer e, input [BSW_VPN_W-1:0] page,
                             input [BSW_SIZE_W-1:0] size, input [BSW_VMID_W-1:0] vmid,
                             input [BSW_MODE_W-1:0] mode, input [BSW_SPACE_W-1:0] space);
    overlap = (leaf_vmid[e] == vmid) && (leaf_mode[e] == mode) && (leaf_space[e] == space) &&
        (((leaf_page[e] ^ page) & page_mask(leaf_size[e]) & page_mask(size)) == 0);
  endfunction

  // No two valid entries match one lookup
  // The install in flight has marked every valid entry it overlaps, which makes the check
  // inductive.
  always @(*) begin
`ifdef BSW_CHECK_MATCH
    if (rst_n) begin
      for (i = 0; i < PWC_ENTRIES; i = i + 1) begin
        for (j = i + 1; j < PWC_ENTRIES; j = j + 1) begin
          assert (!(leaf_valid[i] && leaf_valid[j] && overlap(
                    i, leaf_page[j], leaf_size[j], leaf_vmid[j], leaf_mode[j], leaf_space[j])));
        end
        if (wr_valid && leaf_valid[i] && overlap(
                i,
                wr_key[BSW_PWC_VPN_LSB+:BSW_VPN_W],
                wr_size,
                wr_key[BSW_PWC_VMID_LSB+:BSW_VMID_W],
                wr_key[BSW_PWC_S2_MODE_LSB+:BSW_MODE_W],
                wr_key[BSW_PWC_SPACE_LSB+:BSW_SPACE_W]
            )) begin
          assert (wr_match[i]);
        end
      end
    end
`endif
  end

endmodule

`default_nettype wire
