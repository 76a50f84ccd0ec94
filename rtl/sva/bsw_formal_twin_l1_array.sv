// L1 entry array twin checks
`default_nettype none

module bsw_formal_twin_l1_array #(
    parameter ENTRIES = 32
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    cmp_issue,
    input wire [             1:0] cmp_op,
    input wire [BSW_L1_IGN_W-1:0] cmp_fill_ign,
    input wire                    wr_en,
    input wire [BSW_L1_IGN_W-1:0] wr_ign,
    input wire [BSW_L1_IGN_W-1:0] wr_vs_ign,
    input wire [             1:0] op_s1,
    input wire [     ENTRIES-1:0] match_s1,
    input wire [     ENTRIES-1:0] victim_s1,
    input wire                    install_s1,
    input wire [     ENTRIES-1:0] ent_valid,
    input wire [   BSW_VPN_W-1:0] ent_vpn     [0:ENTRIES-1],
    input wire [BSW_L1_IGN_W-1:0] ent_ign     [0:ENTRIES-1],
    input wire [     ENTRIES-1:0] ent_virt,
    input wire [  BSW_VMID_W-1:0] ent_vmid    [0:ENTRIES-1],
    input wire [  BSW_ASID_W-1:0] ent_asid    [0:ENTRIES-1],
    input wire [     ENTRIES-1:0] ent_g,
    input wire [  BSW_MODE_W-1:0] ent_s1_mode [0:ENTRIES-1],
    input wire [  BSW_MODE_W-1:0] ent_s2_mode [0:ENTRIES-1]
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  // Compare a VPN under an ignore mask
  function automatic logic vpn_hit(input logic [BSW_VPN_W-1:0] a, input logic [BSW_VPN_W-1:0] b,
                                   input logic [BSW_L1_IGN_W-1:0] ign);
    vpn_hit = (a[37:27] == b[37:27]) && (ign[3] || (a[26:18] == b[26:18])) &&
        (ign[2] || (a[17:9] == b[17:9])) && (ign[1] || (a[8:4] == b[8:4])) &&
        (ign[0] || (a[3:0] == b[3:0]));
  endfunction

  // Find pairs of valid entries that one lookup can match
  logic overlap_bad;

  always_comb begin
    overlap_bad = 1'b0;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (ent_valid[a] && ent_valid[b] && (ent_virt[a] == ent_virt[b]) &&
            (ent_s1_mode[a] == ent_s1_mode[b]) && (ent_s2_mode[a] == ent_s2_mode[b]) &&
            (!ent_virt[a] || (ent_vmid[a] == ent_vmid[b])) &&
            (ent_g[a] || ent_g[b] || (ent_asid[a] == ent_asid[b])) &&
            vpn_hit(
                ent_vpn[a], ent_vpn[b], ent_ign[a] | ent_ign[b]
            ) && !((op_s1 == BSW_L1_OP_FILL) && install_s1 &&
                   ((victim_s1[a] && match_s1[b]) || (victim_s1[b] && match_s1[a])))) begin
          overlap_bad = 1'b1;
        end
      end
    end
  end

  a_array_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !overlap_bad)
  else $error("bsw_l1_array: two valid entries match one lookup");

  // Check the port rules the array proof assumes
  a_array_write_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> cmp_issue && (cmp_op == BSW_L1_OP_FILL) && (cmp_fill_ign == wr_ign) &&
      ((wr_vs_ign & wr_ign) == wr_ign))
  else $error("bsw_l1_array: a write without its fill on the compare port");

endmodule

`default_nettype wire
