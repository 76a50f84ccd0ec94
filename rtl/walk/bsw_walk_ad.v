// Walk A/D update sequencer
`default_nettype none

module bsw_walk_ad (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      ad_start,
    input  wire                      ad_start_set_d,
    input  wire                      ad_cancel,
    input  wire [BSW_AXI_DATA_W-1:0] ad_pte,
    output wire                      ad_read_valid,
    input  wire                      ad_read_ready,
    output wire                      ad_read_set_d,
    input  wire                      ad_rsp_valid,
    input  wire                      ad_rsp_fault,
    input  wire [BSW_AXI_DATA_W-1:0] ad_rsp_data,
    output wire                      ad_check,
    output wire                      ad_error,
    output wire                      ad_match,
    output wire                      ad_lost,
    output wire [BSW_AXI_DATA_W-1:0] ad_new_pte
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  // Update states
  localparam [1:0] AD_IDLE = 2'd0;
  localparam [1:0] AD_REQ = 2'd1;
  localparam [1:0] AD_WAIT = 2'd2;
  localparam [1:0] AD_CHECK = 2'd3;

  reg [1:0] ad_state;
  reg       ad_set_d;
  reg       ad_fault;
  reg       ad_same;

  // Step the AtomicCompare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_state <= AD_IDLE;
      ad_fault <= 1'b0;
      ad_same  <= 1'b0;
    end else if (ad_cancel) begin
      ad_state <= AD_IDLE;
    end else begin
      case (ad_state)
        AD_IDLE: begin
          if (ad_start) begin
            ad_state <= AD_REQ;
          end
        end

        AD_REQ: begin
          if (ad_read_ready) begin
            ad_state <= AD_WAIT;
          end
        end

        AD_WAIT: begin
          if (ad_rsp_valid) begin
            ad_fault <= ad_rsp_fault;
            ad_same  <= (ad_rsp_data == ad_pte);
            ad_state <= AD_CHECK;
          end
        end

        default: begin
          ad_state <= AD_IDLE;
        end
      endcase
    end
  end

  // Keep the D request of the last update, also when the walk is abandoned as it starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_set_d <= 1'b0;
    end else if (ad_start) begin
      ad_set_d <= ad_start_set_d;
    end
  end

  assign ad_read_valid = (ad_state == AD_REQ);
  assign ad_read_set_d = ad_set_d;
  assign ad_check = (ad_state == AD_CHECK);
  assign ad_error = ad_fault;
  assign ad_match = ad_same;
  assign ad_lost = ad_check && !ad_fault && !ad_same;

  // Set A, and D for a write, in the PTE that the compare matched
  reg [BSW_AXI_DATA_W-1:0] ad_pte_next;

  always @(*) begin
    ad_pte_next = ad_pte;
    ad_pte_next[BSW_PTE_A_BIT] = 1'b1;
    ad_pte_next[BSW_PTE_D_BIT] = ad_pte[BSW_PTE_D_BIT] || ad_set_d;
  end

  assign ad_new_pte = ad_pte_next;

endmodule

`default_nettype wire
