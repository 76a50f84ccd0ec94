// L2 set-associative banks
`default_nettype none

module bsw_l2_sa #(
    parameter L2_ROWS = 64,
    parameter L2_WAYS = 8
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  sa_read_p1,
    input  wire [ BSW_VPN_W-1:0] sa_vpn_p1,
    input  wire                  sa_valid_p2,
    input  wire [           2:0] sa_op_p2,
    input  wire [ BSW_VPN_W-1:0] sa_vpn_p2,
    input  wire [ BSW_L2E_W-1:0] sa_key_p2,
    input  wire [BSW_FMSG_W-1:0] sa_fence,
    output wire                  sa_hit_p2,
    output wire [ BSW_L2E_W-1:0] sa_entry_p2,
    output wire [ 2*L2_WAYS-1:0] sa_hits_p2,
    input  wire                  sa_commit_p3,
    input  wire                  sa_flash
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam ROW_W = $clog2(L2_ROWS);
  localparam TAG_LSB = ROW_W + 1;
  localparam TAG_W = BSW_VPN_W - TAG_LSB;
  localparam WAY_W = TAG_W + BSW_L2E_W;
  localparam ROW_BITS = L2_WAYS * WAY_W;
  localparam ENTRIES = 2 * L2_ROWS * L2_WAYS;
  localparam WAY_IDX_W = (L2_WAYS > 1) ? $clog2(L2_WAYS) : 1;
  localparam H = BSW_L2_HASH_W;
  localparam T = BSW_L2_TAG_HASH_W;

  // Refuse sizes the index functions and the replacement counter cannot hold
  generate
    if (L2_ROWS < 16 || (L2_ROWS & (L2_ROWS - 1)) != 0) begin : g_bad_rows
      bsw_l2_rows_must_be_a_power_of_two_from_16 u_check ();
    end
    if (L2_WAYS < 2 || (L2_WAYS & (L2_WAYS - 1)) != 0) begin : g_bad_ways
      bsw_l2_ways_must_be_a_power_of_two_from_2 u_check ();
    end
  endgenerate

  // Index functions
  /* verilator lint_off UNUSEDSIGNAL */  // each takes a whole VPN and keeps its index bits
  function automatic [ROW_W-1:0] row_4k;
    input [BSW_VPN_W-1:0] vpn;
    reg [BSW_VPN_W-2:0] vpn_no_bank;
    begin
      vpn_no_bank = {vpn[BSW_VPN_W-1:5], vpn[3:0]};
      row_4k = vpn_no_bank[ROW_W-1:0];
    end
  endfunction

  function automatic [ROW_W-1:0] row_napot;
    input [BSW_VPN_W-1:0] vpn;
    begin
      row_napot = vpn[ROW_W+4:5];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [H-1:0] fold_asid;
    input [BSW_ASID_W-1:0] asid;
    begin
      fold_asid = asid[3:0] ^ asid[7:4] ^ asid[11:8] ^ asid[15:12];
    end
  endfunction

  function automatic [H-1:0] fold_vmid;
    input [BSW_VMID_W-1:0] vmid;
    begin
      fold_vmid = vmid[3:0] ^ vmid[7:4] ^ vmid[11:8] ^ {2'b00, vmid[13:12]};
    end
  endfunction

  // Hash the tag with the context that overlap compares exactly, except the ASID
  function automatic [T-1:0] fold_range;
    input [TAG_W-1:0] tag;
    input [BSW_L2E_W-1:0] key;
    reg [TAG_W+BSW_VMID_W+BSW_L2E_MODE_W+BSW_SPACE_W-1:0] bits;
    integer i;
    begin
      bits = {
        key[BSW_L2E_VIRT_BIT] ? key[BSW_L2E_VMID_LSB+:BSW_VMID_W] : {BSW_VMID_W{1'b0}},
        key[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W],
        key[BSW_L2E_SPACE_LSB+:BSW_SPACE_W],
        tag
      };
      fold_range = {T{1'b0}};
      for (i = 0; i < TAG_W + BSW_VMID_W + BSW_L2E_MODE_W + BSW_SPACE_W; i = i + 1) begin
        fold_range[i%T] = fold_range[i%T] ^ bits[i];
      end
    end
  endfunction

  // Entry context matches
  function automatic look_match;
    input [BSW_L2E_W-1:0] e;
    input [BSW_L2E_W-1:0] k;
    begin
      look_match = (e[BSW_L2E_VIRT_BIT] == k[BSW_L2E_VIRT_BIT]) &&
          (e[BSW_L2E_SPACE_LSB+:BSW_SPACE_W] == k[BSW_L2E_SPACE_LSB+:BSW_SPACE_W]) &&
          (e[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W] == k[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W]) &&
          (!k[BSW_L2E_VIRT_BIT] ||
           (e[BSW_L2E_VMID_LSB+:BSW_VMID_W] == k[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
          (e[BSW_L2E_G_BIT] || (e[BSW_L2E_ASID_LSB+:BSW_ASID_W] == k[BSW_L2E_ASID_LSB+:BSW_ASID_W]));
    end
  endfunction

  // The ASID is ignored when either entry is global, so no lookup can match both
  function automatic overlap_match;
    input [BSW_L2E_W-1:0] e;
    input [BSW_L2E_W-1:0] k;
    begin
      overlap_match = (e[BSW_L2E_VIRT_BIT] == k[BSW_L2E_VIRT_BIT]) &&
          (e[BSW_L2E_SPACE_LSB+:BSW_SPACE_W] == k[BSW_L2E_SPACE_LSB+:BSW_SPACE_W]) &&
          (e[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W] == k[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W]) &&
          (!k[BSW_L2E_VIRT_BIT] ||
           (e[BSW_L2E_VMID_LSB+:BSW_VMID_W] == k[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
          (e[BSW_L2E_G_BIT] || k[BSW_L2E_G_BIT] ||
           (e[BSW_L2E_ASID_LSB+:BSW_ASID_W] == k[BSW_L2E_ASID_LSB+:BSW_ASID_W]));
    end
  endfunction

  function automatic probe_match;
    input [BSW_L2E_W-1:0] e;
    input [BSW_FMSG_W-1:0] f;
    begin
      probe_match = !f[BSW_FMSG_NOP_BIT] && (e[BSW_L2E_VIRT_BIT] == f[BSW_FMSG_VIRT_BIT]) &&
          (!e[BSW_L2E_VIRT_BIT] || f[BSW_FMSG_ALL_VMID_BIT] ||
           (e[BSW_L2E_VMID_LSB+:BSW_VMID_W] == f[BSW_FMSG_VMID_LSB+:BSW_VMID_W])) &&
          (!f[BSW_FMSG_USE_ASID_BIT] ||
           (!e[BSW_L2E_G_BIT] && (e[BSW_L2E_ASID_LSB+:BSW_ASID_W] == f[BSW_FMSG_ASID_LSB+:BSW_ASID_W])));
    end
  endfunction

  // Per-entry flops
  reg  [  ENTRIES-1:0] ent_valid;
  reg  [  ENTRIES-1:0] ent_virt;
  reg  [  ENTRIES-1:0] ent_g;
  reg  [  ENTRIES-1:0] ent_split;
  reg  [ENTRIES*H-1:0] ent_ahash;
  reg  [ENTRIES*H-1:0] ent_vhash;
  reg  [  ENTRIES-1:0] ent_small;
  reg  [ENTRIES*T-1:0] ent_thash;
  reg  [WAY_IDX_W-1:0] bank_rr                              [0:1];

  // P3 state
  reg                  p3_write;
  reg                  p3_bank;
  reg  [    ROW_W-1:0] p3_row;
  reg  [    ROW_W-1:0] p3_row_4k;
  reg  [    ROW_W-1:0] p3_row_napot;
  reg                  p3_bank_4k;
  reg  [  L2_WAYS-1:0] p3_victim;
  reg  [  L2_WAYS-1:0] p3_clear_4k;
  reg  [  L2_WAYS-1:0] p3_clear_napot;
  reg  [ ROW_BITS-1:0] p3_row_data;
  reg                  p3_new_virt;
  reg                  p3_new_g;
  reg                  p3_new_split;
  reg  [        H-1:0] p3_new_ahash;
  reg  [        H-1:0] p3_new_vhash;
  reg                  p3_new_small;
  reg  [        T-1:0] p3_new_thash;
  reg                  p3_range;

  // RAM ports, one per bank
  wire [ ROW_BITS-1:0] ram_rdata                            [0:1];
  wire                 bank_4k_p1 = sa_vpn_p1[4];
  wire [    ROW_W-1:0] row_4k_p1 = row_4k(sa_vpn_p1);
  wire [    ROW_W-1:0] row_napot_p1 = row_napot(sa_vpn_p1);
  wire                 ram_write = sa_commit_p3 && p3_write;

  // Pad the row to whole RAM words of the macro width
  localparam RAM_WORDS = (ROW_BITS + BSW_L2_RAM_W - 1) / BSW_L2_RAM_W;
  localparam PAD_BITS = RAM_WORDS * BSW_L2_RAM_W;
  /* verilator lint_off UNUSEDSIGNAL */  // the padding above the row is written as zero and never read
  wire [PAD_BITS+ROW_BITS-1:0] write_wide = {{PAD_BITS{1'b0}}, p3_row_data};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAD_BITS-1:0] write_pad = write_wide[PAD_BITS-1:0];

  genvar b, c;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire                bank_write = ram_write && (p3_bank == b);
      wire [   ROW_W-1:0] bank_read_row = (bank_4k_p1 == b) ? row_4k_p1 : row_napot_p1;
      /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last word
      wire [PAD_BITS-1:0] bank_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      for (c = 0; c < RAM_WORDS; c = c + 1) begin : g_word
        bsw_ram_sp #(
            .WIDTH(BSW_L2_RAM_W),
            .DEPTH(L2_ROWS)
        ) u_ram (
            .clk  (clk),
            .en   (sa_read_p1 || bank_write),
            .we   (bank_write),
            .addr (bank_write ? p3_row : bank_read_row),
            .wdata(write_pad[c*BSW_L2_RAM_W+:BSW_L2_RAM_W]),
            .rdata(bank_rdata[c*BSW_L2_RAM_W+:BSW_L2_RAM_W])
        );
      end

      assign ram_rdata[b] = bank_rdata[ROW_BITS-1:0];
    end
  endgenerate

  // Split the two rows read for the op in P2
  wire                     bank_4k_p2 = sa_vpn_p2[4];
  wire [        ROW_W-1:0] row_4k_p2 = row_4k(sa_vpn_p2);
  wire [        ROW_W-1:0] row_napot_p2 = row_napot(sa_vpn_p2);
  wire [     ROW_BITS-1:0] data_4k = bank_4k_p2 ? ram_rdata[1] : ram_rdata[0];
  wire [     ROW_BITS-1:0] data_napot = bank_4k_p2 ? ram_rdata[0] : ram_rdata[1];
  wire [        TAG_W-1:0] tag_p2 = sa_vpn_p2[BSW_VPN_W-1:TAG_LSB];
  wire [ROW_W+WAY_IDX_W:0] base_4k = {bank_4k_p2, row_4k_p2, {WAY_IDX_W{1'b0}}};
  wire [ROW_W+WAY_IDX_W:0] base_napot = {!bank_4k_p2, row_napot_p2, {WAY_IDX_W{1'b0}}};
  wire [      L2_WAYS-1:0] valid_4k = ent_valid[base_4k+:L2_WAYS];
  wire [      L2_WAYS-1:0] valid_napot = ent_valid[base_napot+:L2_WAYS];

  wire                     op_look = sa_valid_p2 && (sa_op_p2 == BSW_L2_OP_LOOK);
  wire                     op_fill = sa_valid_p2 && (sa_op_p2 == BSW_L2_OP_FILL);
  wire                     op_install = sa_valid_p2 && (sa_op_p2 == BSW_L2_OP_INSTALL);
  wire                     op_probe = sa_valid_p2 && (sa_op_p2 == BSW_L2_OP_PROBE);

  reg  [      L2_WAYS-1:0] hit_4k;
  reg  [      L2_WAYS-1:0] hit_napot;
  reg  [      L2_WAYS-1:0] overlap_4k;
  reg  [      L2_WAYS-1:0] overlap_napot;
  reg  [      L2_WAYS-1:0] probe_4k;
  reg  [      L2_WAYS-1:0] probe_napot;
  reg  [    BSW_L2E_W-1:0] hit_entry;

  // Compare tags and context of both rows
  always @(*) begin : compare_rows
    integer w;
    hit_4k = {L2_WAYS{1'b0}};
    hit_napot = {L2_WAYS{1'b0}};
    overlap_4k = {L2_WAYS{1'b0}};
    overlap_napot = {L2_WAYS{1'b0}};
    probe_4k = {L2_WAYS{1'b0}};
    probe_napot = {L2_WAYS{1'b0}};
    hit_entry = {BSW_L2E_W{1'b0}};
    for (w = 0; w < L2_WAYS; w = w + 1) begin : way_cmp
      reg [WAY_W-1:0] way_4k;
      reg [WAY_W-1:0] way_napot;
      reg tag_4k;
      reg tag_napot;
      way_4k = data_4k[w*WAY_W+:WAY_W];
      way_napot = data_napot[w*WAY_W+:WAY_W];
      tag_4k = valid_4k[w] && (way_4k[BSW_L2E_W+:TAG_W] == tag_p2) &&
          (way_4k[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K);
      tag_napot = valid_napot[w] && (way_napot[BSW_L2E_W+:TAG_W] == tag_p2) &&
          (way_napot[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_64K);
      hit_4k[w] = tag_4k && look_match(way_4k[BSW_L2E_W-1:0], sa_key_p2);
      hit_napot[w] = tag_napot && look_match(way_napot[BSW_L2E_W-1:0], sa_key_p2);
      overlap_4k[w] = tag_4k && overlap_match(way_4k[BSW_L2E_W-1:0], sa_key_p2);
      overlap_napot[w] = tag_napot && overlap_match(way_napot[BSW_L2E_W-1:0], sa_key_p2);
      probe_4k[w] = tag_4k && probe_match(way_4k[BSW_L2E_W-1:0], sa_fence);
      probe_napot[w] = tag_napot && probe_match(way_napot[BSW_L2E_W-1:0], sa_fence);
      if (hit_4k[w]) hit_entry = hit_entry | way_4k[BSW_L2E_W-1:0];
      if (hit_napot[w]) hit_entry = hit_entry | way_napot[BSW_L2E_W-1:0];
    end
  end

  assign sa_hit_p2   = op_look && |{hit_4k, hit_napot};
  assign sa_entry_p2 = hit_entry;
  assign sa_hits_p2  = op_look ? {hit_napot, hit_4k} : {2 * L2_WAYS{1'b0}};

  // Choose the way a fill replaces
  wire [L2_WAYS-1:0] write_overlap = op_install ? overlap_napot : overlap_4k;
  wire [L2_WAYS-1:0] write_valid = op_install ? valid_napot : valid_4k;
  wire write_bank = op_install ? !bank_4k_p2 : bank_4k_p2;
  wire [ROW_BITS-1:0] write_old = op_install ? data_napot : data_4k;
  wire [L2_WAYS-1:0] free_ways = ~write_valid;
  wire [L2_WAYS-1:0] first_overlap = write_overlap & (~write_overlap + 1'b1);
  wire [L2_WAYS-1:0] first_free = free_ways & (~free_ways + 1'b1);
  wire [L2_WAYS-1:0] rr_way = {{(L2_WAYS - 1) {1'b0}}, 1'b1} << bank_rr[write_bank];
  wire [L2_WAYS-1:0] victim = (|write_overlap) ? first_overlap : (|free_ways) ? first_free : rr_way;

  reg [ROW_BITS-1:0] merged_row;
  always @(*) begin : merge_row
    integer w;
    merged_row = write_old;
    for (w = 0; w < L2_WAYS; w = w + 1) begin
      if (victim[w]) merged_row[w*WAY_W+:WAY_W] = {tag_p2, sa_key_p2};
    end
  end

  // Register the P3 actions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_write <= 1'b0;
      p3_bank <= 1'b0;
      p3_row <= {ROW_W{1'b0}};
      p3_row_4k <= {ROW_W{1'b0}};
      p3_row_napot <= {ROW_W{1'b0}};
      p3_bank_4k <= 1'b0;
      p3_victim <= {L2_WAYS{1'b0}};
      p3_clear_4k <= {L2_WAYS{1'b0}};
      p3_clear_napot <= {L2_WAYS{1'b0}};
      p3_new_virt <= 1'b0;
      p3_new_g <= 1'b0;
      p3_new_split <= 1'b0;
      p3_new_ahash <= {H{1'b0}};
      p3_new_vhash <= {H{1'b0}};
      p3_new_small <= 1'b0;
      p3_new_thash <= {T{1'b0}};
      p3_range <= 1'b0;
    end else begin
      p3_write <= op_fill || op_install;
      p3_bank <= write_bank;
      p3_row <= op_install ? row_napot_p2 : row_4k_p2;
      p3_row_4k <= row_4k_p2;
      p3_row_napot <= row_napot_p2;
      p3_bank_4k <= bank_4k_p2;
      p3_victim <= victim;
      p3_clear_4k <= op_fill ? overlap_4k : op_probe ? probe_4k : {L2_WAYS{1'b0}};
      p3_clear_napot <= (op_fill || op_install) ? overlap_napot :
                        op_probe ? probe_napot : {L2_WAYS{1'b0}};
      p3_new_virt <= sa_key_p2[BSW_L2E_VIRT_BIT];
      p3_new_g <= sa_key_p2[BSW_L2E_G_BIT];
      p3_new_split <= sa_key_p2[BSW_L2E_VIRT_BIT] &&
                      (sa_key_p2[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W] >
                       sa_key_p2[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]);
      p3_new_ahash <= fold_asid(sa_key_p2[BSW_L2E_ASID_LSB+:BSW_ASID_W]);
      p3_new_vhash <= fold_vmid(sa_key_p2[BSW_L2E_VMID_LSB+:BSW_VMID_W]);
      p3_new_small <= (sa_key_p2[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K);
      p3_new_thash <= fold_range(tag_p2, sa_key_p2);
      p3_range <= op_install;
    end
  end

  // Row data needs no reset
  always @(posedge clk) begin
    p3_row_data <= merged_row;
  end

  // Advance the replacement pointer of the written bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_rr[0] <= {WAY_IDX_W{1'b0}};
      bank_rr[1] <= {WAY_IDX_W{1'b0}};
    end else if (ram_write) begin
      bank_rr[p3_bank] <= bank_rr[p3_bank] + 1'b1;
    end
  end

  // Flash clear by the flops
  wire           f_nop = sa_fence[BSW_FMSG_NOP_BIT];
  wire           f_virt = sa_fence[BSW_FMSG_VIRT_BIT];
  wire           f_gstage = sa_fence[BSW_FMSG_GSTAGE_BIT];
  wire           f_use_addr = sa_fence[BSW_FMSG_USE_ADDR_BIT];
  wire           f_use_asid = sa_fence[BSW_FMSG_USE_ASID_BIT];
  wire           f_all_vmid = sa_fence[BSW_FMSG_ALL_VMID_BIT];
  wire [  H-1:0] f_ahash = fold_asid(sa_fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W]);
  wire [  H-1:0] f_vhash = fold_vmid(sa_fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W]);

  // Rows of a NAPOT range share the 4 KiB row bits above bit 3
  wire [ROW_W:0] range_group = {1'b0, p3_row_4k} >> 4;

  genvar bk, rw, wy;
  generate
    for (bk = 0; bk < 2; bk = bk + 1) begin : g_flop_bank
      for (rw = 0; rw < L2_ROWS; rw = rw + 1) begin : g_flop_row
        for (wy = 0; wy < L2_WAYS; wy = wy + 1) begin : g_flop_way
          localparam e = (bk * L2_ROWS + rw) * L2_WAYS + wy;
          localparam [0:0] ENT_BANK = bk;
          localparam [ROW_W-1:0] ENT_ROW = rw;
          localparam ENT_WAY = wy;
          localparam [ROW_W:0] ENT_GROUP = rw >> 4;

          wire virt_ok = (ent_virt[e] == f_virt);
          wire vmid_ok = !ent_virt[e] || f_all_vmid || (ent_vhash[e*H+:H] == f_vhash);
          wire asid_ok = !f_use_asid || (!ent_g[e] && (ent_ahash[e*H+:H] == f_ahash));
          wire flash_hit = sa_flash && !f_nop && virt_ok && vmid_ok &&
                       (f_gstage || (asid_ok && (!f_use_addr || (f_virt && ent_split[e]))));

          wire at_4k = (p3_bank_4k == ENT_BANK) && (p3_row_4k == ENT_ROW);
          wire at_napot = (p3_bank_4k != ENT_BANK) && (p3_row_napot == ENT_ROW);
          wire commit_clear = sa_commit_p3 && ((at_4k && p3_clear_4k[ENT_WAY]) ||
                                           (at_napot && p3_clear_napot[ENT_WAY]));
          wire commit_set = ram_write && (p3_bank == ENT_BANK) && (p3_row == ENT_ROW) &&
                        p3_victim[ENT_WAY];

          // Clear the 4 KiB entries of a NAPOT install's range by the flops
          wire at_range = (p3_bank_4k == ENT_BANK) && (range_group == ENT_GROUP);
          wire range_ctx = (ent_virt[e] == p3_new_virt) &&
                       (!ent_virt[e] || (ent_vhash[e*H+:H] == p3_new_vhash)) &&
                       (ent_g[e] || p3_new_g || (ent_ahash[e*H+:H] == p3_new_ahash));
          wire range_clear = sa_commit_p3 && p3_range && at_range && ent_small[e] &&
                         (ent_thash[e*T+:T] == p3_new_thash) && range_ctx;

          // A fill wins over a clear in the same cycle, because its own rule-2 check saw the fence
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              ent_valid[e] <= 1'b0;
              ent_virt[e] <= 1'b0;
              ent_g[e] <= 1'b0;
              ent_split[e] <= 1'b0;
              ent_ahash[e*H+:H] <= {H{1'b0}};
              ent_vhash[e*H+:H] <= {H{1'b0}};
              ent_small[e] <= 1'b0;
              ent_thash[e*T+:T] <= {T{1'b0}};
            end else if (commit_set) begin
              ent_valid[e] <= 1'b1;
              ent_virt[e] <= p3_new_virt;
              ent_g[e] <= p3_new_g;
              ent_split[e] <= p3_new_split;
              ent_ahash[e*H+:H] <= p3_new_ahash;
              ent_vhash[e*H+:H] <= p3_new_vhash;
              ent_small[e] <= p3_new_small;
              ent_thash[e*T+:T] <= p3_new_thash;
            end else if (flash_hit || commit_clear || range_clear) begin
              ent_valid[e] <= 1'b0;
            end
          end
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
