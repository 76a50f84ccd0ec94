// Walk unit
`default_nettype none

module bsw_walk #(
    parameter NUM_WALK = 4
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               walk_req_valid,
    output wire                               walk_req_ready,
    input  wire [             BSW_WREQ_W-1:0] walk_req_msg,
    output wire                               walk_rsp_valid,
    input  wire                               walk_rsp_ready,
    output wire [             BSW_WRSP_W-1:0] walk_rsp_msg,
    input  wire                               sf_start_valid,
    input  wire                               sf_finish_valid,
    input  wire [             BSW_FMSG_W-1:0] sf_msg,
    input  wire [              BSW_SEQ_W-1:0] sf_seq,
    output wire                               pwc_lookup_valid,
    output wire [          BSW_PWC_KEY_W-1:0] pwc_lookup_key,
    input  wire                               pwc_lookup_hit,
    input  wire [            BSW_LEVEL_W-1:0] pwc_lookup_level,
    input  wire [              BSW_PPN_W-1:0] pwc_lookup_ppn,
    input  wire                               pwc_lookup_global,
    output wire                               pwc_install_valid,
    output wire [          BSW_PWC_KEY_W-1:0] pwc_install_key,
    output wire [            BSW_LEVEL_W-1:0] pwc_install_level,
    output wire [              BSW_PPN_W-1:0] pwc_install_ppn,
    output wire                               pwc_install_global,
    output wire                               pwc_glookup_valid,
    output wire [          BSW_PWC_KEY_W-1:0] pwc_glookup_key,
    input  wire                               pwc_gleaf_hit,
    input  wire [             BSW_SIZE_W-1:0] pwc_gleaf_size,
    input  wire [              BSW_PPN_W-1:0] pwc_gleaf_ppn,
    input  wire                               pwc_gnode_hit,
    input  wire [            BSW_LEVEL_W-1:0] pwc_gnode_level,
    input  wire [              BSW_PPN_W-1:0] pwc_gnode_ppn,
    output wire                               pwc_gleaf_install_valid,
    output wire [          BSW_PWC_KEY_W-1:0] pwc_gleaf_install_key,
    output wire [             BSW_SIZE_W-1:0] pwc_gleaf_install_size,
    output wire [              BSW_PPN_W-1:0] pwc_gleaf_install_ppn,
    output wire                               pwc_gnode_install_valid,
    output wire [          BSW_PWC_KEY_W-1:0] pwc_gnode_install_key,
    output wire [            BSW_LEVEL_W-1:0] pwc_gnode_install_level,
    output wire [              BSW_PPN_W-1:0] pwc_gnode_install_ppn,
    output wire [               NUM_WALK-1:0] mem_req_valid,
    input  wire [               NUM_WALK-1:0] mem_req_ready,
    output wire [      NUM_WALK*BSW_PA_W-1:0] mem_req_addr,
    output wire [               NUM_WALK-1:0] mem_req_atomic,
    output wire [               NUM_WALK-1:0] mem_req_set_d,
    output wire [NUM_WALK*BSW_AXI_DATA_W-1:0] mem_req_pte,
    output wire [               NUM_WALK-1:0] mem_req_abandon,
    input  wire [               NUM_WALK-1:0] mem_rsp_valid,
    input  wire [               NUM_WALK-1:0] mem_rsp_fault,
    input  wire [         BSW_AXI_DATA_W-1:0] mem_rsp_data,
    output wire                               walk_ac_lost,
    output wire                               walk_aged
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  localparam ENGINE_W = (NUM_WALK > 1) ? $clog2(NUM_WALK) : 1;

  wire [               NUM_WALK-1:0] eng_idle;
  wire [ NUM_WALK*BSW_PWC_KEY_W-1:0] eng_key;
  wire [               NUM_WALK-1:0] eng_glookup_req;
  wire [ NUM_WALK*BSW_PWC_KEY_W-1:0] eng_glookup_key;
  wire [               NUM_WALK-1:0] eng_install_valid;
  wire [NUM_WALK*BSW_PWC_KIND_W-1:0] eng_install_kind;
  wire [ NUM_WALK*BSW_PWC_KEY_W-1:0] eng_install_key;
  wire [    NUM_WALK*BSW_SIZE_W-1:0] eng_install_size;
  wire [   NUM_WALK*BSW_LEVEL_W-1:0] eng_install_level;
  wire [     NUM_WALK*BSW_PPN_W-1:0] eng_install_ppn;
  wire [               NUM_WALK-1:0] eng_install_global;
  wire [               NUM_WALK-1:0] eng_rsp_valid;
  wire [    NUM_WALK*BSW_WRSP_W-1:0] eng_rsp_msg;
  wire [               NUM_WALK-1:0] eng_rsp_ready;
  wire [               NUM_WALK-1:0] eng_ac_lost;

  // Pick the lowest idle engine
  reg  [               NUM_WALK-1:0] disp_onehot;
  reg  [               ENGINE_W-1:0] disp_index;
  always @(*) begin : pick_idle
    integer i;
    disp_onehot = {NUM_WALK{1'b0}};
    disp_index  = {ENGINE_W{1'b0}};
    for (i = NUM_WALK - 1; i >= 0; i = i - 1) begin
      if (eng_idle[i]) begin
        disp_onehot = {NUM_WALK{1'b0}};
        disp_onehot[i] = 1'b1;
        disp_index = i[ENGINE_W-1:0];
      end
    end
  end

  // Open the request port only after reset
  reg walk_running;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_running <= 1'b0;
    end else begin
      walk_running <= 1'b1;
    end
  end

  // Register the fence at the boundary
  // Engines judge a start and a finish in the cycle after each, from these flops, and no engine
  // compare or abandon reads the input ports, which hold repair pads after layout. sf_msg holds
  // one fence from its start through its finish, so the copy is that fence in both judgements.
  reg                  sf_start_q;
  reg                  sf_finish_q;
  reg [BSW_FMSG_W-1:0] sf_msg_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_start_q  <= 1'b0;
      sf_finish_q <= 1'b0;
      sf_msg_q    <= {BSW_FMSG_W{1'b0}};
    end else begin
      sf_start_q  <= sf_start_valid;
      sf_finish_q <= sf_finish_valid;
      sf_msg_q    <= sf_msg;
    end
  end

  // Hold dispatch while the engines judge a finish, so every walk is judged inside an engine
  assign walk_req_ready = walk_running && (|eng_idle) && !sf_finish_q;
  wire disp_fire = walk_req_valid && walk_req_ready;

  // Track the walk cache lookup of the last dispatch
  reg lookup_valid_s1;
  reg [ENGINE_W-1:0] lookup_engine_s1;
  reg lookup_valid_s2;
  reg [ENGINE_W-1:0] lookup_engine_s2;
  wire disp_s1_on = (walk_req_msg[BSW_WREQ_MISS_LSB+BSW_MISS_S1_MODE_LSB+:BSW_MODE_W] != BSW_MODE_BARE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1  <= 1'b0;
      lookup_engine_s1 <= {ENGINE_W{1'b0}};
      lookup_valid_s2  <= 1'b0;
      lookup_engine_s2 <= {ENGINE_W{1'b0}};
    end else begin
      lookup_valid_s1  <= disp_fire && disp_s1_on;
      lookup_engine_s1 <= disp_index;
      lookup_valid_s2  <= lookup_valid_s1;
      lookup_engine_s2 <= lookup_engine_s1;
    end
  end

  assign pwc_lookup_valid = lookup_valid_s1;
  assign pwc_lookup_key   = eng_key[lookup_engine_s1*BSW_PWC_KEY_W+:BSW_PWC_KEY_W];

  // Grant one G-stage cache lookup per cycle
  wire [NUM_WALK-1:0] glookup_grant;
  bsw_rr_arb #(
      .N(NUM_WALK)
  ) u_glookup_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eng_glookup_req),
      .grant  (glookup_grant),
      .advance(1'b1)
  );

  reg [BSW_PWC_KEY_W-1:0] glookup_key_sel;
  always @(*) begin : select_glookup
    integer i;
    glookup_key_sel = {BSW_PWC_KEY_W{1'b0}};
    for (i = 0; i < NUM_WALK; i = i + 1) begin
      if (glookup_grant[i]) begin
        glookup_key_sel = glookup_key_sel | eng_glookup_key[i*BSW_PWC_KEY_W+:BSW_PWC_KEY_W];
      end
    end
  end

  assign pwc_glookup_valid = |eng_glookup_req;
  assign pwc_glookup_key   = glookup_key_sel;

  // Route the G-stage result to its engine in the next cycle
  reg [NUM_WALK-1:0] glookup_grant_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glookup_grant_s1 <= {NUM_WALK{1'b0}};
    end else begin
      glookup_grant_s1 <= glookup_grant;
    end
  end

  // Result arbitration and output register state
  wire [  NUM_WALK-1:0] rsp_grant;
  wire                  rsp_load;
  reg                   rsp_valid_q;
  reg  [BSW_WRSP_W-1:0] rsp_msg_q;

  // Engines
  genvar e;
  generate
    for (e = 0; e < NUM_WALK; e = e + 1) begin : g_engine
      bsw_walk_engine u_engine (
          .clk               (clk),
          .rst_n             (rst_n),
          .eng_start         (disp_fire && disp_onehot[e]),
          .eng_start_msg     (walk_req_msg),
          .eng_start_seq     (sf_seq),
          .eng_idle          (eng_idle[e]),
          .eng_key           (eng_key[e*BSW_PWC_KEY_W+:BSW_PWC_KEY_W]),
          .eng_lookup_valid  (lookup_valid_s2 && (lookup_engine_s2 == e)),
          .eng_lookup_hit    (pwc_lookup_hit),
          .eng_lookup_level  (pwc_lookup_level),
          .eng_lookup_ppn    (pwc_lookup_ppn),
          .eng_lookup_global (pwc_lookup_global),
          .sf_start_valid    (sf_start_valid),
          .sf_start_q        (sf_start_q),
          .sf_finish_q       (sf_finish_q),
          .sf_msg_q          (sf_msg_q),
          .eng_read_valid    (mem_req_valid[e]),
          .eng_read_ready    (mem_req_ready[e]),
          .eng_read_addr     (mem_req_addr[e*BSW_PA_W+:BSW_PA_W]),
          .eng_read_atomic   (mem_req_atomic[e]),
          .eng_read_set_d    (mem_req_set_d[e]),
          .eng_read_pte      (mem_req_pte[e*BSW_AXI_DATA_W+:BSW_AXI_DATA_W]),
          .eng_read_abandon  (mem_req_abandon[e]),
          .eng_read_rsp_valid(mem_rsp_valid[e]),
          .eng_read_rsp_fault(mem_rsp_fault[e]),
          .eng_read_rsp_data (mem_rsp_data),
          .eng_ac_lost       (eng_ac_lost[e]),
          .eng_glookup_req   (eng_glookup_req[e]),
          .eng_glookup_key   (eng_glookup_key[e*BSW_PWC_KEY_W+:BSW_PWC_KEY_W]),
          .eng_glookup_grant (glookup_grant[e]),
          .eng_glookup_valid (glookup_grant_s1[e]),
          .eng_gleaf_hit     (pwc_gleaf_hit),
          .eng_gleaf_size    (pwc_gleaf_size),
          .eng_gleaf_ppn     (pwc_gleaf_ppn),
          .eng_gnode_hit     (pwc_gnode_hit),
          .eng_gnode_level   (pwc_gnode_level),
          .eng_gnode_ppn     (pwc_gnode_ppn),
          .eng_install_valid (eng_install_valid[e]),
          .eng_install_kind  (eng_install_kind[e*BSW_PWC_KIND_W+:BSW_PWC_KIND_W]),
          .eng_install_key   (eng_install_key[e*BSW_PWC_KEY_W+:BSW_PWC_KEY_W]),
          .eng_install_size  (eng_install_size[e*BSW_SIZE_W+:BSW_SIZE_W]),
          .eng_install_level (eng_install_level[e*BSW_LEVEL_W+:BSW_LEVEL_W]),
          .eng_install_ppn   (eng_install_ppn[e*BSW_PPN_W+:BSW_PPN_W]),
          .eng_install_global(eng_install_global[e]),
          .eng_rsp_valid     (eng_rsp_valid[e]),
          .eng_rsp_ready     (eng_rsp_ready[e]),
          .eng_rsp_msg       (eng_rsp_msg[e*BSW_WRSP_W+:BSW_WRSP_W])
      );
    end
  endgenerate

  // Flag a stamp BSW_AGE_LIMIT or more fences behind the finished count
  // Engines are restamped at every finish, so only the output register can fall behind.
  reg aged_s0;
  reg aged_q;

  always @(*) begin : p_aged
    integer i;
    reg [BSW_SEQ_W-1:0] behind;
    aged_s0 = 1'b0;
    for (i = 0; i < NUM_WALK; i = i + 1) begin
      behind = sf_seq - eng_rsp_msg[i*BSW_WRSP_W+BSW_WRSP_FILL_LSB+BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
      if (!eng_idle[i] && !behind[BSW_SEQ_W-1] && (behind >= BSW_AGE_LIMIT)) begin
        aged_s0 = 1'b1;
      end
    end
    behind = sf_seq - rsp_msg_q[BSW_WRSP_FILL_LSB+BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
    if (rsp_valid_q && !behind[BSW_SEQ_W-1] && (behind >= BSW_AGE_LIMIT)) begin
      aged_s0 = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_q <= 1'b0;
    end else begin
      aged_q <= aged_s0;
    end
  end

  assign walk_aged = aged_q;

  // Count lost compares
  // The memory port answers one engine per cycle, so at most one compare is judged in a cycle.
  assign walk_ac_lost = |eng_ac_lost;

  // Register one walk cache install per cycle
  reg                ins_found;
  reg [ENGINE_W-1:0] ins_index;
  always @(*) begin : pick_install
    integer i;
    ins_found = 1'b0;
    ins_index = {ENGINE_W{1'b0}};
    for (i = NUM_WALK - 1; i >= 0; i = i - 1) begin
      if (eng_install_valid[i]) begin
        ins_found = 1'b1;
        ins_index = i[ENGINE_W-1:0];
      end
    end
  end

  reg                      ins_valid_q;
  reg [ BSW_PWC_KEY_W-1:0] ins_key_q;
  reg [   BSW_LEVEL_W-1:0] ins_level_q;
  reg [     BSW_PPN_W-1:0] ins_ppn_q;
  reg                      ins_global_q;
  reg [BSW_PWC_KIND_W-1:0] ins_kind_q;
  reg [    BSW_SIZE_W-1:0] ins_size_q;

  // A fence start drops every install in flight, because its data may predate the fence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_valid_q  <= 1'b0;
      ins_key_q    <= {BSW_PWC_KEY_W{1'b0}};
      ins_level_q  <= 2'd0;
      ins_ppn_q    <= {BSW_PPN_W{1'b0}};
      ins_global_q <= 1'b0;
      ins_kind_q   <= BSW_PWC_KIND_VS_NODE;
      ins_size_q   <= BSW_SIZE_4K;
    end else begin
      ins_valid_q <= ins_found && !sf_start_valid;
      if (ins_found) begin
        ins_key_q    <= eng_install_key[ins_index*BSW_PWC_KEY_W+:BSW_PWC_KEY_W];
        ins_kind_q   <= eng_install_kind[ins_index*BSW_PWC_KIND_W+:BSW_PWC_KIND_W];
        ins_size_q   <= eng_install_size[ins_index*BSW_SIZE_W+:BSW_SIZE_W];
        ins_level_q  <= eng_install_level[ins_index*BSW_LEVEL_W+:BSW_LEVEL_W];
        ins_ppn_q    <= eng_install_ppn[ins_index*BSW_PPN_W+:BSW_PPN_W];
        ins_global_q <= eng_install_global[ins_index];
      end
    end
  end

  // Steer the install to its cache by kind: VS-stage node, G-stage node, G-stage leaf
  assign pwc_install_valid       = ins_valid_q && (ins_kind_q == BSW_PWC_KIND_VS_NODE);
  assign pwc_install_key         = ins_key_q;
  assign pwc_install_level       = ins_level_q;
  assign pwc_install_ppn         = ins_ppn_q;
  assign pwc_install_global      = ins_global_q;
  assign pwc_gnode_install_valid = ins_valid_q && (ins_kind_q == BSW_PWC_KIND_G_NODE);
  assign pwc_gnode_install_key   = ins_key_q;
  assign pwc_gnode_install_level = ins_level_q;
  assign pwc_gnode_install_ppn   = ins_ppn_q;
  assign pwc_gleaf_install_valid = ins_valid_q && (ins_kind_q == BSW_PWC_KIND_G_LEAF);
  assign pwc_gleaf_install_key   = ins_key_q;
  assign pwc_gleaf_install_size  = ins_size_q;
  assign pwc_gleaf_install_ppn   = ins_ppn_q;

  // Pick one finished engine per cycle
  bsw_rr_arb #(
      .N(NUM_WALK)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eng_rsp_valid),
      .grant  (rsp_grant),
      .advance(rsp_load)
  );

  reg [BSW_WRSP_W-1:0] rsp_msg_sel;
  always @(*) begin : select_result
    integer i;
    rsp_msg_sel = {BSW_WRSP_W{1'b0}};
    for (i = 0; i < NUM_WALK; i = i + 1) begin
      if (rsp_grant[i]) begin
        rsp_msg_sel = rsp_msg_sel | eng_rsp_msg[i*BSW_WRSP_W+:BSW_WRSP_W];
      end
    end
  end

  // Load the output register whenever it is empty or being taken
  // An engine's judgement of a finish in the load cycle is in the loaded message. A loaded result
  // is held as shown, and its stamp lets the L2 and the L1 judge later fences.
  assign rsp_load      = (|eng_rsp_valid) && (!rsp_valid_q || walk_rsp_ready);
  assign eng_rsp_ready = rsp_grant & {NUM_WALK{rsp_load}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_msg_q   <= {BSW_WRSP_W{1'b0}};
    end else begin
      if (rsp_load) begin
        rsp_valid_q <= 1'b1;
        rsp_msg_q   <= rsp_msg_sel;
      end else if (walk_rsp_ready) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  assign walk_rsp_valid = rsp_valid_q;
  assign walk_rsp_msg   = rsp_msg_q;

endmodule

`default_nettype wire
