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

  integer i;
  integer j;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Place the VPN bits that the bank, row and tag of an entry fix, as {agree, care, value}
  // A NAPOT entry whose row and tag disagree is never looked up.
  function automatic [2*BSW_VPN_W:0] placed(input is_4k, input bank, input [ROW_W-1:0] row,
                                            input [TAG_W-1:0] tag);
    reg [BSW_VPN_W-1:0] value;
    reg [BSW_VPN_W-1:0] care;
    reg agree;
    integer k;
    integer row_bit;
    begin
      value = {BSW_VPN_W{1'b0}};
      care  = {BSW_VPN_W{1'b0}};
      agree = 1'b1;
      for (k = 0; k < BSW_VPN_W; k = k + 1) begin
        if (k == 4) begin
          value[k] = is_4k ? bank : !bank;
          care[k]  = 1'b1;
        end
        row_bit = is_4k ? ((k < 4) ? k : k - 1) : k - 5;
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
      placed = {agree, care, value};
    end
  endfunction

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

        for (c = 0; c < RAM_WORDS; c = c + 1) begin : g_check_word
          assign words[c*BSW_L2_RAM_W+:BSW_L2_RAM_W] = g_bank[b].g_word[c].u_ram.u_model.ram_mem[r];
        end

        for (w = 0; w < L2_WAYS; w = w + 1) begin : g_check_way
          localparam e = (b * L2_ROWS + r) * L2_WAYS + w;
          localparam [ROW_W-1:0] ROW = r;
          wire [WAY_W-1:0] way = words[w*WAY_W+:WAY_W];
          wire [BSW_SIZE_W-1:0] size = way[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
          wire is_4k = (size == BSW_SIZE_4K);
          wire [2*BSW_VPN_W:0] place = placed(is_4k, b == 1, ROW, way[BSW_L2E_W+:TAG_W]);

          assign ent_data[e] = way[BSW_L2E_W-1:0];
          assign ent_page[e] = place[BSW_VPN_W-1:0];
          assign ent_care[e] = place[2*BSW_VPN_W-1:BSW_VPN_W];
          assign ent_live[e] = ent_valid[e] && place[2*BSW_VPN_W] &&
              (is_4k || (size == BSW_SIZE_64K));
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

  // No two valid entries of the banks match one lookup, and no lookup hits two
  always @(*) begin
`ifdef BSW_CHECK_MATCH
    if (rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        for (j = i + 1; j < ENTRIES; j = j + 1) begin
          assert (!overlap(i, j));
        end
      end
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
