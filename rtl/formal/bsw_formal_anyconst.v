// Free constant for formal checks
`default_nettype none

module bsw_formal_anyconst (
    output wire [31:0] value
);

  assign value = $anyconst;

endmodule

`default_nettype wire
