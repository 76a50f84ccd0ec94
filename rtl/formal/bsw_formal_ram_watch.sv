// Watched-row RAM model
`default_nettype none

// This module takes the name of the RAM model and replaces it in the watched-row bank proof. It
// keeps one row that the prover chooses and answers a read of any other row with a free value,
// so every behaviour of the real RAM at that row is included.
module bsw_ram_sp_model #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam CHUNKS = (WIDTH + 31) / 32;

  // Choose the watched row
  wire [      31:0] watch_free;
  wire [ADDR_W-1:0] watch_addr = watch_free[ADDR_W-1:0];
  reg  [ WIDTH-1:0] watch_word;
  reg  [ WIDTH-1:0] ram_rdata;

  bsw_formal_anyconst u_watch (.value(watch_free));

  // Draw free read data for the other rows
  /* verilator lint_off UNUSEDSIGNAL */  // bits above WIDTH
  wire [CHUNKS*32-1:0] other_free;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar c;
  generate
    for (c = 0; c < CHUNKS; c = c + 1) begin : g_other
      bsw_formal_anyseq u_other (.value(other_free[c*32+:32]));
    end
  endgenerate

  // Write and read as the real model does
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        if (addr == watch_addr) begin
          watch_word <= wdata;
        end
      end else begin
        ram_rdata <= (addr == watch_addr) ? watch_word : other_free[WIDTH-1:0];
      end
    end
  end

  assign rdata = ram_rdata;

endmodule

`default_nettype wire
