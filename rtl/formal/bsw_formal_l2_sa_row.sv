// L2 bank watched-row formal checks
`default_nettype none

module bsw_formal_l2_sa_row #(
    parameter L2_ROWS = 16,
    parameter L2_WAYS = 2
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [2*L2_ROWS*L2_WAYS-1:0] ent_valid,
    input wire [        2*L2_WAYS-1:0] sa_hits_p2,
    input wire                         sa_read_p1,
    input wire [        BSW_VPN_W-1:0] sa_vpn_p1,
    input wire                         sa_valid_p2,
    input wire [                  2:0] sa_op_p2,
    input wire [        BSW_VPN_W-1:0] sa_vpn_p2,
    input wire [        BSW_L2E_W-1:0] sa_key_p2,
    input wire [         ROW_BITS-1:0] ram_rdata_0,
    input wire [         ROW_BITS-1:0] ram_rdata_1,
    input wire [          ENTRIES-1:0] ent_virt,
    input wire [          ENTRIES-1:0] ent_g,
    input wire [        ENTRIES*H-1:0] ent_ahash,
    input wire [        ENTRIES*H-1:0] ent_vhash,
    input wire [          ENTRIES-1:0] ent_small,
    input wire [        ENTRIES*T-1:0] ent_thash,
    input wire                         p3_write,
    input wire                         p3_range,
    input wire                         p3_bank,
    input wire [            ROW_W-1:0] p3_row,
    input wire                         p3_bank_4k,
    input wire [            ROW_W-1:0] p3_row_4k,
    input wire [            ROW_W-1:0] p3_row_napot,
    input wire [          L2_WAYS-1:0] p3_victim,
    input wire [          L2_WAYS-1:0] p3_clear_4k,
    input wire [          L2_WAYS-1:0] p3_clear_napot,
    input wire [         ROW_BITS-1:0] p3_row_data,
    input wire                         p3_new_virt,
    input wire                         p3_new_g,
    input wire [                H-1:0] p3_new_ahash,
    input wire [                H-1:0] p3_new_vhash,
    input wire                         p3_new_small,
    input wire [                T-1:0] p3_new_thash
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam ROW_W = $clog2(L2_ROWS);
  localparam TAG_LSB = ROW_W + 1;
  localparam TAG_W = BSW_VPN_W - TAG_LSB;
  localparam WAY_W = TAG_W + BSW_L2E_W;
  localparam ROW_BITS = L2_WAYS * WAY_W;
  localparam RAM_WORDS = (ROW_BITS + BSW_L2_RAM_W - 1) / BSW_L2_RAM_W;
  localparam ENTRIES = 2 * L2_ROWS * L2_WAYS;
  localparam WATCHED = 2 * L2_WAYS;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam H = BSW_L2_HASH_W;
  localparam T = BSW_L2_TAG_HASH_W;
  localparam CTX_W = BSW_VMID_W + BSW_L2E_MODE_W + BSW_SPACE_W;

  // The banks keep every VPN bit from 16 rows up, and the placement below relies on it
  generate
    if (L2_ROWS < 16) begin : g_rows_checked
      bsw_formal_l2_sa_row_needs_16_rows u_rows ();
    end
  endgenerate

  integer k;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Place an entry as {live, care, page} from its tag, size, bank and row. A 4 KiB entry has
  // its row in bits 3 to 0 and 5 up, and its bank in bit 4. A NAPOT entry has its row from bit 5
  // up, shared with the low tag bits, and the other bank in bit 4. A NAPOT entry whose row and
  // tag disagree is never looked up, so it is not live.
  function automatic [2*BSW_VPN_W:0] place(input [TAG_W-1:0] tag, input [BSW_SIZE_W-1:0] size,
                                           input bank, input [ROW_W-1:0] row);
    reg [BSW_VPN_W-1:0] row_wide;
    reg [BSW_VPN_W-1:0] bank_wide;
    reg [BSW_VPN_W-1:0] page;
    reg [BSW_VPN_W-1:0] care;
    reg live;
    begin
      row_wide = {{(BSW_VPN_W - ROW_W) {1'b0}}, row};
      bank_wide = {{(BSW_VPN_W - 1) {1'b0}}, bank};
      page = {tag, {TAG_LSB{1'b0}}};
      if (size == BSW_SIZE_4K) begin
        page = page | ((row_wide >> 4) << 5) | (bank_wide << 4) | (row_wide & 15);
        care = {BSW_VPN_W{1'b1}};
        live = 1'b1;
      end else begin
        page = page | ((row_wide & ((1 << (ROW_W - 4)) - 1)) << 5) | ((bank_wide ^ 1) << 4);
        care = {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
        live = (size == BSW_SIZE_64K) && (tag[3:0] == (row >> (ROW_W - 4)));
      end
      place = {live, care, page};
    end
  endfunction

  // Decide whether one lookup can match two placed entries
  function automatic overlap(input [2*BSW_VPN_W:0] pa, input [BSW_L2E_W-1:0] da,
                             input [2*BSW_VPN_W:0] pz, input [BSW_L2E_W-1:0] dz);
    begin
      overlap = pa[2*BSW_VPN_W] && pz[2*BSW_VPN_W] &&
          (((pa[BSW_VPN_W-1:0] ^ pz[BSW_VPN_W-1:0]) & pa[2*BSW_VPN_W-1:BSW_VPN_W] &
            pz[2*BSW_VPN_W-1:BSW_VPN_W]) == {BSW_VPN_W{1'b0}}) &&
          (da[BSW_L2E_VIRT_BIT] == dz[BSW_L2E_VIRT_BIT]) &&
          (da[BSW_L2E_SPACE_LSB+:BSW_SPACE_W] == dz[BSW_L2E_SPACE_LSB+:BSW_SPACE_W]) &&
          (da[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W] == dz[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W]) &&
          (!da[BSW_L2E_VIRT_BIT] ||
           (da[BSW_L2E_VMID_LSB+:BSW_VMID_W] == dz[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
          (da[BSW_L2E_G_BIT] || dz[BSW_L2E_G_BIT] ||
           (da[BSW_L2E_ASID_LSB+:BSW_ASID_W] == dz[BSW_L2E_ASID_LSB+:BSW_ASID_W]));
    end
  endfunction

  // Fold the ASID and VMID as the fence flops keep them
  function automatic [H-1:0] hash_asid(input [BSW_ASID_W-1:0] asid);
    begin
      hash_asid = asid[3:0] ^ asid[7:4] ^ asid[11:8] ^ asid[15:12];
    end
  endfunction

  function automatic [H-1:0] hash_vmid(input [BSW_VMID_W-1:0] vmid);
    reg [15:0] wide;
    begin
      wide = {2'b00, vmid};
      hash_vmid = wide[3:0] ^ wide[7:4] ^ wide[11:8] ^ wide[15:12];
    end
  endfunction

  // Fold the tag and context into the range hash, in slices of T bits from the tag up
  function automatic [T-1:0] hash_range(input [TAG_W-1:0] tag, input [BSW_L2E_W-1:0] data);
    reg [TAG_W+CTX_W+T-1:0] bits;
    integer n;
    begin
      bits = {
        {T{1'b0}},
        data[BSW_L2E_VIRT_BIT] ? data[BSW_L2E_VMID_LSB+:BSW_VMID_W] : {BSW_VMID_W{1'b0}},
        data[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W],
        data[BSW_L2E_SPACE_LSB+:BSW_SPACE_W],
        tag
      };
      hash_range = {T{1'b0}};
      for (n = 0; n < TAG_W + CTX_W; n = n + T) hash_range = hash_range ^ bits[n+:T];
    end
  endfunction

  // Index functions of a VPN, as {bank, row}
  function automatic [ROW_W:0] home_4k(input [BSW_VPN_W-1:0] vpn);
    reg [BSW_VPN_W-1:0] low;
    begin
      low = ((vpn >> 5) << 4) | (vpn & 15);
      home_4k = {vpn[4], low[ROW_W-1:0]};
    end
  endfunction

  function automatic [ROW_W:0] home_napot(input [BSW_VPN_W-1:0] vpn);
    reg [BSW_VPN_W-1:0] high;
    begin
      high = vpn >> 5;
      home_napot = {!vpn[4], high[ROW_W-1:0]};
    end
  endfunction

  // Keep the last read and the VPN and key of the operation in P3
  reg read_q;
  reg [BSW_VPN_W-1:0] read_vpn;
  reg [BSW_VPN_W-1:0] p3_vpn;
  reg [BSW_L2E_W-1:0] p3_key;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= 1'b0;
    else read_q <= sa_read_p1;
  end

  always @(posedge clk) begin
    read_vpn <= sa_vpn_p1;
    p3_vpn   <= sa_vpn_p2;
    p3_key   <= sa_key_p2;
  end

  // Select the rows that the operation in P2 read
  wire [ROW_W:0] read_4k = home_4k(sa_vpn_p2);
  wire [ROW_W:0] read_napot = home_napot(sa_vpn_p2);

  wire p2_reads = sa_valid_p2 && (sa_op_p2 != BSW_L2_OP_CAMFILL);
  wire p2_look = sa_valid_p2 && (sa_op_p2 == BSW_L2_OP_LOOK);
  wire p2_fill = sa_valid_p2 && (sa_op_p2 == BSW_L2_OP_FILL);
  wire p2_install = sa_valid_p2 && (sa_op_p2 == BSW_L2_OP_INSTALL);
  wire [BSW_SIZE_W-1:0] p2_size = sa_key_p2[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
  wire [ROW_W:0] p3_loc = {p3_bank, p3_row};
  wire p2_meets_p3 = (read_4k == p3_loc) || (read_napot == p3_loc);

  // Place the entry that the write in P3 installs
  wire [TAG_W-1:0] new_tag = p3_vpn[BSW_VPN_W-1:TAG_LSB];
  wire [BSW_SIZE_W-1:0] new_size = p3_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
  wire [2*BSW_VPN_W:0] new_place = place(new_tag, new_size, p3_bank, p3_row);
  wire [ROW_W:0] new_4k = home_4k(p3_vpn);
  wire [ROW_W:0] new_napot = home_napot(p3_vpn);
  wire [WAY_W-1:0] new_way = {new_tag, p3_key};
  reg [ROW_BITS-1:0] victim_mask;
  reg [ROW_BITS-1:0] new_row;

  always @(*) begin
    for (k = 0; k < L2_WAYS; k = k + 1) begin
      victim_mask[k*WAY_W+:WAY_W] = {WAY_W{p3_victim[k]}};
      new_row[k*WAY_W+:WAY_W] = new_way;
    end
  end

  // Hash the new key as the entry flops keep it
  wire [H-1:0] new_ahash = hash_asid(p3_key[BSW_L2E_ASID_LSB+:BSW_ASID_W]);
  wire [H-1:0] new_vhash = hash_vmid(p3_key[BSW_L2E_VMID_LSB+:BSW_VMID_W]);
  wire [T-1:0] new_thash = hash_range(new_tag, p3_key);
  wire new_flops_agree = (p3_new_virt == p3_key[BSW_L2E_VIRT_BIT]) &&
      (p3_new_g == p3_key[BSW_L2E_G_BIT]) && (p3_new_ahash == new_ahash) &&
      (p3_new_vhash == new_vhash) && (p3_new_small == (new_size == BSW_SIZE_4K)) &&
      (p3_new_thash == new_thash);
  wire new_placed = (p3_loc == (p3_range ? new_napot : new_4k)) &&
      ({p3_bank_4k, p3_row_4k} == new_4k) && ({!p3_bank_4k, p3_row_napot} == new_napot) &&
      (new_size == (p3_range ? BSW_SIZE_64K : BSW_SIZE_4K));

  // Read the watched row of each bank from the RAM stand-in
  // Each RAM word draws its own watched row, so the words of a bank are tied to the row of its
  // first word below. The two banks watch rows chosen independently.
  wire [ROW_W-1:0] watch_row[0:1];
  wire [ROW_BITS-1:0] watch_data[0:1];
  wire [1:0] watch_tied;
  wire [1:0] watch_fresh;
  wire [1:0] watch_kept;
  wire [1:0] watch_read;

  genvar b, c, w;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_watch_bank
      wire [RAM_WORDS*BSW_L2_RAM_W-1:0] words;
      wire [RAM_WORDS-1:0] tied;
      wire [ROW_BITS-1:0] rdata = b ? ram_rdata_1 : ram_rdata_0;

      for (c = 0; c < RAM_WORDS; c = c + 1) begin : g_watch_word
        assign words[c*BSW_L2_RAM_W+:BSW_L2_RAM_W] = g_bank[b].g_word[c].u_ram.u_model.watch_word;
        assign tied[c] = (g_bank[b].g_word[c].u_ram.u_model.watch_addr ==
                          g_bank[b].g_word[0].u_ram.u_model.watch_addr);
      end

      assign watch_row[b]  = g_bank[b].g_word[0].u_ram.u_model.watch_addr;
      assign watch_data[b] = words[ROW_BITS-1:0];
      assign watch_tied[b] = &tied;

      // Compare the watched row with the read data and with the row that P3 writes
      localparam [0:0] BANK = b;
      assign watch_read[b] = (read_4k == {BANK, watch_row[b]}) ||
          (read_napot == {BANK, watch_row[b]});
      assign watch_fresh[b] = !watch_read[b] || (rdata == watch_data[b]);
      assign watch_kept[b] = (p3_loc != {BANK, watch_row[b]}) ||
          ((p3_row_data & ~victim_mask) == (watch_data[b] & ~victim_mask));
    end
  endgenerate

  // Gather the watched entries, way w of bank b as entry b * L2_WAYS + w
  wire [BSW_L2E_W-1:0] ent_data[0:WATCHED-1];
  wire [2*BSW_VPN_W:0] ent_place[0:WATCHED-1];
  wire [WATCHED-1:0] ent_live;
  wire [WATCHED-1:0] ent_unmarked;
  wire [WATCHED-1:0] ent_agree;
  wire [WATCHED-1:0] ent_on;
  wire [WATCHED-1:0] ent_met;
  wire [WATCHED-1:0] ent_is_4k;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_entry_bank
      for (w = 0; w < L2_WAYS; w = w + 1) begin : g_entry_way
        localparam n = b * L2_WAYS + w;
        localparam [0:0] BANK = b;
        wire [INDEX_W-1:0] e = (b * L2_ROWS + watch_row[b]) * L2_WAYS + w;
        wire [WAY_W-1:0] way = watch_data[b][w*WAY_W+:WAY_W];
        wire is_4k = (way[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K);

        assign ent_data[n] = way[BSW_L2E_W-1:0];
        assign ent_place[n] = place(
            way[BSW_L2E_W+:TAG_W], way[BSW_L2E_SIZE_LSB+:BSW_SIZE_W], BANK, watch_row[b]
        );
        assign ent_on[n] = ent_valid[e];
        assign ent_live[n] = ent_valid[e] && ent_place[n][2*BSW_VPN_W];

        // Mark the entry as replaced or cleared by the write in P3
        wire at_victim = (p3_bank == b) && (p3_row == watch_row[b]) && p3_victim[w];
        wire at_4k = (p3_bank_4k == b) && (p3_row_4k == watch_row[b]) && p3_clear_4k[w];
        wire at_napot = (p3_bank_4k != b) && (p3_row_napot == watch_row[b]) && p3_clear_napot[w];
        wire in_range = p3_range && is_4k;
        assign ent_met[n] = ent_valid[e] && overlap(ent_place[n], ent_data[n], new_place, p3_key);
        assign ent_unmarked[n] = ent_met[n] && !(at_victim || at_4k || at_napot || in_range);
        assign ent_is_4k[n] = is_4k;

        // Compare the flops of the entry with its RAM word
        wire [H-1:0] ahash = hash_asid(way[BSW_L2E_ASID_LSB+:BSW_ASID_W]);
        wire [H-1:0] vhash = hash_vmid(way[BSW_L2E_VMID_LSB+:BSW_VMID_W]);
        wire [T-1:0] thash = hash_range(way[BSW_L2E_W+:TAG_W], way[BSW_L2E_W-1:0]);
        assign ent_agree[n] = (ent_virt[e] == way[BSW_L2E_VIRT_BIT]) &&
            (ent_g[e] == way[BSW_L2E_G_BIT]) && (ent_ahash[e*H+:H] == ahash) &&
            (ent_vhash[e*H+:H] == vhash) && (ent_small[e] == is_4k) &&
            (ent_thash[e*T+:T] == thash);
      end
    end
  endgenerate

  // Tie the RAM words of each bank to one watched row
  always @(*) begin
    p_watch_tied : assume (watch_tied == 2'b11);
  end

  // Assume the port rules that the slice pipeline keeps
  // Task top_match match proves them on the cluster top with bsw_formal_l2_pipe.
  always @(*) begin
    if (rst_n) begin
      p_read_follows : assume (!p2_reads || (read_q && (read_vpn == sa_vpn_p2)));
      p_read_bubble : assume (!(p3_write && sa_read_p1));
      p_fill_size : assume (!p2_fill || (p2_size == BSW_SIZE_4K));
      p_install_size : assume (!p2_install || (p2_size == BSW_SIZE_64K));
      p_row_interlock : assume (!(p3_write && (p2_fill || p2_install) && p2_meets_p3));
    end
  end

  // Check that no two valid watched entries match one lookup and no lookup hits two ways
  genvar x, z;
  generate
    for (x = 0; x < WATCHED; x = x + 1) begin : g_pair_first
      for (z = x + 1; z < WATCHED; z = z + 1) begin : g_pair_second
        always @(*) begin
          if (rst_n) begin
            p_no_overlap :
            assert (!(ent_live[x] && ent_live[z] && overlap(
                ent_place[x], ent_data[x], ent_place[z], ent_data[z]
            )));
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      p_single_hit :
      assert (!(p2_look && (watch_read == 2'b11)) ||
              ((sa_hits_p2 & (sa_hits_p2 - 1'b1)) == {2 * L2_WAYS{1'b0}}));
    end
  end

  // Check the lemmas on the watched rows
  generate
    for (x = 0; x < 2; x = x + 1) begin : g_row_lemma
      always @(*) begin
        if (rst_n) begin
          p_read_current : assert (!p2_reads || watch_fresh[x]);
          p_write_row : assert (!p3_write || watch_kept[x]);
        end
      end
    end
  endgenerate

  // Check the lemmas on the write in P3
  always @(*) begin
    if (rst_n) begin
      p_range_write : assert (!p3_range || p3_write);
      p_write_way :
      assert (!p3_write || ((p3_victim != {L2_WAYS{1'b0}}) &&
                            ((p3_victim & (p3_victim - 1'b1)) == {L2_WAYS{1'b0}})));
      p_write_place : assert (!p3_write || new_placed);
      p_write_flops : assert (!p3_write || new_flops_agree);
      p_write_data : assert (!p3_write || ((p3_row_data & victim_mask) == (new_row & victim_mask)));
    end
  end

  // Check the lemmas on the watched entries
  generate
    for (x = 0; x < WATCHED; x = x + 1) begin : g_entry_lemma
      always @(*) begin
        if (rst_n) begin
          p_write_marks : assert (!(p3_write && ent_unmarked[x]));
          p_flops_agree : assert (!ent_on[x] || ent_agree[x]);
        end
      end
    end
  endgenerate

  // Reach valid entries in both watched rows, a hit there and fills over valid entries
  always @(*) begin
`ifdef BSW_COVER_WATCH
    if (rst_n) begin
      cover ((ent_on[L2_WAYS-1:0] != {L2_WAYS{1'b0}}) && (ent_on[WATCHED-1:L2_WAYS] != {L2_WAYS{1'b0}}));
      cover (p2_look && (watch_read == 2'b11) && (sa_hits_p2 != {2 * L2_WAYS{1'b0}}));
      cover (p3_write && !p3_range && (ent_met != {WATCHED{1'b0}}));
      cover (p3_write && p3_range && ((ent_met & ent_is_4k) != {WATCHED{1'b0}}));
      cover (p3_write && p3_range && ((ent_met & ~ent_is_4k) != {WATCHED{1'b0}}));
    end
`endif
  end

endmodule

`default_nettype wire
