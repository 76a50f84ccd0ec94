// L2 set-associative bank formal checks
`default_nettype none

module bsw_formal_l2_sa #(
    parameter L2_ROWS = 16,
    parameter L2_WAYS = 2
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [2*L2_ROWS*L2_WAYS-1:0] ent_valid,
    input wire [       2*L2_WAYS-1:0] sa_hits_p2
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
  localparam INDEX_W = $clog2(ENTRIES);

  // The banks keep every VPN bit from 16 rows up, and the placement below relies on it
  generate
    if (L2_ROWS < 16) begin : g_rows_checked
      bsw_formal_l2_sa_needs_16_rows u_rows ();
    end
  endgenerate

  integer i;
  integer j;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Gather each entry from the RAM words of its bank and row
  wire [BSW_L2E_W-1:0] ent_data[0:ENTRIES-1];
  wire [BSW_VPN_W-1:0] ent_page[0:ENTRIES-1];
  wire [BSW_VPN_W-1:0] ent_care[0:ENTRIES-1];
  wire [  ENTRIES-1:0] ent_live;

  genvar b, r, c, w;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_check_bank
      for (r = 0; r < L2_ROWS; r = r + 1) begin : g_check_row
        wire [RAM_WORDS*BSW_L2_RAM_W-1:0] words;

        // Place the VPN bits that the bank and row fix. A 4 KiB entry has its row in bits 3 to 0
        // and 5 up, and its bank in bit 4. A NAPOT entry has its row from bit 5 up, shared with
        // the low tag bits, and the other bank in bit 4.
        localparam [BSW_VPN_W-1:0] FIX_4K = ((r >> 4) << 5) | (b << 4) | (r & 15);
        localparam [BSW_VPN_W-1:0] FIX_NAPOT = ((r & ((1 << (ROW_W - 4)) - 1)) << 5) | ((1 - b) << 4);
        localparam [3:0] NAPOT_TAG_LOW = (r >> (ROW_W - 4)) & 15;

        for (c = 0; c < RAM_WORDS; c = c + 1) begin : g_check_word
          assign words[c*BSW_L2_RAM_W+:BSW_L2_RAM_W] = g_bank[b].g_word[c].u_ram.u_model.ram_mem[r];
        end

        for (w = 0; w < L2_WAYS; w = w + 1) begin : g_check_way
          localparam e = (b * L2_ROWS + r) * L2_WAYS + w;
          wire [WAY_W-1:0] way = words[w*WAY_W+:WAY_W];
          wire [TAG_W-1:0] tag = way[BSW_L2E_W+:TAG_W];
          wire [BSW_SIZE_W-1:0] size = way[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
          wire is_4k = (size == BSW_SIZE_4K);
          wire [BSW_VPN_W-1:0] tag_bits = {tag, {TAG_LSB{1'b0}}};

          // A NAPOT entry whose row and tag disagree is never looked up
          assign ent_data[e] = way[BSW_L2E_W-1:0];
          assign ent_page[e] = tag_bits | (is_4k ? FIX_4K : FIX_NAPOT);
          assign ent_care[e] = is_4k ? {BSW_VPN_W{1'b1}} : {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
          assign ent_live[e] = ent_valid[e] &&
              (is_4k || ((size == BSW_SIZE_64K) && (tag[3:0] == NAPOT_TAG_LOW)));
        end
      end
    end
  endgenerate

  // Decide whether one lookup can match two entries
  function automatic overlap(input integer a, input integer z);
    reg [BSW_L2E_W-1:0] da;
    reg [BSW_L2E_W-1:0] dz;
    begin
      da = ent_data[a];
      dz = ent_data[z];
      overlap = ent_live[a] && ent_live[z] &&
          (((ent_page[a] ^ ent_page[z]) & ent_care[a] & ent_care[z]) == {BSW_VPN_W{1'b0}}) &&
          (da[BSW_L2E_VIRT_BIT] == dz[BSW_L2E_VIRT_BIT]) &&
          (da[BSW_L2E_SPACE_LSB+:BSW_SPACE_W] == dz[BSW_L2E_SPACE_LSB+:BSW_SPACE_W]) &&
          (da[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W] == dz[BSW_L2E_MODE_LSB+:BSW_L2E_MODE_W]) &&
          (!da[BSW_L2E_VIRT_BIT] ||
           (da[BSW_L2E_VMID_LSB+:BSW_VMID_W] == dz[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
          (da[BSW_L2E_G_BIT] || dz[BSW_L2E_G_BIT] ||
           (da[BSW_L2E_ASID_LSB+:BSW_ASID_W] == dz[BSW_L2E_ASID_LSB+:BSW_ASID_W]));
    end
  endfunction

  // Pick the pair of entries to compare
  // A bounded check compares one pair that the prover chooses, which costs far less than every
  // pair. The induction run compares every pair, so that each is assumed in the step.
  wire [31:0] pick_first_free;
  wire [31:0] pick_second_free;
  wire [INDEX_W-1:0] pick_first = pick_first_free[INDEX_W-1:0];
  wire [INDEX_W-1:0] pick_second = pick_second_free[INDEX_W-1:0];

  bsw_formal_anyconst u_pick_first (.value(pick_first_free));
  bsw_formal_anyconst u_pick_second (.value(pick_second_free));

  // No two valid entries of the banks match one lookup, and no lookup hits two
  always @(*) begin
`ifdef BSW_CHECK_MATCH
    if (rst_n) begin
`ifdef BSW_CHECK_ALL_PAIRS
      for (i = 0; i < ENTRIES; i = i + 1) begin
        for (j = i + 1; j < ENTRIES; j = j + 1) begin
          assert (!overlap(i, j));
        end
      end
`else
      assert ((pick_first == pick_second) || !overlap(pick_first, pick_second));
`endif
      assert ((sa_hits_p2 & (sa_hits_p2 - 1'b1)) == {2 * L2_WAYS{1'b0}});
    end
`endif
`ifdef BSW_COVER_FILL
    if (rst_n) begin
      cover (ent_valid != {ENTRIES{1'b0}});
      cover ((ent_valid & (ent_valid - 1'b1)) != {ENTRIES{1'b0}});
    end
`endif
  end

endmodule

`default_nettype wire
