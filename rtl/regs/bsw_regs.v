// APB register block
`default_nettype none

module bsw_regs #(
    parameter NUM_HARTS  = 8,
    parameter NUM_SLICES = 4,
    parameter NUM_WALK   = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [       BSW_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                             s_apb_psel,
    input  wire                             s_apb_penable,
    input  wire                             s_apb_pwrite,
    input  wire [       BSW_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [     BSW_APB_DATA_W/8-1:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every register is open to every protection level
    input  wire [                      2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [       BSW_APB_DATA_W-1:0] s_apb_prdata,
    output wire                             s_apb_pready,
    output wire                             s_apb_pslverr,
    output wire [            NUM_HARTS-1:0] bcast_en,
    output wire [NUM_HARTS*BSW_SPACE_W-1:0] space,
    input  wire [           NUM_SLICES-1:0] cnt_l2_hit,
    input  wire [           NUM_SLICES-1:0] cnt_l2_miss,
    input  wire [           NUM_SLICES-1:0] cnt_walk_read,
    input  wire [           NUM_SLICES-1:0] cnt_ac_issue,
    input  wire [           NUM_SLICES-1:0] cnt_ac_lost,
    input  wire [           NUM_SLICES-1:0] lat_valid,
    input  wire [        NUM_SLICES*16-1:0] lat_cycles
);

  `include "bsw_defs.vh"

  localparam DATA_W = BSW_APB_DATA_W;
  localparam LAT_W = 16;
  localparam [7:0] CFG_HARTS = NUM_HARTS[7:0];
  localparam [7:0] CFG_SLICES = NUM_SLICES[7:0];
  localparam [7:0] CFG_WALK = NUM_WALK[7:0];
  localparam [DATA_W-1:0] CONFIG_VALUE = {8'd0, CFG_WALK, CFG_SLICES, CFG_HARTS};
  localparam [3:0] SLICE_PAGE = BSW_REG_SLICE_BASE[11:8];
  localparam [4:0] REG_AC_ISSUED = 5'h14;
  localparam [4:0] REG_AC_LOST = 5'h18;

  genvar g;

  // Decode the address; a byte address inside a word is unmapped
  wire              regs_aligned = (s_apb_paddr[1:0] == 2'b00);
  wire              regs_hit_id = regs_aligned && (s_apb_paddr[11:2] == BSW_REG_ID[11:2]);
  wire              regs_hit_config = regs_aligned && (s_apb_paddr[11:2] == BSW_REG_CONFIG[11:2]);
  wire              regs_hit_bcast = regs_aligned && (s_apb_paddr[11:2] == BSW_REG_BCAST_EN[11:2]);
  wire              regs_hit_space = regs_aligned && (s_apb_paddr[11:2] == BSW_REG_SPACE[11:2]);
  wire              regs_hit_page = regs_aligned && (s_apb_paddr[11:8] == SLICE_PAGE);
  wire [       2:0] regs_slice_sel = s_apb_paddr[7:5];
  wire [       4:0] regs_slice_off = {s_apb_paddr[4:2], 2'b00};

  // Track the access phase
  reg               regs_ack_q;
  wire              regs_capture = s_apb_psel && !(s_apb_penable && regs_ack_q);
  wire              regs_write = s_apb_psel && s_apb_penable && regs_ack_q && s_apb_pwrite;

  // Byte-lane mask of a write
  reg  [DATA_W-1:0] regs_wmask;

  always @* begin : p_wmask
    integer b;
    for (b = 0; b < DATA_W; b = b + 1) begin
      regs_wmask[b] = s_apb_pstrb[b/8];
    end
  end

  // Broadcast enables and spaces
  reg [NUM_HARTS-1:0] regs_bcast_q;
  reg [NUM_HARTS*BSW_SPACE_W-1:0] regs_space_q;

  always @(posedge clk or negedge rst_n) begin : p_hart_regs
    integer h;
    integer b;
    if (!rst_n) begin
      regs_bcast_q <= {NUM_HARTS{1'b0}};
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        regs_space_q[h*BSW_SPACE_W+:BSW_SPACE_W] <= h[BSW_SPACE_W-1:0];
      end
    end else if (regs_write) begin
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (regs_hit_bcast && regs_wmask[h]) begin
          regs_bcast_q[h] <= s_apb_pwdata[h];
        end
      end
      for (b = 0; b < NUM_HARTS * BSW_SPACE_W; b = b + 1) begin
        if (regs_hit_space && regs_wmask[b]) begin
          regs_space_q[b] <= s_apb_pwdata[b];
        end
      end
    end
  end

  assign bcast_en = regs_bcast_q;
  assign space = regs_space_q;

  // Per-slice counters
  wire [NUM_SLICES*DATA_W-1:0] regs_hits;
  wire [NUM_SLICES*DATA_W-1:0] regs_misses;
  wire [NUM_SLICES*DATA_W-1:0] regs_reads;
  wire [NUM_SLICES*DATA_W-1:0] regs_ac_issued;
  wire [NUM_SLICES*DATA_W-1:0] regs_ac_lost;
  wire [ NUM_SLICES*LAT_W-1:0] regs_last;
  wire [ NUM_SLICES*LAT_W-1:0] regs_max;

  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_slice
      reg               regs_hit_ev_q;
      reg               regs_miss_ev_q;
      reg               regs_read_ev_q;
      reg               regs_issue_ev_q;
      reg               regs_lost_ev_q;
      reg  [DATA_W-1:0] regs_hits_q;
      reg  [DATA_W-1:0] regs_misses_q;
      reg  [DATA_W-1:0] regs_reads_q;
      reg  [DATA_W-1:0] regs_ac_issued_q;
      reg  [DATA_W-1:0] regs_ac_lost_q;
      reg  [ LAT_W-1:0] regs_last_q;
      reg  [ LAT_W-1:0] regs_max_q;
      wire [ LAT_W-1:0] regs_lat = lat_cycles[g*LAT_W+:LAT_W];
      wire              regs_mine = regs_write && regs_hit_page && (regs_slice_sel == g[2:0]);
      wire              regs_clr_hits = regs_mine && (regs_slice_off == BSW_REG_L2_HITS);
      wire              regs_clr_misses = regs_mine && (regs_slice_off == BSW_REG_L2_MISSES);
      wire              regs_clr_reads = regs_mine && (regs_slice_off == BSW_REG_WALK_READS);
      wire              regs_clr_max = regs_mine && (regs_slice_off == BSW_REG_SHOOT_MAX);
      wire              regs_clr_issued = regs_mine && (regs_slice_off == REG_AC_ISSUED);
      wire              regs_clr_lost = regs_mine && (regs_slice_off == REG_AC_LOST);

      // Register the event pulses
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_hit_ev_q   <= 1'b0;
          regs_miss_ev_q  <= 1'b0;
          regs_read_ev_q  <= 1'b0;
          regs_issue_ev_q <= 1'b0;
          regs_lost_ev_q  <= 1'b0;
        end else begin
          regs_hit_ev_q   <= cnt_l2_hit[g];
          regs_miss_ev_q  <= cnt_l2_miss[g];
          regs_read_ev_q  <= cnt_walk_read[g];
          regs_issue_ev_q <= cnt_ac_issue[g];
          regs_lost_ev_q  <= cnt_ac_lost[g];
        end
      end

      // Count events; an event in the cycle of a clearing write counts as one
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_hits_q      <= {DATA_W{1'b0}};
          regs_misses_q    <= {DATA_W{1'b0}};
          regs_reads_q     <= {DATA_W{1'b0}};
          regs_ac_issued_q <= {DATA_W{1'b0}};
          regs_ac_lost_q   <= {DATA_W{1'b0}};
        end else begin
          if (regs_clr_hits) begin
            regs_hits_q <= {{DATA_W - 1{1'b0}}, regs_hit_ev_q};
          end else if (regs_hit_ev_q) begin
            regs_hits_q <= regs_hits_q + 1'b1;
          end
          if (regs_clr_misses) begin
            regs_misses_q <= {{DATA_W - 1{1'b0}}, regs_miss_ev_q};
          end else if (regs_miss_ev_q) begin
            regs_misses_q <= regs_misses_q + 1'b1;
          end
          if (regs_clr_reads) begin
            regs_reads_q <= {{DATA_W - 1{1'b0}}, regs_read_ev_q};
          end else if (regs_read_ev_q) begin
            regs_reads_q <= regs_reads_q + 1'b1;
          end
          if (regs_clr_issued) begin
            regs_ac_issued_q <= {{DATA_W - 1{1'b0}}, regs_issue_ev_q};
          end else if (regs_issue_ev_q) begin
            regs_ac_issued_q <= regs_ac_issued_q + 1'b1;
          end
          if (regs_clr_lost) begin
            regs_ac_lost_q <= {{DATA_W - 1{1'b0}}, regs_lost_ev_q};
          end else if (regs_lost_ev_q) begin
            regs_ac_lost_q <= regs_ac_lost_q + 1'b1;
          end
        end
      end

      // Keep the last and largest shootdown latency
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_last_q <= {LAT_W{1'b0}};
          regs_max_q  <= {LAT_W{1'b0}};
        end else begin
          if (lat_valid[g]) begin
            regs_last_q <= regs_lat;
          end
          if (regs_clr_max) begin
            regs_max_q <= lat_valid[g] ? regs_lat : {LAT_W{1'b0}};
          end else if (lat_valid[g] && (regs_lat > regs_max_q)) begin
            regs_max_q <= regs_lat;
          end
        end
      end

      assign regs_hits[g*DATA_W+:DATA_W] = regs_hits_q;
      assign regs_misses[g*DATA_W+:DATA_W] = regs_misses_q;
      assign regs_reads[g*DATA_W+:DATA_W] = regs_reads_q;
      assign regs_ac_issued[g*DATA_W+:DATA_W] = regs_ac_issued_q;
      assign regs_ac_lost[g*DATA_W+:DATA_W] = regs_ac_lost_q;
      assign regs_last[g*LAT_W+:LAT_W] = regs_last_q;
      assign regs_max[g*LAT_W+:LAT_W] = regs_max_q;
    end
  endgenerate

  // Select the read data and flag unmapped addresses
  reg [DATA_W-1:0] regs_rdata_s;
  reg              regs_err_s;

  always @* begin : p_read
    integer s;
    regs_rdata_s = {DATA_W{1'b0}};
    regs_err_s   = 1'b1;
    if (regs_hit_id) begin
      regs_rdata_s = BSW_ID_VALUE;
      regs_err_s   = 1'b0;
    end
    if (regs_hit_config) begin
      regs_rdata_s = CONFIG_VALUE;
      regs_err_s   = 1'b0;
    end
    if (regs_hit_bcast) begin
      regs_rdata_s[NUM_HARTS-1:0] = regs_bcast_q;
      regs_err_s = 1'b0;
    end
    if (regs_hit_space) begin
      regs_rdata_s[NUM_HARTS*BSW_SPACE_W-1:0] = regs_space_q;
      regs_err_s = 1'b0;
    end
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (regs_hit_page && (regs_slice_sel == s[2:0])) begin
        case (regs_slice_off)
          BSW_REG_L2_HITS: begin
            regs_rdata_s = regs_hits[s*DATA_W+:DATA_W];
            regs_err_s   = 1'b0;
          end
          BSW_REG_L2_MISSES: begin
            regs_rdata_s = regs_misses[s*DATA_W+:DATA_W];
            regs_err_s   = 1'b0;
          end
          BSW_REG_WALK_READS: begin
            regs_rdata_s = regs_reads[s*DATA_W+:DATA_W];
            regs_err_s   = 1'b0;
          end
          BSW_REG_SHOOT_LAST: begin
            regs_rdata_s = {{DATA_W - LAT_W{1'b0}}, regs_last[s*LAT_W+:LAT_W]};
            regs_err_s   = 1'b0;
          end
          BSW_REG_SHOOT_MAX: begin
            regs_rdata_s = {{DATA_W - LAT_W{1'b0}}, regs_max[s*LAT_W+:LAT_W]};
            regs_err_s   = 1'b0;
          end
          REG_AC_ISSUED: begin
            regs_rdata_s = regs_ac_issued[s*DATA_W+:DATA_W];
            regs_err_s   = 1'b0;
          end
          REG_AC_LOST: begin
            regs_rdata_s = regs_ac_lost[s*DATA_W+:DATA_W];
            regs_err_s   = 1'b0;
          end
          default: begin
            regs_rdata_s = {DATA_W{1'b0}};
            regs_err_s   = 1'b1;
          end
        endcase
      end
    end
  end

  // Capture read data in the setup phase, so every access is zero-wait. An access
  // phase without a captured setup phase (the first after reset) gets one wait state.
  reg [DATA_W-1:0] regs_rdata_q;
  reg              regs_slverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ack_q    <= 1'b0;
      regs_rdata_q  <= {DATA_W{1'b0}};
      regs_slverr_q <= 1'b0;
    end else begin
      regs_ack_q    <= regs_capture;
      regs_slverr_q <= regs_capture && regs_err_s;
      if (regs_capture) begin
        regs_rdata_q <= s_apb_pwrite ? {DATA_W{1'b0}} : regs_rdata_s;
      end
    end
  end

  assign s_apb_pready  = regs_ack_q;
  assign s_apb_pslverr = regs_slverr_q;
  assign s_apb_prdata  = regs_rdata_q;

endmodule

`default_nettype wire
