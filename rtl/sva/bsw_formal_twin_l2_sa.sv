// L2 set-associative bank twin checks
`default_nettype none

module bsw_formal_twin_l2_sa #(
    parameter L2_ROWS = 64,
    parameter L2_WAYS = 8
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [2*L2_ROWS*L2_WAYS-1:0] ent_valid,
    input wire                         ram_write,
    input wire                         write_bank,
    input wire [  $clog2(L2_ROWS)-1:0] write_row,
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
    input wire [  $clog2(L2_ROWS)-1:0] p3_row_4k,
    input wire [  $clog2(L2_ROWS)-1:0] p3_row_napot,
    input wire                         p3_bank_4k,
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
  localparam H = BSW_L2_HASH_W;
  localparam T = BSW_L2_TAG_HASH_W;
  localparam CTX_W = BSW_VMID_W + BSW_L2E_MODE_W + BSW_SPACE_W;

  // Read every row of both banks from the RAM words
  logic [ROW_BITS-1:0] rows[2][L2_ROWS];

  for (genvar b = 0; b < 2; b++) begin : g_twin_bank
    for (genvar r = 0; r < L2_ROWS; r++) begin : g_twin_row
      logic [RAM_WORDS*BSW_L2_RAM_W-1:0] words;
      for (genvar c = 0; c < RAM_WORDS; c++) begin : g_twin_word
        assign words[c*BSW_L2_RAM_W+:BSW_L2_RAM_W] = g_bank[b].g_word[c].u_ram.u_model.ram_mem[r];
      end
      assign rows[b][r] = words[ROW_BITS-1:0];
    end
  end

  // Place the VPN bits that the bank, row and tag of an entry fix, as {agree, care, value}
  function automatic logic [2*BSW_VPN_W:0] placed(input logic [WAY_W-1:0] way, input int bank,
                                                  input int row);
    /* verilator no_inline_task */
    logic [BSW_VPN_W-1:0] value = '0;
    logic [BSW_VPN_W-1:0] care = '0;
    logic agree = 1'b1;
    logic is_4k = (way[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K);
    logic [TAG_W-1:0] tag = way[BSW_L2E_W+:TAG_W];
    for (int k = 0; k < BSW_VPN_W; k++) begin
      int row_bit = is_4k ? ((k < 4) ? k : k - 1) : k - 5;
      if (k == 4) begin
        value[k] = is_4k ? bank[0] : !bank[0];
        care[k]  = 1'b1;
      end
      if (k != 4 && row_bit >= 0 && row_bit < ROW_W) begin
        if (care[k] && value[k] != row[row_bit]) agree = 1'b0;
        value[k] = row[row_bit];
        care[k]  = 1'b1;
      end
      if (k >= TAG_LSB) begin
        if (care[k] && value[k] != tag[k-TAG_LSB]) agree = 1'b0;
        value[k] = tag[k-TAG_LSB];
        care[k]  = 1'b1;
      end
    end
    agree = agree && (is_4k || way[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_64K);
    return {agree, care, value};
  endfunction

  // Decide whether one lookup can match two entries
  function automatic logic overlap(input logic [WAY_W-1:0] wa, input int ba, input int ra,
                                   input logic [WAY_W-1:0] wz, input int bz, input int rz);
    /* verilator no_inline_task */
    logic [2*BSW_VPN_W:0] pa = placed(wa, ba, ra);
    logic [2*BSW_VPN_W:0] pz = placed(wz, bz, rz);
    logic [BSW_L2E_W-1:0] da = wa[BSW_L2E_W-1:0];
    logic [BSW_L2E_W-1:0] dz = wz[BSW_L2E_W-1:0];
    return pa[2*BSW_VPN_W] && pz[2*BSW_VPN_W] &&
        (((pa[BSW_VPN_W-1:0] ^ pz[BSW_VPN_W-1:0]) & pa[2*BSW_VPN_W-1:BSW_VPN_W] &
          pz[2*BSW_VPN_W-1:BSW_VPN_W]) == '0) &&
        (da[BSW_L2E_VIRT_BIT] == dz[BSW_L2E_VIRT_BIT]) &&
        (da[BSW_L2E_SPACE_LSB+:BSW_SPACE_W] == dz[BSW_L2E_SPACE_LSB+:BSW_SPACE_W]) &&
        (da[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W] == dz[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W]) &&
        (!da[BSW_L2E_VIRT_BIT] ||
         (da[BSW_L2E_VMID_LSB+:BSW_VMID_W] == dz[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
        (da[BSW_L2E_G_BIT] || dz[BSW_L2E_G_BIT] ||
         (da[BSW_L2E_ASID_LSB+:BSW_ASID_W] == dz[BSW_L2E_ASID_LSB+:BSW_ASID_W]));
  endfunction

  // An entry becomes valid only by a write of its row, so after each write the written row is
  // compared with every valid entry of both banks. Every page placement keeps the whole tag, so
  // entries with different tags are skipped before the full compare.
  logic written;
  logic written_bank;
  logic [ROW_W-1:0] written_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else begin
      written <= ram_write;
    end
  end

  always_ff @(posedge clk) begin
    written_bank <= write_bank;
    written_row  <= write_row;
  end

  logic overlap_bad;

  always_comb begin
    overlap_bad = 1'b0;
    if (written) begin
      for (int w = 0; w < L2_WAYS; w++) begin
        automatic int wb = int'(written_bank);
        automatic int wr = int'(written_row);
        if (ent_valid[(wb*L2_ROWS+wr)*L2_WAYS+w]) begin
          for (int b = 0; b < 2; b++) begin
            for (int r = 0; r < L2_ROWS; r++) begin
              for (int v = 0; v < L2_WAYS; v++) begin
                if (ent_valid[(b*L2_ROWS+r)*L2_WAYS+v] && !(b == wb && r == wr && v == w) &&
                    rows[b][r][v*WAY_W+BSW_L2E_W+:TAG_W] == rows[wb][wr][w*WAY_W+BSW_L2E_W+:TAG_W]) begin
                  if (overlap(
                          rows[wb][wr][w*WAY_W+:WAY_W], wb, wr, rows[b][r][v*WAY_W+:WAY_W], b, r
                      ))
                    overlap_bad = 1'b1;
                end
              end
            end
          end
        end
      end
    end
  end

  a_sa_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !overlap_bad)
  else
    $error(
        "bsw_l2_sa: two valid entries match one lookup after a write of bank %0d row %0d",
        written_bank,
        written_row
    );

  // Fold the ASID, VMID and range hash as the entry flops keep them
  function automatic logic [H-1:0] hash_asid(input logic [BSW_ASID_W-1:0] asid);
    return asid[3:0] ^ asid[7:4] ^ asid[11:8] ^ asid[15:12];
  endfunction

  function automatic logic [H-1:0] hash_vmid(input logic [BSW_VMID_W-1:0] vmid);
    logic [15:0] wide = {2'b00, vmid};
    return wide[3:0] ^ wide[7:4] ^ wide[11:8] ^ wide[15:12];
  endfunction

  function automatic logic [T-1:0] hash_range(input logic [TAG_W-1:0] tag,
                                              input logic [BSW_L2E_W-1:0] data);
    logic [TAG_W+CTX_W+T-1:0] bits = {
      {T{1'b0}},
      data[BSW_L2E_VIRT_BIT] ? data[BSW_L2E_VMID_LSB+:BSW_VMID_W] : {BSW_VMID_W{1'b0}},
      data[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W],
      data[BSW_L2E_SPACE_LSB+:BSW_SPACE_W],
      tag
    };
    logic [T-1:0] hash = '0;
    for (int k = 0; k < TAG_W + CTX_W; k += T) hash ^= bits[k+:T];
    return hash;
  endfunction

  // Index functions of a VPN, as {bank, row}
  function automatic logic [ROW_W:0] home_4k(input logic [BSW_VPN_W-1:0] vpn);
    logic [BSW_VPN_W-1:0] low = ((vpn >> 5) << 4) | (vpn & 15);
    return {vpn[4], low[ROW_W-1:0]};
  endfunction

  function automatic logic [ROW_W:0] home_napot(input logic [BSW_VPN_W-1:0] vpn);
    logic [BSW_VPN_W-1:0] high = vpn >> 5;
    return {!vpn[4], high[ROW_W-1:0]};
  endfunction

  // Keep the last read and the VPN and key of the operation in P3
  logic read_q;
  logic [BSW_VPN_W-1:0] read_vpn;
  logic [BSW_VPN_W-1:0] p3_vpn;
  logic [BSW_L2E_W-1:0] p3_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= 1'b0;
    else read_q <= sa_read_p1;
  end

  always_ff @(posedge clk) begin
    read_vpn <= sa_vpn_p1;
    p3_vpn   <= sa_vpn_p2;
    p3_key   <= sa_key_p2;
  end

  logic [TAG_W-1:0] new_tag;
  logic [ROW_W:0] new_loc;
  logic [ROW_W:0] read_4k;
  logic [ROW_W:0] read_napot;
  logic p2_reads;
  logic p2_fill;
  logic p2_install;
  logic [BSW_SIZE_W-1:0] p2_size;
  logic [BSW_SIZE_W-1:0] p3_size;

  assign new_tag = p3_vpn[BSW_VPN_W-1:TAG_LSB];
  assign new_loc = p3_range ? home_napot(p3_vpn) : home_4k(p3_vpn);
  assign read_4k = home_4k(sa_vpn_p2);
  assign read_napot = home_napot(sa_vpn_p2);
  assign p2_reads = sa_valid_p2 && (sa_op_p2 != BSW_L2_OP_CAMFILL);
  assign p2_fill = sa_valid_p2 && (sa_op_p2 == BSW_L2_OP_FILL);
  assign p2_install = sa_valid_p2 && (sa_op_p2 == BSW_L2_OP_INSTALL);
  assign p2_size = sa_key_p2[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
  assign p3_size = p3_key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];

  // Check the pipeline rules that the slice keeps at the bank ports
  a_sa_read_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !p2_reads || (read_q && read_vpn == sa_vpn_p2))
  else $error("bsw_l2_sa: P2 holds an operation that P1 did not read");

  a_sa_read_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) !(p3_write && sa_read_p1))
  else $error("bsw_l2_sa: a row is read while P3 writes");

  a_sa_fill_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!p2_fill || p2_size == BSW_SIZE_4K) &&
                   (!p2_install || p2_size == BSW_SIZE_64K))
  else $error("bsw_l2_sa: a fill in P2 carries size %0d", p2_size);

  a_sa_row_interlock :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(p3_write && (p2_fill || p2_install) &&
                     (read_4k == {write_bank, write_row} || read_napot == {write_bank, write_row})))
  else $error("bsw_l2_sa: a fill in P2 read the row that P3 writes");

  // Check the read data in P2 against the current rows
  a_sa_read_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !p2_reads ||
                   (((read_4k[ROW_W] ? ram_rdata_1 : ram_rdata_0) ==
                     rows[read_4k[ROW_W]][read_4k[ROW_W-1:0]]) &&
                    ((read_napot[ROW_W] ? ram_rdata_1 : ram_rdata_0) ==
                     rows[read_napot[ROW_W]][read_napot[ROW_W-1:0]])))
  else $error("bsw_l2_sa: the read data in P2 differs from the rows");

  // Check the write in P3 against its VPN, key and row
  a_sa_write_way :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!p3_range || p3_write) && (!p3_write || $onehot(
      p3_victim
  )))
  else $error("bsw_l2_sa: the write in P3 has victim %b", p3_victim);

  a_sa_write_place :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !p3_write ||
                   (({write_bank, write_row} == new_loc) && (p3_bank_4k == p3_vpn[4]) &&
                    ({p3_bank_4k, p3_row_4k} == home_4k(
      p3_vpn
  )) && ({!p3_bank_4k, p3_row_napot} == home_napot(
      p3_vpn
  )) && (p3_size == (p3_range ? BSW_SIZE_64K : BSW_SIZE_4K))))
  else $error("bsw_l2_sa: the write in P3 is placed apart from its VPN");

  a_sa_write_flops :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !p3_write ||
                   ((p3_new_virt == p3_key[BSW_L2E_VIRT_BIT]) &&
                    (p3_new_g == p3_key[BSW_L2E_G_BIT]) &&
                    (p3_new_ahash == hash_asid(
      p3_key[BSW_L2E_ASID_LSB+:BSW_ASID_W]
  )) && (p3_new_vhash == hash_vmid(
      p3_key[BSW_L2E_VMID_LSB+:BSW_VMID_W]
  )) && (p3_new_small == (p3_size == BSW_SIZE_4K)) && (p3_new_thash == hash_range(
      new_tag, p3_key
  ))))
  else $error("bsw_l2_sa: the new flops of P3 disagree with its key");

  logic write_row_bad;

  always_comb begin
    write_row_bad = 1'b0;
    if (p3_write) begin
      for (int v = 0; v < L2_WAYS; v++) begin
        if (p3_row_data[v*WAY_W+:WAY_W] != (p3_victim[v] ? {new_tag, p3_key} :
                                             rows[write_bank][write_row][v*WAY_W+:WAY_W]))
          write_row_bad = 1'b1;
      end
    end
  end

  a_sa_write_row :
  assert property (@(posedge clk) disable iff (!rst_n) !write_row_bad)
  else $error("bsw_l2_sa: the row in P3 is not the current row with the new way");

  // Check that the write in P3 clears every valid entry it overlaps
  logic [WAY_W-1:0] new_way;
  logic write_marks_bad;

  assign new_way = {new_tag, p3_key};

  always_comb begin
    write_marks_bad = 1'b0;
    if (p3_write) begin
      for (int b = 0; b < 2; b++) begin
        for (int r = 0; r < L2_ROWS; r++) begin
          for (int v = 0; v < L2_WAYS; v++) begin
            automatic logic [WAY_W-1:0] way = rows[b][r][v*WAY_W+:WAY_W];
            if (ent_valid[(b*L2_ROWS+r)*L2_WAYS+v] &&
                !(b == int'(write_bank) && r == int'(write_row) && p3_victim[v]) &&
                !(b == int'(p3_bank_4k) && r == int'(p3_row_4k) && p3_clear_4k[v]) &&
                !(b != int'(p3_bank_4k) && r == int'(p3_row_napot) && p3_clear_napot[v]) &&
                !(p3_range && way[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K) &&
                overlap(
                    way, b, r, new_way, int'(write_bank), int'(write_row)
                ))
              write_marks_bad = 1'b1;
          end
        end
      end
    end
  end

  a_sa_write_marks :
  assert property (@(posedge clk) disable iff (!rst_n) !write_marks_bad)
  else $error("bsw_l2_sa: the write in P3 leaves an overlapping entry unmarked");

  // Check the flops of every valid entry against its RAM word
  logic flops_bad;

  always_comb begin
    flops_bad = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < L2_ROWS; r++) begin
        for (int v = 0; v < L2_WAYS; v++) begin
          automatic int e = (b * L2_ROWS + r) * L2_WAYS + v;
          automatic logic [WAY_W-1:0] way = rows[b][r][v*WAY_W+:WAY_W];
          if (ent_valid[e] &&
              ((ent_virt[e] != way[BSW_L2E_VIRT_BIT]) || (ent_g[e] != way[BSW_L2E_G_BIT]) ||
               (ent_ahash[e*H+:H] != hash_asid(
                  way[BSW_L2E_ASID_LSB+:BSW_ASID_W]
              )) || (ent_vhash[e*H+:H] != hash_vmid(
                  way[BSW_L2E_VMID_LSB+:BSW_VMID_W]
              )) || (ent_small[e] != (way[BSW_L2E_SIZE_LSB+:BSW_SIZE_W] == BSW_SIZE_4K)) ||
                  (ent_thash[e*T+:T] != hash_range(
                  way[BSW_L2E_W+:TAG_W], way[BSW_L2E_W-1:0]
              ))))
            flops_bad = 1'b1;
        end
      end
    end
  end

  a_sa_flops_agree :
  assert property (@(posedge clk) disable iff (!rst_n) !flops_bad)
  else $error("bsw_l2_sa: the flops of a valid entry disagree with its RAM word");

endmodule

`default_nettype wire
