// Free input for formal checks
`default_nettype none

module bsw_formal_anyseq (
    output wire [31:0] value
);

  assign value = $anyseq;

endmodule

`default_nettype wire
