// Walk step sequencer
`default_nettype none

module bsw_walk_step #(
    parameter G_RECORDS = 6
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            eng_start,
    input  wire [          BSW_MISS_W-1:0] eng_start_miss,
    input  wire [           BSW_VPN_W-1:0] eng_vpn,
    input  wire [          BSW_MODE_W-1:0] eng_s1_mode,
    input  wire [           BSW_PPN_W-1:0] eng_s1_root,
    input  wire [           BSW_PPN_W-1:0] eng_s2_root,
    input  wire                            eng_s1_on,
    input  wire                            eng_s2_on,
    input  wire [         BSW_LEVEL_W-1:0] eng_g_top,
    input  wire [         BSW_CAUSE_W-1:0] eng_cause_page,
    input  wire [         BSW_CAUSE_W-1:0] eng_cause_guest,
    input  wire [         BSW_CAUSE_W-1:0] eng_cause_access,
    input  wire [       BSW_PWC_KEY_W-1:0] eng_key,
    input  wire [       BSW_PWC_KEY_W-1:0] eng_gkey,
    input  wire                            eng_lookup_valid,
    input  wire                            eng_lookup_hit,
    input  wire [         BSW_LEVEL_W-1:0] eng_lookup_level,
    input  wire [           BSW_PPN_W-1:0] eng_lookup_ppn,
    input  wire                            eng_lookup_global,
    output wire                            eng_glookup_req,
    input  wire                            eng_glookup_grant,
    input  wire                            eng_glookup_valid,
    input  wire                            eng_gleaf_hit,
    input  wire [          BSW_SIZE_W-1:0] eng_gleaf_size,
    input  wire [           BSW_PPN_W-1:0] eng_gleaf_ppn,
    input  wire                            eng_gnode_hit,
    input  wire [         BSW_LEVEL_W-1:0] eng_gnode_level,
    input  wire [           BSW_PPN_W-1:0] eng_gnode_ppn,
    output wire                            eng_install_valid,
    output wire [      BSW_PWC_KIND_W-1:0] eng_install_kind,
    output wire [       BSW_PWC_KEY_W-1:0] eng_install_key,
    output wire [         BSW_LEVEL_W-1:0] eng_install_level,
    output wire [          BSW_SIZE_W-1:0] eng_install_size,
    output wire [           BSW_PPN_W-1:0] eng_install_ppn,
    output wire                            eng_install_global,
    output wire                            eng_pte_read,
    input  wire                            eng_read_ready,
    input  wire                            eng_read_rsp_valid,
    input  wire                            eng_read_rsp_fault,
    input  wire [      BSW_AXI_DATA_W-1:0] eng_read_rsp_data,
    input  wire                            pte_fault,
    input  wire                            pte_update,
    input  wire                            pte_leaf,
    input  wire [          BSW_SIZE_W-1:0] pte_size,
    input  wire [           BSW_PPN_W-1:0] pte_ppn,
    input  wire                            ad_check,
    input  wire                            ad_error,
    input  wire                            ad_match,
    input  wire [      BSW_AXI_DATA_W-1:0] ad_new_pte,
    input  wire                            sf_start_valid,
    input  wire                            eng_taint,
    input  wire                            eng_abandon,
    input  wire                            eng_rsp_ready,
    output wire                            eng_busy,
    output wire                            eng_in_lookup,
    output wire                            eng_reading,
    output wire                            eng_checking,
    output wire                            eng_done,
    output reg                             eng_used_pwc,
    output reg                             eng_global,
    output reg                             eng_phase_g,
    output reg                             eng_g_final,
    output reg                             eng_g_write,
    output reg  [         BSW_LEVEL_W-1:0] eng_vs_level,
    output reg  [         BSW_LEVEL_W-1:0] eng_g_level,
    output wire [           BSW_VPN_W-1:0] eng_target_vpn,
    output reg  [            BSW_PA_W-1:0] eng_pte_addr,
    output reg  [      BSW_AXI_DATA_W-1:0] eng_pte,
    output reg                             eng_pte_error,
    output reg                             eng_vs_done,
    output reg  [          BSW_SIZE_W-1:0] eng_vs_size,
    output reg                             eng_vs_r,
    output reg                             eng_vs_w,
    output reg                             eng_vs_x,
    output reg                             eng_vs_u,
    output reg                             eng_vs_a,
    output reg                             eng_vs_d,
    output reg  [           G_RECORDS-1:0] eng_g_rec_valid,
    output reg  [ G_RECORDS*BSW_VPN_W-1:0] eng_g_rec_page,
    output reg  [G_RECORDS*BSW_SIZE_W-1:0] eng_g_rec_size,
    output reg  [                     1:0] eng_kind,
    output reg  [          BSW_SIZE_W-1:0] eng_size,
    output reg  [           BSW_PPN_W-1:0] eng_ppn,
    output reg  [          BSW_PBMT_W-1:0] eng_pbmt,
    output reg                             eng_g_r,
    output reg                             eng_g_w,
    output reg                             eng_g_x,
    output reg                             eng_g_d,
    output reg  [         BSW_CAUSE_W-1:0] eng_cause,
    output reg  [           BSW_GPA_W-1:0] eng_gpa,
    output reg                             eng_implicit,
    output reg                             eng_impl_write
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  // Engine states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOOKUP0 = 4'd1;
  localparam [3:0] ST_LOOKUP1 = 4'd2;
  localparam [3:0] ST_ADDR = 4'd3;
  localparam [3:0] ST_READ = 4'd4;
  localparam [3:0] ST_WAIT = 4'd5;
  localparam [3:0] ST_CHECK = 4'd6;
  localparam [3:0] ST_DONE = 4'd7;
  localparam [3:0] ST_GREQ = 4'd8;
  localparam [3:0] ST_GLOOK = 4'd9;
  localparam [3:0] ST_UPDATE = 4'd10;

  // Install kinds

  // Low page-number bits inside a page of the given size
  function automatic [BSW_PPN_W-1:0] size_mask;
    input [BSW_SIZE_W-1:0] size;
    begin
      case (size)
        BSW_SIZE_4K: size_mask = {BSW_PPN_W{1'b0}};
        BSW_SIZE_64K: size_mask = {{(BSW_PPN_W - 4) {1'b0}}, 4'hf};
        BSW_SIZE_2M: size_mask = {{(BSW_PPN_W - 9) {1'b0}}, 9'h1ff};
        BSW_SIZE_1G: size_mask = {{(BSW_PPN_W - 18) {1'b0}}, 18'h3ffff};
        default: size_mask = {{(BSW_PPN_W - 27) {1'b0}}, 27'h7ffffff};
      endcase
    end
  endfunction

  // Nine-bit table index of a page number
  function automatic [8:0] level_index;
    input [35:0] page;
    input [BSW_LEVEL_W-1:0] level;
    begin
      case (level)
        2'd0: level_index = page[8:0];
        2'd1: level_index = page[17:9];
        2'd2: level_index = page[26:18];
        default: level_index = page[35:27];
      endcase
    end
  endfunction

  // Walk progress
  reg [3:0] eng_state;
  reg [BSW_PPN_W-1:0] eng_vs_table;
  reg [BSW_PPN_W-1:0] eng_g_table;
  reg [BSW_PPN_W-1:0] eng_target_page;
  reg [11:0] eng_target_offset;
  reg eng_bypass;

  // G-stage leaf of the last implicit read, as read in this attempt
  reg eng_gl_valid;
  reg [BSW_AXI_DATA_W-1:0] eng_gl_pte;
  reg [BSW_PA_W-1:0] eng_gl_addr;
  reg [BSW_LEVEL_W-1:0] eng_gl_level;

  // VS-stage leaf held while its table page is checked for the write
  reg [BSW_AXI_DATA_W-1:0] eng_vs_pte;
  reg [BSW_PA_W-1:0] eng_vs_addr;

  // VS-stage or single-stage leaf type
  reg [BSW_PBMT_W-1:0] eng_vs_pbmt;

  // Walk cache install
  reg eng_inst_valid;
  reg [BSW_PWC_KIND_W-1:0] eng_inst_kind;
  reg [BSW_SIZE_W-1:0] eng_inst_size;
  reg eng_g_looked;
  reg [BSW_LEVEL_W-1:0] eng_inst_level;
  reg [BSW_PPN_W-1:0] eng_inst_ppn;
  reg eng_inst_global;

  // Decode the incoming request
  wire start_s1_on = (eng_start_miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE);
  wire start_s2_on = eng_start_miss[BSW_MISS_VIRT_BIT] &&
      (eng_start_miss[BSW_MISS_S2_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE);

  // Page of the checked PTE
  wire [BSW_PPN_W-1:0] pte_mask = size_mask(pte_size);
  wire [BSW_PPN_W-1:0] pte_vs_page = (pte_ppn & ~pte_mask) | ({{(BSW_PPN_W - BSW_VPN_W) {1'b0}}, eng_vpn} & pte_mask);
  wire [BSW_PPN_W-1:0] pte_g_page = (pte_ppn & ~pte_mask) | (eng_target_page & pte_mask);
  wire [BSW_PBMT_W-1:0] pte_pbmt = eng_pte[BSW_PTE_PBMT_LSB+:BSW_PBMT_W];

  // Combine the two stages
  wire [BSW_SIZE_W-1:0] final_size = (eng_s1_on && (eng_vs_size < pte_size)) ? eng_vs_size : pte_size;
  wire [BSW_PBMT_W-1:0] final_pbmt = (eng_s1_on && (eng_vs_pbmt != BSW_PBMT_PMA)) ? eng_vs_pbmt : pte_pbmt;

  // Next PTE address
  wire [8:0] vs_index = level_index(eng_vpn[35:0], eng_vs_level);
  wire [8:0] g_index = level_index(eng_target_page[35:0], eng_g_level);
  wire g_at_top = (eng_g_level == eng_g_top);
  wire g_sv48 = (eng_g_top == 2'd3);
  wire [BSW_G_ROOT_HIGH_W-1:0] g_index_high = g_sv48 ?
      eng_target_page[BSW_G_ROOT_HIGH_SV48_LSB+:BSW_G_ROOT_HIGH_W] :
      eng_target_page[BSW_G_ROOT_HIGH_SV39_LSB+:BSW_G_ROOT_HIGH_W];
  wire g_too_wide = g_sv48 ? (|eng_target_page[BSW_PPN_W-1:BSW_G_PAGE_SV48_W]) :
      (|eng_target_page[BSW_PPN_W-1:BSW_G_PAGE_SV39_W]);
  wire [BSW_PPN_W-1:0] gleaf_mask = size_mask(eng_gleaf_size);
  wire [BSW_PPN_W-1:0] gleaf_page = (eng_gleaf_ppn & ~gleaf_mask) | (eng_target_page & gleaf_mask);
  wire [BSW_PA_W-1:0] g_addr = g_at_top ? {eng_g_table[BSW_PPN_W-1:2], g_index_high, g_index, 3'b000} :
      {eng_g_table, g_index, 3'b000};

  // Walk phases
  assign eng_busy = (eng_state != ST_IDLE);
  assign eng_in_lookup = (eng_state == ST_LOOKUP0) || (eng_state == ST_LOOKUP1);
  assign eng_reading = (eng_state == ST_READ) || (eng_state == ST_WAIT) || (eng_state == ST_CHECK) ||
      (eng_state == ST_UPDATE);
  assign eng_checking = (eng_state == ST_CHECK);
  assign eng_done = (eng_state == ST_DONE);

  // Step the walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state <= ST_IDLE;
      eng_used_pwc <= 1'b0;
      eng_global <= 1'b0;
      eng_phase_g <= 1'b0;
      eng_g_final <= 1'b0;
      eng_vs_level <= 2'd0;
      eng_vs_table <= {BSW_PPN_W{1'b0}};
      eng_g_level <= 2'd0;
      eng_g_table <= {BSW_PPN_W{1'b0}};
      eng_target_page <= {BSW_PPN_W{1'b0}};
      eng_target_offset <= 12'd0;
      eng_pte_addr <= {BSW_PA_W{1'b0}};
      eng_pte <= {BSW_AXI_DATA_W{1'b0}};
      eng_pte_error <= 1'b0;
      eng_bypass <= 1'b0;
      eng_g_write <= 1'b0;
      eng_gl_valid <= 1'b0;
      eng_gl_pte <= {BSW_AXI_DATA_W{1'b0}};
      eng_gl_addr <= {BSW_PA_W{1'b0}};
      eng_gl_level <= 2'd0;
      eng_vs_pte <= {BSW_AXI_DATA_W{1'b0}};
      eng_vs_addr <= {BSW_PA_W{1'b0}};
      eng_vs_done <= 1'b0;
      eng_vs_size <= BSW_SIZE_4K;
      eng_vs_r <= 1'b0;
      eng_vs_w <= 1'b0;
      eng_vs_x <= 1'b0;
      eng_vs_u <= 1'b0;
      eng_vs_a <= 1'b0;
      eng_vs_d <= 1'b0;
      eng_vs_pbmt <= BSW_PBMT_PMA;
      eng_g_rec_valid <= {G_RECORDS{1'b0}};
      eng_g_rec_page <= {(G_RECORDS * BSW_VPN_W) {1'b0}};
      eng_g_rec_size <= {(G_RECORDS * BSW_SIZE_W) {1'b0}};
      eng_kind <= BSW_FILL_ENTRY;
      eng_size <= BSW_SIZE_4K;
      eng_ppn <= {BSW_PPN_W{1'b0}};
      eng_pbmt <= BSW_PBMT_PMA;
      eng_g_r <= 1'b0;
      eng_g_w <= 1'b0;
      eng_g_x <= 1'b0;
      eng_g_d <= 1'b0;
      eng_cause <= {BSW_CAUSE_W{1'b0}};
      eng_gpa <= {BSW_GPA_W{1'b0}};
      eng_implicit <= 1'b0;
      eng_impl_write <= 1'b0;
      eng_inst_valid <= 1'b0;
      eng_inst_kind <= BSW_PWC_KIND_VS_NODE;
      eng_inst_size <= BSW_SIZE_4K;
      eng_g_looked <= 1'b0;
      eng_inst_level <= 2'd0;
      eng_inst_ppn <= {BSW_PPN_W{1'b0}};
      eng_inst_global <= 1'b0;
    end else begin
      eng_inst_valid <= 1'b0;

      case (eng_state)
        ST_IDLE: begin
          if (eng_start) begin
            eng_bypass <= 1'b0;
            eng_g_write <= 1'b0;
            eng_gl_valid <= 1'b0;
            eng_used_pwc <= 1'b0;
            eng_global <= 1'b0;
            eng_phase_g <= !start_s1_on;
            eng_g_final <= 1'b1;
            eng_vs_done <= 1'b0;
            eng_vs_level <= (eng_start_miss[BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] == BSW_MODE_SV48) ? 2'd3 : 2'd2;
            eng_vs_table <= eng_start_miss[BSW_MISS_S1_PPN_LSB+:BSW_PPN_W];
            eng_g_level <= (eng_start_miss[BSW_MISS_S2_MODE_LSB+:BSW_MODE_W] == BSW_MODE_SV48) ? 2'd3 : 2'd2;
            eng_g_table <= {eng_start_miss[BSW_MISS_S2_PPN_LSB+2+:BSW_PPN_W-2], 2'b00};
            eng_target_page <= {
              {(BSW_PPN_W - BSW_VPN_W) {1'b0}}, eng_start_miss[BSW_MISS_VPN_LSB+:BSW_VPN_W]
            };
            eng_target_offset <= 12'd0;
            eng_g_looked <= 1'b0;
            eng_g_rec_valid <= {G_RECORDS{1'b0}};
            eng_pbmt <= BSW_PBMT_PMA;
            eng_implicit <= 1'b0;
            eng_impl_write <= 1'b0;
            eng_gpa <= {BSW_GPA_W{1'b0}};
            eng_cause <= {BSW_CAUSE_W{1'b0}};
            if (start_s1_on) begin
              eng_state <= ST_LOOKUP0;
            end else if (start_s2_on) begin
              eng_state <= ST_ADDR;
            end else begin
              // Both stages Bare never reach a slice, so answer with the identity map
              eng_state <= ST_DONE;
              eng_kind <= BSW_FILL_ENTRY;
              eng_size <= BSW_SIZE_4K;
              eng_vs_size <= BSW_SIZE_4K;
              eng_ppn <= {
                {(BSW_PPN_W - BSW_VPN_W) {1'b0}}, eng_start_miss[BSW_MISS_VPN_LSB+:BSW_VPN_W]
              };
              {eng_vs_r, eng_vs_w, eng_vs_x, eng_vs_u, eng_vs_a, eng_vs_d} <= 6'b111111;
              {eng_g_r, eng_g_w, eng_g_x, eng_g_d} <= 4'b1111;
            end
          end
        end

        ST_LOOKUP0: begin
          eng_state <= ST_LOOKUP1;
        end

        ST_LOOKUP1: begin
          if (eng_lookup_valid && eng_lookup_hit) begin
            eng_used_pwc <= 1'b1;
            eng_global   <= eng_lookup_global;
            eng_vs_level <= eng_lookup_level;
            eng_vs_table <= eng_lookup_ppn;
          end
          eng_state <= ST_ADDR;
        end

        ST_ADDR: begin
          if (!eng_phase_g) begin
            if (eng_s2_on) begin
              eng_phase_g <= 1'b1;
              eng_g_final <= 1'b0;
              eng_g_level <= eng_g_top;
              eng_g_table <= eng_s2_root;
              eng_target_page <= eng_vs_table;
              eng_target_offset <= {vs_index, 3'b000};
              eng_g_looked <= 1'b0;
            end else begin
              eng_pte_addr <= {eng_vs_table, vs_index, 3'b000};
              eng_state <= ST_READ;
            end
          end else if (g_at_top && g_too_wide) begin
            eng_state <= ST_DONE;
            eng_kind <= BSW_FILL_FAULT;
            eng_cause <= eng_cause_guest;
            eng_gpa <= {eng_target_page[BSW_VPN_W-1:0], eng_target_offset};
            eng_implicit <= !eng_g_final;
            eng_impl_write <= eng_g_write;
          end else if (!eng_g_looked && !eng_bypass) begin
            eng_state <= ST_GREQ;
          end else begin
            eng_pte_addr <= g_addr;
            eng_state <= ST_READ;
          end
        end

        ST_GREQ: begin
          if (eng_glookup_grant) begin
            eng_state <= ST_GLOOK;
          end
        end

        ST_GLOOK: begin
          eng_g_looked <= 1'b1;
          eng_state <= ST_ADDR;
          // Take a cached leaf for implicit reads only, since its A and D bits are not kept
          if (eng_glookup_valid && eng_gleaf_hit && !eng_g_final && !eng_g_write) begin
            eng_gl_valid <= 1'b0;
            eng_g_rec_valid <= {eng_g_rec_valid[G_RECORDS-2:0], 1'b1};
            eng_g_rec_page <= {
              eng_g_rec_page[(G_RECORDS-1)*BSW_VPN_W-1:0], eng_target_page[BSW_VPN_W-1:0]
            };
            eng_g_rec_size <= {eng_g_rec_size[(G_RECORDS-1)*BSW_SIZE_W-1:0], eng_gleaf_size};
            eng_phase_g <= 1'b0;
            eng_pte_addr <= {gleaf_page, eng_target_offset};
            eng_state <= ST_READ;
          end else if (eng_glookup_valid && eng_gnode_hit) begin
            eng_g_level <= eng_gnode_level;
            eng_g_table <= eng_gnode_ppn;
          end
        end

        ST_READ: begin
          if (eng_read_ready) begin
            eng_state <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (eng_read_rsp_valid) begin
            eng_pte <= eng_read_rsp_data;
            eng_pte_error <= eng_read_rsp_fault;
            eng_state <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          if (eng_pte_error) begin
            eng_state <= ST_DONE;
            eng_kind  <= BSW_FILL_FAULT;
            eng_cause <= eng_cause_access;
          end else if (pte_fault) begin
            eng_state <= ST_DONE;
            eng_kind <= BSW_FILL_FAULT;
            eng_cause <= eng_phase_g ? eng_cause_guest : eng_cause_page;
            eng_gpa <= eng_phase_g ? {eng_target_page[BSW_VPN_W-1:0], eng_target_offset} : {BSW_GPA_W{1'b0}};
            eng_implicit <= eng_phase_g && !eng_g_final;
            eng_impl_write <= eng_phase_g && eng_g_write;
          end else if (!pte_leaf && !eng_phase_g) begin
            eng_vs_level <= eng_vs_level - 2'd1;
            eng_vs_table <= pte_ppn;
            eng_global <= eng_global || eng_pte[BSW_PTE_G_BIT];
            eng_inst_valid <= !eng_taint && !sf_start_valid;
            eng_inst_kind <= BSW_PWC_KIND_VS_NODE;
            eng_inst_level <= eng_vs_level - 2'd1;
            eng_inst_ppn <= pte_ppn;
            eng_inst_global <= eng_global || eng_pte[BSW_PTE_G_BIT];
            eng_state <= ST_ADDR;
          end else if (!pte_leaf) begin
            eng_g_level <= eng_g_level - 2'd1;
            eng_g_table <= pte_ppn;
            eng_inst_valid <= !eng_taint && !sf_start_valid;
            eng_inst_kind <= BSW_PWC_KIND_G_NODE;
            eng_inst_level <= eng_g_level - 2'd1;
            eng_inst_ppn <= pte_ppn;
            eng_inst_global <= 1'b1;
            eng_state <= ST_ADDR;
          end else if (pte_update && !eng_phase_g && eng_s2_on) begin
            // Hold the VS-stage leaf and check its table page for the write first
            eng_vs_pte  <= eng_pte;
            eng_vs_addr <= eng_pte_addr;
            eng_phase_g <= 1'b1;
            eng_g_final <= 1'b0;
            eng_g_write <= 1'b1;
            if (eng_gl_valid) begin
              eng_pte <= eng_gl_pte;
              eng_pte_addr <= eng_gl_addr;
              eng_g_level <= eng_gl_level;
              eng_state <= ST_CHECK;
            end else begin
              eng_g_level <= eng_g_top;
              eng_g_table <= eng_s2_root;
              eng_g_looked <= 1'b0;
              eng_state <= ST_ADDR;
            end
          end else if (pte_update) begin
            eng_state <= ST_UPDATE;
          end else if (!eng_phase_g) begin
            eng_vs_done <= 1'b1;
            eng_vs_size <= pte_size;
            eng_vs_r <= eng_pte[BSW_PTE_R_BIT];
            eng_vs_w <= eng_pte[BSW_PTE_W_BIT];
            eng_vs_x <= eng_pte[BSW_PTE_X_BIT];
            eng_vs_u <= eng_pte[BSW_PTE_U_BIT];
            eng_vs_a <= eng_pte[BSW_PTE_A_BIT];
            eng_vs_d <= eng_pte[BSW_PTE_D_BIT];
            eng_vs_pbmt <= pte_pbmt;
            eng_global <= eng_global || eng_pte[BSW_PTE_G_BIT];
            if (eng_s2_on) begin
              eng_phase_g <= 1'b1;
              eng_g_final <= 1'b1;
              eng_g_level <= eng_g_top;
              eng_g_table <= eng_s2_root;
              eng_target_page <= pte_vs_page;
              eng_target_offset <= 12'd0;
              eng_g_looked <= 1'b0;
              eng_state <= ST_ADDR;
            end else begin
              eng_state <= ST_DONE;
              eng_kind <= BSW_FILL_ENTRY;
              eng_size <= pte_size;
              eng_ppn <= pte_ppn & ~pte_mask;
              eng_pbmt <= pte_pbmt;
              {eng_g_r, eng_g_w, eng_g_x, eng_g_d} <= 4'b1111;
            end
          end else begin
            eng_g_rec_valid <= {eng_g_rec_valid[G_RECORDS-2:0], 1'b1};
            eng_g_rec_page <= {
              eng_g_rec_page[(G_RECORDS-1)*BSW_VPN_W-1:0], eng_target_page[BSW_VPN_W-1:0]
            };
            eng_g_rec_size <= {eng_g_rec_size[(G_RECORDS-1)*BSW_SIZE_W-1:0], pte_size};
            if (eng_g_write) begin
              // Update the held VS-stage leaf now that its table page allows the write
              eng_pte <= eng_vs_pte;
              eng_pte_addr <= eng_vs_addr;
              eng_phase_g <= 1'b0;
              eng_g_write <= 1'b0;
              eng_state <= ST_UPDATE;
            end else if (!eng_g_final) begin
              eng_gl_valid <= 1'b1;
              eng_gl_pte <= eng_pte;
              eng_gl_addr <= eng_pte_addr;
              eng_gl_level <= eng_g_level;
              eng_inst_valid <= !eng_taint && !sf_start_valid;
              eng_inst_kind <= BSW_PWC_KIND_G_LEAF;
              eng_inst_size <= pte_size;
              eng_inst_ppn <= pte_ppn & ~pte_mask;
              eng_inst_global <= 1'b1;
              eng_phase_g <= 1'b0;
              eng_pte_addr <= {pte_g_page, eng_target_offset};
              eng_state <= ST_READ;
            end else begin
              eng_state <= ST_DONE;
              eng_kind  <= BSW_FILL_ENTRY;
              eng_size  <= final_size;
              eng_ppn   <= pte_g_page & ~size_mask(final_size);
              eng_pbmt  <= final_pbmt;
              eng_g_r   <= eng_pte[BSW_PTE_R_BIT];
              eng_g_w   <= eng_pte[BSW_PTE_W_BIT];
              eng_g_x   <= eng_pte[BSW_PTE_X_BIT];
              eng_g_d   <= eng_pte[BSW_PTE_D_BIT];
              if (!eng_s1_on) begin
                eng_vs_size <= pte_size;
                {eng_vs_r, eng_vs_w, eng_vs_x, eng_vs_u, eng_vs_a, eng_vs_d} <= 6'b111111;
              end
            end
          end
        end

        ST_UPDATE: begin
          if (ad_check && ad_error) begin
            eng_state <= ST_DONE;
            eng_kind <= BSW_FILL_FAULT;
            eng_cause <= eng_cause_access;
            eng_implicit <= 1'b0;
            eng_impl_write <= 1'b0;
          end else if (ad_check && ad_match) begin
            eng_pte   <= ad_new_pte;
            eng_state <= ST_CHECK;
          end else if (ad_check) begin
            // Restart from the root without the walk caches, which may have led to the changed PTE
            eng_bypass <= 1'b1;
            eng_phase_g <= !eng_s1_on;
            eng_g_final <= 1'b1;
            eng_g_write <= 1'b0;
            eng_gl_valid <= 1'b0;
            eng_vs_done <= 1'b0;
            eng_vs_level <= (eng_s1_mode == BSW_MODE_SV48) ? 2'd3 : 2'd2;
            eng_vs_table <= eng_s1_root;
            eng_g_level <= eng_g_top;
            eng_g_table <= eng_s2_root;
            eng_target_page <= {{(BSW_PPN_W - BSW_VPN_W) {1'b0}}, eng_vpn};
            eng_target_offset <= 12'd0;
            eng_g_looked <= 1'b0;
            eng_g_rec_valid <= {G_RECORDS{1'b0}};
            eng_global <= 1'b0;
            eng_state <= ST_ADDR;
          end
        end

        default: begin
          if (eng_rsp_ready) begin
            eng_state <= ST_IDLE;
          end
        end
      endcase

      // Drop the walk on a covering fence
      if (eng_busy && eng_abandon && !(eng_state == ST_DONE && eng_rsp_ready)) begin
        eng_state <= ST_DONE;
        eng_kind <= BSW_FILL_RETRY;
        eng_inst_valid <= 1'b0;
      end
    end
  end

  assign eng_glookup_req = (eng_state == ST_GREQ);
  assign eng_pte_read = (eng_state == ST_READ);
  assign eng_target_vpn = eng_target_page[BSW_VPN_W-1:0];

  assign eng_install_valid = eng_inst_valid;
  assign eng_install_kind = eng_inst_kind;
  assign eng_install_key = (eng_inst_kind == BSW_PWC_KIND_VS_NODE) ? eng_key : eng_gkey;
  assign eng_install_size = eng_inst_size;
  assign eng_install_level = eng_inst_level;
  assign eng_install_ppn = eng_inst_ppn;
  assign eng_install_global = eng_inst_global;

endmodule

`default_nettype wire
