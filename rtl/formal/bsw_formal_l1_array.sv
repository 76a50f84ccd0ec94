// L1 entry array formal checks
`default_nettype none

module bsw_formal_l1_array #(
    parameter ENTRIES = 2
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    cmp_issue,
    input wire [             1:0] cmp_op,
    input wire [BSW_L1_IGN_W-1:0] cmp_fill_ign,
    input wire                    wr_en,
    input wire [BSW_L1_IGN_W-1:0] wr_ign,
    input wire [BSW_L1_IGN_W-1:0] wr_vs_ign,
    input wire [  BSW_MODE_W-1:0] ctx_satp_mode,
    input wire [  BSW_ASID_W-1:0] ctx_satp_asid,
    input wire [  BSW_MODE_W-1:0] ctx_vsatp_mode,
    input wire [  BSW_ASID_W-1:0] ctx_vsatp_asid,
    input wire [  BSW_MODE_W-1:0] ctx_hgatp_mode,
    input wire [  BSW_VMID_W-1:0] ctx_hgatp_vmid,
    input wire                    s1_virt,
    input wire [   BSW_VPN_W-1:0] cmp_vpn,
    input wire [             1:0] op_s1,
    input wire [     ENTRIES-1:0] match_s1,
    input wire [     ENTRIES-1:0] victim_s1,
    input wire                    install_s1,
    input wire [     ENTRIES-1:0] ent_valid,
    input wire [   BSW_VPN_W-1:0] ent_vpn       [0:ENTRIES-1],
    input wire [BSW_L1_IGN_W-1:0] ent_ign       [0:ENTRIES-1],
    input wire [     ENTRIES-1:0] ent_virt,
    input wire [  BSW_VMID_W-1:0] ent_vmid      [0:ENTRIES-1],
    input wire [  BSW_ASID_W-1:0] ent_asid      [0:ENTRIES-1],
    input wire [     ENTRIES-1:0] ent_g,
    input wire [  BSW_MODE_W-1:0] ent_s1_mode   [0:ENTRIES-1],
    input wire [  BSW_MODE_W-1:0] ent_s2_mode   [0:ENTRIES-1]
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  integer i;
  integer j;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Constrain the port as bsw_l1 drives it
  // A write comes only with a fill on the compare port, and the fill is compared under its own
  // page size. Inside the cluster top the L1 drives the port, so the rules are proved there.
  always @(*) begin
    if (rst_n && wr_en) begin
`ifdef BSW_FORMAL_TOP
      assert (cmp_issue && (cmp_op == BSW_L1_OP_FILL));
      assert (cmp_fill_ign == wr_ign);
      assert ((wr_vs_ign & wr_ign) == wr_ign);
`else
      assume (cmp_issue && (cmp_op == BSW_L1_OP_FILL));
      assume (cmp_fill_ign == wr_ign);
      assume ((wr_vs_ign & wr_ign) == wr_ign);
`endif
    end
  end

  // Compare a VPN under an ignore mask
  function automatic vpn_hit(input [BSW_VPN_W-1:0] a, input [BSW_VPN_W-1:0] b,
                             input [BSW_L1_IGN_W-1:0] ign);
    vpn_hit = (a[37:27] == b[37:27]) && (ign[3] || (a[26:18] == b[26:18])) &&
        (ign[2] || (a[17:9] == b[17:9])) && (ign[1] || (a[8:4] == b[8:4])) &&
        (ign[0] || (a[3:0] == b[3:0]));
  endfunction

  // Decide whether two entries can match one lookup
  function automatic overlap(input integer a, input integer b);
    overlap = (ent_virt[a] == ent_virt[b]) && (ent_s1_mode[a] == ent_s1_mode[b]) &&
        (ent_s2_mode[a] == ent_s2_mode[b]) && (!ent_virt[a] || (ent_vmid[a] == ent_vmid[b])) &&
        (ent_g[a] || ent_g[b] || (ent_asid[a] == ent_asid[b])) &&
        vpn_hit(ent_vpn[a], ent_vpn[b], ent_ign[a] | ent_ign[b]);
  endfunction

  // Keep the key of the lookup for its second stage
  reg [ BSW_VPN_W-1:0] key_vpn_q;
  reg [BSW_MODE_W-1:0] key_satp_mode_q;
  reg [BSW_ASID_W-1:0] key_satp_asid_q;
  reg [BSW_MODE_W-1:0] key_vsatp_mode_q;
  reg [BSW_ASID_W-1:0] key_vsatp_asid_q;
  reg [BSW_MODE_W-1:0] key_hgatp_mode_q;
  reg [BSW_VMID_W-1:0] key_hgatp_vmid_q;

  always @(posedge clk) begin
    key_vpn_q        <= cmp_vpn;
    key_satp_mode_q  <= ctx_satp_mode;
    key_satp_asid_q  <= ctx_satp_asid;
    key_vsatp_mode_q <= ctx_vsatp_mode;
    key_vsatp_asid_q <= ctx_vsatp_asid;
    key_hgatp_mode_q <= ctx_hgatp_mode;
    key_hgatp_vmid_q <= ctx_hgatp_vmid;
  end

  // Find the entries that match the lookup in the second stage
  reg [ENTRIES-1:0] lookup_hit;
  reg               ctx_v0;
  reg               ctx_v1;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ctx_v0 = !ent_virt[i] && (ent_s1_mode[i] == key_satp_mode_q) &&
          (ent_s2_mode[i] == BSW_MODE_BARE) && (ent_g[i] || (ent_asid[i] == key_satp_asid_q));
      ctx_v1 = ent_virt[i] && (ent_vmid[i] == key_hgatp_vmid_q) &&
          (ent_s1_mode[i] == key_vsatp_mode_q) && (ent_s2_mode[i] == key_hgatp_mode_q) &&
          (ent_g[i] || (ent_asid[i] == key_vsatp_asid_q));
      lookup_hit[i] = ent_valid[i] && vpn_hit(key_vpn_q, ent_vpn[i], ent_ign[i]) &&
          (s1_virt ? ctx_v1 : ctx_v0);
    end
  end

  // No lookup matches two entries
  // Overlapping entries exist only while the fill that made the second one clears the first.
  always @(*) begin
`ifdef BSW_CHECK_MATCH
    if (rst_n) begin
      if (op_s1 == BSW_L1_OP_LOOKUP) begin
        assert ((lookup_hit & (lookup_hit - 1'b1)) == {ENTRIES{1'b0}});
      end
      for (i = 0; i < ENTRIES; i = i + 1) begin
        for (j = i + 1; j < ENTRIES; j = j + 1) begin
          assert (!(ent_valid[i] && ent_valid[j] && overlap(i, j)) ||
                  ((op_s1 == BSW_L1_OP_FILL) && install_s1 &&
                   ((victim_s1[i] && match_s1[j]) || (victim_s1[j] && match_s1[i]))));
        end
      end
    end
`endif
  end

endmodule

`default_nettype wire
