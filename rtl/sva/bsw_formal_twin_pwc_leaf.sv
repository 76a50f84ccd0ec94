// Walk cache G-stage leaf array twin checks
`default_nettype none

module bsw_formal_twin_pwc_leaf #(
    parameter PWC_ENTRIES = 32
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [PWC_ENTRIES-1:0] leaf_valid,
    input wire [  BSW_VPN_W-1:0] leaf_page [0:PWC_ENTRIES-1],
    input wire [ BSW_SIZE_W-1:0] leaf_size [0:PWC_ENTRIES-1],
    input wire [ BSW_VMID_W-1:0] leaf_vmid [0:PWC_ENTRIES-1],
    input wire [ BSW_MODE_W-1:0] leaf_mode [0:PWC_ENTRIES-1],
    input wire [BSW_SPACE_W-1:0] leaf_space[0:PWC_ENTRIES-1]
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  // Page-number bits that name a page of one size
  function automatic logic [BSW_VPN_W-1:0] page_mask(input logic [BSW_SIZE_W-1:0] size);
    case (size)
      BSW_SIZE_4K: page_mask = {BSW_VPN_W{1'b1}};
      BSW_SIZE_64K: page_mask = {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
      BSW_SIZE_2M: page_mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
      BSW_SIZE_1G: page_mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
      default: page_mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
    endcase
  endfunction

  // Find pairs of valid entries that one lookup can match
  logic overlap_bad;

  always_comb begin
    overlap_bad = 1'b0;
    for (int a = 0; a < PWC_ENTRIES; a++) begin
      for (int b = a + 1; b < PWC_ENTRIES; b++) begin
        if (leaf_valid[a] && leaf_valid[b] && (leaf_vmid[a] == leaf_vmid[b]) &&
            (leaf_mode[a] == leaf_mode[b]) && (leaf_space[a] == leaf_space[b]) &&
            (((leaf_page[a] ^ leaf_page[b]) & page_mask(
                leaf_size[a]
            ) & page_mask(
                leaf_size[b]
            )) == '0)) begin
          overlap_bad = 1'b1;
        end
      end
    end
  end

  a_leaf_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !overlap_bad)
  else $error("bsw_pwc_leaf: two valid entries match one lookup");

endmodule

`default_nettype wire
