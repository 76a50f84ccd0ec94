// Walk cache non-leaf array formal checks
`default_nettype none

module bsw_formal_pwc_node #(
    parameter PWC_ENTRIES = 4
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [  PWC_ENTRIES-1:0] pwc_valid,
    input wire [  PWC_ENTRIES-1:0] pwc_global,
    input wire [  PWC_ENTRIES-1:0] pwc_virt,
    input wire [    BSW_VPN_W-1:0] pwc_vpn    [0:PWC_ENTRIES-1],
    input wire [   BSW_VMID_W-1:0] pwc_vmid   [0:PWC_ENTRIES-1],
    input wire [   BSW_ASID_W-1:0] pwc_asid   [0:PWC_ENTRIES-1],
    input wire [   BSW_MODE_W-1:0] pwc_s1_mode[0:PWC_ENTRIES-1],
    input wire [   BSW_MODE_W-1:0] pwc_s2_mode[0:PWC_ENTRIES-1],
    input wire [  BSW_SPACE_W-1:0] pwc_space  [0:PWC_ENTRIES-1],
    input wire [  BSW_LEVEL_W-1:0] pwc_level  [0:PWC_ENTRIES-1],
    input wire                     wr_valid,
    input wire [BSW_PWC_KEY_W-1:0] wr_key,
    input wire [  BSW_LEVEL_W-1:0] wr_level,
    input wire                     wr_global,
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

  // Page-number bits above the table an entry points to
  function automatic [BSW_VPN_W-1:0] prefix_mask(input [BSW_LEVEL_W-1:0] level);
    begin
      case (level)
        2'd0: prefix_mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
        2'd1: prefix_mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
        default: prefix_mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
      endcase
    end
  endfunction

  // Decide whether an entry and a key of one level can match one lookup
  function automatic overlap(input integer e, input [BSW_PWC_KEY_W-1:0] key,
                             input [BSW_LEVEL_W-1:0] level, input is_global);
    overlap = (pwc_level[e] == level) &&
        (((pwc_vpn[e] ^ key[BSW_PWC_VPN_LSB+:BSW_VPN_W]) & prefix_mask(level)) == 0) &&
        (pwc_virt[e] == key[BSW_PWC_VIRT_BIT]) && (pwc_vmid[e] == key[BSW_PWC_VMID_LSB+:BSW_VMID_W])
        && (pwc_s1_mode[e] == key[BSW_PWC_S1_MODE_LSB+:BSW_MODE_W]) &&
        (pwc_s2_mode[e] == key[BSW_PWC_S2_MODE_LSB+:BSW_MODE_W]) &&
        (pwc_space[e] == key[BSW_PWC_SPACE_LSB+:BSW_SPACE_W]) &&
        (pwc_global[e] || is_global || (pwc_asid[e] == key[BSW_PWC_ASID_LSB+:BSW_ASID_W]));
  endfunction

  // Rebuild the key of an entry
  function automatic [BSW_PWC_KEY_W-1:0] entry_key(input integer e);
    begin
      entry_key = {BSW_PWC_KEY_W{1'b0}};
      entry_key[BSW_PWC_VPN_LSB+:BSW_VPN_W] = pwc_vpn[e];
      entry_key[BSW_PWC_VIRT_BIT] = pwc_virt[e];
      entry_key[BSW_PWC_VMID_LSB+:BSW_VMID_W] = pwc_vmid[e];
      entry_key[BSW_PWC_ASID_LSB+:BSW_ASID_W] = pwc_asid[e];
      entry_key[BSW_PWC_S1_MODE_LSB+:BSW_MODE_W] = pwc_s1_mode[e];
      entry_key[BSW_PWC_S2_MODE_LSB+:BSW_MODE_W] = pwc_s2_mode[e];
      entry_key[BSW_PWC_SPACE_LSB+:BSW_SPACE_W] = pwc_space[e];
    end
  endfunction

  // No two valid entries of one level match one lookup
  // Entries of different levels can, and the walk takes the deepest. The install in flight has
  // marked every valid entry it overlaps, which makes the check inductive.
  always @(*) begin
`ifdef BSW_CHECK_MATCH
    if (rst_n) begin
      for (i = 0; i < PWC_ENTRIES; i = i + 1) begin
        for (j = i + 1; j < PWC_ENTRIES; j = j + 1) begin
          assert (!(pwc_valid[i] && pwc_valid[j] &&
                    overlap(i, entry_key(j), pwc_level[j], pwc_global[j])));
        end
        if (wr_valid && pwc_valid[i] && overlap(i, wr_key, wr_level, wr_global)) begin
          assert (wr_match[i]);
        end
      end
    end
`endif
  end

endmodule

`default_nettype wire
