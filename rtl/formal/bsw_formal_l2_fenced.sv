// L2 fence removal formal checks
`default_nettype none

module bsw_formal_l2_fenced #(
    parameter L2_ROWS = 16,
    parameter L2_WAYS = 2,
    parameter L2_CAM  = 2,
    parameter ENTRIES = 2 * L2_ROWS * L2_WAYS,
    parameter ROW_W   = $clog2(L2_ROWS)
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             sf_start_valid,
    input wire                             sf_finish_valid,
    input wire [           BSW_FMSG_W-1:0] sf_msg,
    input wire                             p1_valid,
    input wire [                      2:0] p1_op,
    input wire [            BSW_SEQ_W-1:0] p1_seq,
    input wire [            BSW_VPN_W-1:0] p1_vpn,
    input wire [            BSW_L2E_W-1:0] p1_key,
    input wire                             p3_valid,
    input wire [                      2:0] p3_op,
    input wire [           BSW_MISS_W-1:0] p3_miss,
    input wire                             sa_commit_p3,
    input wire                             cam_commit_p3,
    input wire [              ENTRIES-1:0] sa_valid,
    input wire [              ENTRIES-1:0] sa_virt,
    input wire [               L2_CAM-1:0] cam_valid,
    input wire [     L2_CAM*BSW_L2E_W-1:0] cam_data,
    input wire                             sa_write,
    input wire                             sa_write_bank,
    input wire [                ROW_W-1:0] sa_write_row,
    input wire [              L2_WAYS-1:0] sa_write_way,
    input wire [               L2_CAM-1:0] cam_write,
    input wire [            BSW_SEQ_W-1:0] fence_started,
    input wire [                      2:0] fence_state,
    input wire [           BSW_FMSG_W-1:0] fence_cur,
    input wire [           BSW_FMSG_W-1:0] fence_hist     [0:BSW_L2_HIST-1],
    input wire [                    127:0] old_live,
    input wire [                    127:0] old_whole,
    input wire [                    127:0] old_virt,
    input wire [                    127:0] old_by_asid,
    input wire [                    127:0] old_all_vmid,
    input wire [                128*4-1:0] old_vhash,
    input wire [                128*4-1:0] old_ahash,
    input wire [            BSW_L2E_W-1:0] sa_key_p2,
    input wire [              ENTRIES-1:0] sa_g,
    input wire [ENTRIES*BSW_L2_HASH_W-1:0] sa_ahash,
    input wire [ENTRIES*BSW_L2_HASH_W-1:0] sa_vhash,
    input wire [            BSW_VPN_W-1:0] sa_vpn_p2
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  integer i;

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Pick the watched fence
  wire [31:0] watch_value;
  bsw_formal_anyconst u_watch (.value(watch_value));
  wire [BSW_SEQ_W-1:0] watch_seq = watch_value[BSW_SEQ_W-1:0];
  wire [BSW_SEQ_W-1:0] sf_msg_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
  wire watch_start = sf_start_valid && (sf_msg_seq == watch_seq);
  wire watch_finish = sf_finish_valid && (sf_msg_seq == watch_seq);

  // Judge a context by a fence without an address or ASID
  function automatic whole_cover(input [BSW_FMSG_W-1:0] fence, input virt,
                                 input [BSW_VMID_W-1:0] vmid);
    begin
      whole_cover = !fence[BSW_FMSG_NOP_BIT] && !fence[BSW_FMSG_USE_ADDR_BIT] &&
          !fence[BSW_FMSG_USE_ASID_BIT] && (fence[BSW_FMSG_VIRT_BIT] == virt) &&
          (!virt || (fence[BSW_FMSG_GSTAGE_BIT] && fence[BSW_FMSG_ALL_VMID_BIT]) ||
           (fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == vmid));
    end
  endfunction

  // Judge a fill by any fence form
  // The page is taken at the larger of the entry and its VS-stage leaf, and HFENCE.GVMA covers
  // every V 1 fill of its VMID, as the block removes more than an address fence needs.
  function automatic fill_cover(input [BSW_FMSG_W-1:0] fence, input [BSW_L2E_W-1:0] key,
                                input [BSW_VPN_W-1:0] vpn);
    reg [BSW_SIZE_W-1:0] size;
    reg [BSW_VPN_W-1:0] mask;
    reg virt;
    begin
      size = (key[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W] > key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W]) ?
          key[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W] : key[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
      case (size)
        BSW_SIZE_4K: mask = {BSW_VPN_W{1'b1}};
        BSW_SIZE_64K: mask = {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
        BSW_SIZE_2M: mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
        BSW_SIZE_1G: mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
        default: mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
      endcase
      virt = key[BSW_L2E_VIRT_BIT];
      fill_cover = !fence[BSW_FMSG_NOP_BIT] && (fence[BSW_FMSG_VIRT_BIT] == virt) &&
          (!virt || fence[BSW_FMSG_ALL_VMID_BIT] ||
           (fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == key[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
          (fence[BSW_FMSG_GSTAGE_BIT] || !fence[BSW_FMSG_USE_ASID_BIT] ||
           (!key[BSW_L2E_G_BIT] &&
            (fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == key[BSW_L2E_ASID_LSB+:BSW_ASID_W]))) &&
          (fence[BSW_FMSG_GSTAGE_BIT] || !fence[BSW_FMSG_USE_ADDR_BIT] ||
           (((fence[BSW_FMSG_VPN_LSB+:BSW_VPN_W] ^ vpn) & mask) == {BSW_VPN_W{1'b0}}));
    end
  endfunction

  // Judge a bank entry by its V bit alone, for the fences that cover a whole V 0 or V 1 space
  function automatic space_cover(input [BSW_FMSG_W-1:0] fence, input virt);
    begin
      space_cover = !fence[BSW_FMSG_NOP_BIT] && !fence[BSW_FMSG_USE_ADDR_BIT] &&
          !fence[BSW_FMSG_USE_ASID_BIT] && (fence[BSW_FMSG_VIRT_BIT] == virt) &&
          (!virt || (fence[BSW_FMSG_GSTAGE_BIT] && fence[BSW_FMSG_ALL_VMID_BIT]));
    end
  endfunction

  reg [L2_CAM-1:0] cam_cover;
  always @(*) begin
    for (i = 0; i < L2_CAM; i = i + 1) begin
      cam_cover[i] = whole_cover(
        sf_msg,
        cam_data[i*BSW_L2E_W+BSW_L2E_VIRT_BIT],
        cam_data[i*BSW_L2E_W+BSW_L2E_VMID_LSB+:BSW_VMID_W]
      );
    end
  end

  // Follow the watched fence and count the fences started after it
  reg                  watch_seen_q;
  reg                  watch_done_q;
  reg [BSW_FMSG_W-1:0] watch_msg_q;
  reg [           6:0] watch_after_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_seen_q  <= 1'b0;
      watch_done_q  <= 1'b0;
      watch_msg_q   <= {BSW_FMSG_W{1'b0}};
      watch_after_q <= 7'd0;
    end else if (watch_start) begin
      watch_seen_q  <= 1'b1;
      watch_done_q  <= 1'b0;
      watch_msg_q   <= sf_msg;
      watch_after_q <= 7'd0;
    end else begin
      if (watch_finish) watch_done_q <= 1'b1;
      if (sf_start_valid && (watch_after_q != 7'd127)) watch_after_q <= watch_after_q + 7'd1;
    end
  end

  // Name the bank entry a commit writes
  reg [ENTRIES-1:0] sa_rewrite;
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      sa_rewrite[i] = sa_write && (sa_write_bank == (i / (L2_ROWS * L2_WAYS))) &&
          (sa_write_row == ((i / L2_WAYS) % L2_ROWS)) && sa_write_way[i%L2_WAYS];
    end
  end

  // Mark the entries the watched fence finds, until they are cleared or written again
  reg [ENTRIES-1:0] sa_stale_q;
  reg [ L2_CAM-1:0] cam_stale_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_stale_q  <= {ENTRIES{1'b0}};
      cam_stale_q <= {L2_CAM{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        sa_stale_q[i] <= sa_valid[i] && !sa_rewrite[i] &&
            (sa_stale_q[i] || (watch_start && space_cover(sf_msg, sa_virt[i])));
      end
      cam_stale_q <= cam_valid & ~cam_write &
          (cam_stale_q | (watch_start ? cam_cover : {L2_CAM{1'b0}}));
    end
  end

  // Judge a context by any fence form without an address
  function automatic context_cover(input [BSW_FMSG_W-1:0] fence, input virt,
                                   input [BSW_VMID_W-1:0] vmid, input [BSW_ASID_W-1:0] asid,
                                   input is_global);
    reg same_vmid;
    reg asid_ok;
    begin
      same_vmid = fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == vmid;
      asid_ok = !fence[BSW_FMSG_USE_ASID_BIT] ||
          (!is_global && (fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == asid));
      context_cover = !fence[BSW_FMSG_NOP_BIT] && !fence[BSW_FMSG_USE_ADDR_BIT] &&
          (fence[BSW_FMSG_VIRT_BIT] == virt) &&
          (!virt ? asid_ok : fence[BSW_FMSG_GSTAGE_BIT] ?
                             (fence[BSW_FMSG_ALL_VMID_BIT] || same_vmid) : (same_vmid && asid_ok));
    end
  endfunction

  // Judge a bank entry by a fence with an address
  // HFENCE.GVMA with an address removes every V 1 entry of its VMID, as the block promises. The
  // page of a V 1 entry is taken at the larger of its size and its VS-stage leaf size.
  function automatic address_cover(input [BSW_FMSG_W-1:0] fence, input virt,
                                   input [BSW_VMID_W-1:0] vmid, input [BSW_ASID_W-1:0] asid,
                                   input is_global, input [BSW_VPN_W-1:0] vpn,
                                   input [BSW_SIZE_W-1:0] size);
    reg same_vmid;
    reg asid_ok;
    reg [BSW_VPN_W-1:0] mask;
    begin
      case (size)
        BSW_SIZE_4K: mask = {BSW_VPN_W{1'b1}};
        BSW_SIZE_64K: mask = {{(BSW_VPN_W - 4) {1'b1}}, 4'd0};
        BSW_SIZE_2M: mask = {{(BSW_VPN_W - 9) {1'b1}}, 9'd0};
        BSW_SIZE_1G: mask = {{(BSW_VPN_W - 18) {1'b1}}, 18'd0};
        default: mask = {{(BSW_VPN_W - 27) {1'b1}}, 27'd0};
      endcase
      same_vmid = fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == vmid;
      asid_ok = !fence[BSW_FMSG_USE_ASID_BIT] ||
          (!is_global && (fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == asid));
      address_cover = !fence[BSW_FMSG_NOP_BIT] && fence[BSW_FMSG_USE_ADDR_BIT] &&
          (fence[BSW_FMSG_VIRT_BIT] == virt) &&
          (fence[BSW_FMSG_GSTAGE_BIT] ? (virt && (fence[BSW_FMSG_ALL_VMID_BIT] || same_vmid)) :
           ((!virt || same_vmid) && asid_ok &&
            (((fence[BSW_FMSG_VPN_LSB+:BSW_VPN_W] ^ vpn) & mask) == {BSW_VPN_W{1'b0}})));
    end
  endfunction

  // Pick the watched bank entry and keep its whole context
  // The bank flops keep only hashes of the VMID and ASID, so the context of one entry is kept here.
  localparam ENTRY_W = $clog2(ENTRIES);

  wire [31:0] entry_value;
  bsw_formal_anyconst u_entry (.value(entry_value));
  wire [ENTRY_W-1:0] watch_entry = entry_value[ENTRY_W-1:0];

  reg [BSW_L2E_W-1:0] key_p3;
  reg entry_virt_q;
  reg entry_global_q;
  reg [BSW_VMID_W-1:0] entry_vmid_q;
  reg [BSW_ASID_W-1:0] entry_asid_q;
  reg entry_stale_q;
  reg [BSW_VPN_W-1:0] vpn_p3;
  reg [BSW_VPN_W-1:0] entry_vpn_q;
  reg [BSW_SIZE_W-1:0] entry_size_q;
  reg entry_address_q;

  wire entry_cover = context_cover(
      sf_msg, entry_virt_q, entry_vmid_q, entry_asid_q, entry_global_q
  );

  wire [BSW_SIZE_W-1:0] key_size = key_p3[BSW_L2E_SIZE_LSB+:BSW_SIZE_W];
  wire [BSW_SIZE_W-1:0] key_vs_size = key_p3[BSW_L2E_VS_SIZE_LSB+:BSW_SIZE_W];
  wire entry_address = address_cover(
      sf_msg, entry_virt_q, entry_vmid_q, entry_asid_q, entry_global_q, entry_vpn_q, entry_size_q
  );

  always @(posedge clk) begin
    key_p3 <= sa_key_p2;
    vpn_p3 <= sa_vpn_p2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_virt_q   <= 1'b0;
      entry_global_q <= 1'b0;
      entry_vmid_q   <= {BSW_VMID_W{1'b0}};
      entry_asid_q   <= {BSW_ASID_W{1'b0}};
      entry_stale_q  <= 1'b0;
      entry_vpn_q    <= {BSW_VPN_W{1'b0}};
      entry_size_q   <= BSW_SIZE_4K;
      entry_address_q <= 1'b0;
    end else begin
      if (sa_rewrite[watch_entry]) begin
        entry_virt_q <= key_p3[BSW_L2E_VIRT_BIT];
        entry_global_q <= key_p3[BSW_L2E_G_BIT];
        entry_vmid_q <= key_p3[BSW_L2E_VMID_LSB+:BSW_VMID_W];
        entry_asid_q <= key_p3[BSW_L2E_ASID_LSB+:BSW_ASID_W];
        entry_vpn_q <= vpn_p3;
        entry_size_q <= (key_p3[BSW_L2E_VIRT_BIT] && (key_vs_size > key_size)) ?
            key_vs_size : key_size;
      end
      entry_address_q <= sa_valid[watch_entry] && !sa_rewrite[watch_entry] &&
          (entry_address_q || (watch_start && entry_address));
      entry_stale_q <= sa_valid[watch_entry] && !sa_rewrite[watch_entry] &&
          (entry_stale_q || (watch_start && entry_cover));
    end
  end

  // Carry the fill stamp and the fence state of P2 along the pipeline
  reg [BSW_SEQ_W-1:0] p2_fill_seq;
  reg [BSW_SEQ_W-1:0] p3_fill_seq;
  reg [BSW_VPN_W-1:0] p2_fill_vpn;
  reg [BSW_VPN_W-1:0] p3_fill_vpn;
  reg [BSW_L2E_W-1:0] p2_fill_key;
  reg [BSW_L2E_W-1:0] p3_fill_key;
  reg                 p3_after;
  reg [          6:0] p3_distance;

  always @(posedge clk) begin
    p2_fill_seq <= p1_seq;
    p3_fill_seq <= p2_fill_seq;
    p2_fill_vpn <= p1_vpn;
    p3_fill_vpn <= p2_fill_vpn;
    p2_fill_key <= p1_key;
    p3_fill_key <= p2_fill_key;
    p3_after    <= watch_seen_q || watch_start;
    p3_distance <= watch_start ? 7'd0 : watch_after_q;
  end

  wire p3_fill_op = p3_valid &&
      ((p3_op == BSW_L2_OP_FILL) || (p3_op == BSW_L2_OP_INSTALL) || (p3_op == BSW_L2_OP_CAMFILL));
  wire [BSW_SEQ_W-1:0] p3_before = watch_seq - p3_fill_seq;
  wire p3_old = p3_after && (p3_before != '0) &&
      ({1'b0, p3_before} + (BSW_SEQ_W + 1)'(p3_distance) <= (BSW_SEQ_W + 1)'(120));

  // Check the removal at the finish and rule 2 after the start
  always @(*) begin
    if (rst_n) begin
      if (watch_finish || watch_done_q) begin
        p_bank_removed : assert ((sa_valid & sa_stale_q) == {ENTRIES{1'b0}});
        p_cam_removed : assert ((cam_valid & cam_stale_q) == {L2_CAM{1'b0}});
        p_entry_removed : assert (!(sa_valid[watch_entry] && entry_stale_q));
      end
`ifdef BSW_CHECK_BANK_ADDRESS
      // Check from the cycle after the finish, because a probe clears its entries at the edge
      // that ends the finish cycle
      if (watch_done_q) begin
        p_entry_address_removed : assert (!(sa_valid[watch_entry] && entry_address_q));
      end
