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
    input wire [  $clog2(L2_ROWS)-1:0] write_row
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam ROW_W = $clog2(L2_ROWS);
  localparam TAG_LSB = ROW_W + 1;
  localparam TAG_W = BSW_VPN_W - TAG_LSB;
  localparam WAY_W = TAG_W + BSW_L2E_W;
  localparam ROW_BITS = L2_WAYS * WAY_W;
  localparam RAM_WORDS = (ROW_BITS + BSW_L2_RAM_W - 1) / BSW_L2_RAM_W;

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
                  if (overlap(rows[wb][wr][w*WAY_W+:WAY_W], wb, wr, rows[b][r][v*WAY_W+:WAY_W], b, r))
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
  else $error("bsw_l2_sa: two valid entries match one lookup after a write of bank %0d row %0d",
              written_bank, written_row);

endmodule

`default_nettype wire
