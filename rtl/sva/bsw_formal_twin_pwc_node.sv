// Walk cache non-leaf array twin checks
`default_nettype none

module bsw_formal_twin_pwc_node #(
    parameter PWC_ENTRIES = 32
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [PWC_ENTRIES-1:0] pwc_valid,
    input wire [PWC_ENTRIES-1:0] pwc_global,
    input wire [PWC_ENTRIES-1:0] pwc_virt,
    input wire [  BSW_VPN_W-1:0] pwc_vpn    [0:PWC_ENTRIES-1],
    input wire [ BSW_VMID_W-1:0] pwc_vmid   [0:PWC_ENTRIES-1],
    input wire [ BSW_ASID_W-1:0] pwc_asid   [0:PWC_ENTRIES-1],
    input wire [ BSW_MODE_W-1:0] pwc_s1_mode[0:PWC_ENTRIES-1],
    input wire [ BSW_MODE_W-1:0] pwc_s2_mode[0:PWC_ENTRIES-1],
    input wire [BSW_SPACE_W-1:0] pwc_space  [0:PWC_ENTRIES-1],
    input wire [BSW_LEVEL_W-1:0] pwc_level  [0:PWC_ENTRIES-1]
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  // Page-number bits above the table an entry points to
  function automatic logic [BSW_VPN_W-1:0] prefix_mask(input logic [BSW_LEVEL_W-1:0] level);
    case (level)
      2'd0: prefix_mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
      2'd1: prefix_mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
      default: prefix_mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
    endcase
  endfunction

  // Find pairs of valid entries of one level that one lookup can match
  logic overlap_bad;

  always_comb begin
    overlap_bad = 1'b0;
    for (int a = 0; a < PWC_ENTRIES; a++) begin
      for (int b = a + 1; b < PWC_ENTRIES; b++) begin
        if (pwc_valid[a] && pwc_valid[b] && (pwc_level[a] == pwc_level[b]) &&
            (((pwc_vpn[a] ^ pwc_vpn[b]) & prefix_mask(
                pwc_level[a]
            )) == '0) && (pwc_virt[a] == pwc_virt[b]) && (pwc_vmid[a] == pwc_vmid[b]) &&
                (pwc_s1_mode[a] == pwc_s1_mode[b]) && (pwc_s2_mode[a] == pwc_s2_mode[b]) &&
                (pwc_space[a] == pwc_space[b]) &&
                (pwc_global[a] || pwc_global[b] || (pwc_asid[a] == pwc_asid[b]))) begin
          overlap_bad = 1'b1;
        end
      end
    end
  end

  a_node_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !overlap_bad)
  else $error("bsw_pwc_node: two valid entries of one level match one lookup");

endmodule

`default_nettype wire