`endif
      if (p3_fill_op && p3_old && fill_cover(watch_msg_q, p3_fill_key, p3_fill_vpn)) begin
        p_rule2 : assert (!sa_commit_p3 && !cam_commit_p3);
      end
    end
  end

`ifdef BSW_CHECK_LEMMA
  // Relate the watched fence to the sequencer and its history
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_FLASH = 3'd1;
  localparam H = BSW_L2_HASH_W;

  wire [6:0] watch_slot = watch_seq[6:0];
  wire [BSW_VMID_W-1:0] watch_vmid = watch_msg_q[BSW_FMSG_VMID_LSB+:BSW_VMID_W];
  wire [H-1:0] watch_vhash = watch_vmid[3:0] ^ watch_vmid[7:4] ^ watch_vmid[11:8] ^
      {2'b00, watch_vmid[13:12]};
  wire [BSW_ASID_W-1:0] watch_asid = watch_msg_q[BSW_FMSG_ASID_LSB+:BSW_ASID_W];
  wire [H-1:0] watch_ahash = watch_asid[3:0] ^ watch_asid[7:4] ^ watch_asid[11:8] ^ watch_asid[15:12];

  wire [BSW_VMID_W-1:0] entry_vmid = entry_vmid_q;
  wire [BSW_ASID_W-1:0] entry_asid = entry_asid_q;

  always @(*) begin
    if (rst_n) begin
      assert (sa_virt[watch_entry] == entry_virt_q);
      assert (sa_g[watch_entry] == entry_global_q);
      assert (sa_vhash[watch_entry*H+:H] == (entry_vmid[3:0] ^ entry_vmid[7:4] ^ entry_vmid[11:8] ^
                                             {2'b00, entry_vmid[13:12]}));
      assert (sa_ahash[watch_entry*H+:H] == (entry_asid[3:0] ^ entry_asid[7:4] ^ entry_asid[11:8] ^
                                             entry_asid[15:12]));
    end
  end

  always @(*) begin
    if (rst_n && watch_seen_q && (watch_after_q != 7'd127)) begin
      assert (watch_msg_q[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == watch_seq);
      assert (fence_started == watch_seq + {1'b0, watch_after_q});
      if (watch_after_q < 7'd8) assert (fence_hist[watch_seq[2:0]] == watch_msg_q);
      assert (old_live[watch_slot] == !watch_msg_q[BSW_FMSG_NOP_BIT]);
      assert (old_whole[watch_slot] == !watch_msg_q[BSW_FMSG_USE_ADDR_BIT]);
      assert (old_virt[watch_slot] == watch_msg_q[BSW_FMSG_VIRT_BIT]);
      assert (old_by_asid[watch_slot] ==
              (watch_msg_q[BSW_FMSG_USE_ASID_BIT] && !watch_msg_q[BSW_FMSG_GSTAGE_BIT]));
      assert (old_all_vmid[watch_slot] == watch_msg_q[BSW_FMSG_ALL_VMID_BIT]);
      assert (old_vhash[watch_slot*H+:H] == watch_vhash);
      assert (old_ahash[watch_slot*H+:H] == watch_ahash);
      if (watch_after_q == 7'd0) begin
        assert (watch_done_q == (fence_state == F_IDLE));
        assert ((fence_state == F_IDLE) || (fence_cur == watch_msg_q));
      end
    end
    if (rst_n && (((sa_valid & sa_stale_q) != {ENTRIES{1'b0}}) ||
                  ((cam_valid & cam_stale_q) != {L2_CAM{1'b0}}) ||
                  (sa_valid[watch_entry] && entry_stale_q))) begin
      assert (watch_seen_q && (watch_after_q == 7'd0) && (fence_state == F_FLASH));
    end
  end
`endif

endmodule

`default_nettype wire
