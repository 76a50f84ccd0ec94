// L2 fence removal twin checks
`default_nettype none

module bsw_formal_twin_l2_fenced #(
    parameter L2_ROWS = 64,
    parameter L2_WAYS = 8,
    parameter L2_CAM  = 64,
    parameter ENTRIES = 2 * L2_ROWS * L2_WAYS,
    parameter ROW_W   = $clog2(L2_ROWS)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sf_start_valid,
    input logic                        sf_finish_valid,
    input logic [      BSW_FMSG_W-1:0] sf_msg,
    input logic [       BSW_SEQ_W-1:0] p1_seq,
    input logic [       BSW_VPN_W-1:0] p1_vpn,
    input logic [       BSW_L2E_W-1:0] p1_key,
    input logic                        p3_valid,
    input logic [                 2:0] p3_op,
    input logic                        sa_commit_p3,
    input logic                        cam_commit_p3,
    input logic [         ENTRIES-1:0] sa_valid,
    input logic [         ENTRIES-1:0] sa_virt,
    input logic [          L2_CAM-1:0] cam_valid,
    input logic [L2_CAM*BSW_L2E_W-1:0] cam_data,
    input logic                        sa_write,
    input logic                        sa_write_bank,
    input logic [           ROW_W-1:0] sa_write_row,
    input logic [         L2_WAYS-1:0] sa_write_way,
    input logic [          L2_CAM-1:0] cam_write,
    input logic [       BSW_L2E_W-1:0] sa_key_p2
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  // Keep the last 128 started fences, and judge a fill by the 120 after its number
  localparam KEEP_W = 7;
  localparam KEEP = 1 << KEEP_W;
  localparam [BSW_SEQ_W-1:0] RULE2_WINDOW = BSW_SEQ_W'(120);

  wire [BSW_SEQ_W-1:0] sf_msg_seq = sf_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  // Judge a context by a fence without an address or ASID
  function automatic logic whole_cover(input logic [BSW_FMSG_W-1:0] fence, input logic virt,
                                       input logic [BSW_VMID_W-1:0] vmid);
    return !fence[BSW_FMSG_NOP_BIT] && !fence[BSW_FMSG_USE_ADDR_BIT] &&
        !fence[BSW_FMSG_USE_ASID_BIT] && (fence[BSW_FMSG_VIRT_BIT] == virt) &&
        (!virt || (fence[BSW_FMSG_GSTAGE_BIT] && fence[BSW_FMSG_ALL_VMID_BIT]) ||
         (fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == vmid));
  endfunction

  // Judge a fill by any fence form
  // The page is taken at the larger of the entry and its VS-stage leaf, and HFENCE.GVMA covers
  // every V 1 fill of its VMID, as the block removes more than an address fence needs.
  function automatic logic fill_cover(input logic [BSW_FMSG_W-1:0] fence,
                                      input logic [BSW_L2E_W-1:0] key,
                                      input logic [BSW_VPN_W-1:0] vpn);
    logic [BSW_SIZE_W-1:0] size;
    logic [ BSW_VPN_W-1:0] mask;
    logic                  virt;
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
    return !fence[BSW_FMSG_NOP_BIT] && (fence[BSW_FMSG_VIRT_BIT] == virt) &&
        (!virt || fence[BSW_FMSG_ALL_VMID_BIT] ||
         (fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == key[BSW_L2E_VMID_LSB+:BSW_VMID_W])) &&
        (fence[BSW_FMSG_GSTAGE_BIT] || !fence[BSW_FMSG_USE_ASID_BIT] ||
         (!key[BSW_L2E_G_BIT] &&
          (fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == key[BSW_L2E_ASID_LSB+:BSW_ASID_W]))) &&
        (fence[BSW_FMSG_GSTAGE_BIT] || !fence[BSW_FMSG_USE_ADDR_BIT] ||
         (((fence[BSW_FMSG_VPN_LSB+:BSW_VPN_W] ^ vpn) & mask) == '0));
  endfunction

  // Judge a context by any fence form without an address
  function automatic logic context_cover(input logic [BSW_FMSG_W-1:0] fence, input logic virt,
                                         input logic [BSW_VMID_W-1:0] vmid,
                                         input logic [BSW_ASID_W-1:0] asid, input logic is_global);
    logic same_vmid;
    logic asid_ok;
    same_vmid = fence[BSW_FMSG_VMID_LSB+:BSW_VMID_W] == vmid;
    asid_ok = !fence[BSW_FMSG_USE_ASID_BIT] ||
        (!is_global && (fence[BSW_FMSG_ASID_LSB+:BSW_ASID_W] == asid));
    return !fence[BSW_FMSG_NOP_BIT] && !fence[BSW_FMSG_USE_ADDR_BIT] &&
        (fence[BSW_FMSG_VIRT_BIT] == virt) &&
        (!virt ? asid_ok : fence[BSW_FMSG_GSTAGE_BIT] ?
                           (fence[BSW_FMSG_ALL_VMID_BIT] || same_vmid) : (same_vmid && asid_ok));
  endfunction

  // Keep the message of every recent started fence by its number
  logic [BSW_FMSG_W-1:0] hist_msg  [KEEP];
  logic [      KEEP-1:0] hist_live;
  logic [ BSW_SEQ_W-1:0] started_q;

  always_ff @(posedge clk) begin
    if (sf_start_valid) hist_msg[sf_msg_seq[KEEP_W-1:0]] <= sf_msg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_live <= '0;
      started_q <= '0;
    end else if (sf_start_valid) begin
      hist_live[sf_msg_seq[KEEP_W-1:0]] <= 1'b1;
      started_q <= sf_msg_seq;
    end
  end

  // Name the bank entry a commit writes
  logic [ENTRIES-1:0] sa_rewrite;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < L2_ROWS; row++) begin
        for (int way = 0; way < L2_WAYS; way++) begin
          sa_rewrite[(bank*L2_ROWS+row)*L2_WAYS+way] = sa_write &&
              (sa_write_bank == bank[0]) && (sa_write_row == ROW_W'(row)) && sa_write_way[way];
        end
      end
    end
  end

  // Keep the whole context of every bank entry
  // The bank flops keep only hashes of the VMID and ASID, so the context is kept here.
  logic [ BSW_L2E_W-1:0] key_p3;
  logic [   ENTRIES-1:0] entry_virt;
  logic [   ENTRIES-1:0] entry_global;
  logic [BSW_VMID_W-1:0] entry_vmid  [ENTRIES];
  logic [BSW_ASID_W-1:0] entry_asid  [ENTRIES];

  always_ff @(posedge clk) key_p3 <= sa_key_p2;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (sa_rewrite[entry]) begin
        entry_virt[entry]   <= key_p3[BSW_L2E_VIRT_BIT];
        entry_global[entry] <= key_p3[BSW_L2E_G_BIT];
        entry_vmid[entry]   <= key_p3[BSW_L2E_VMID_LSB+:BSW_VMID_W];
        entry_asid[entry]   <= key_p3[BSW_L2E_ASID_LSB+:BSW_ASID_W];
      end
    end
  end

  logic [ L2_CAM-1:0] cam_cover;
  logic [ENTRIES-1:0] sa_cover;

  always_comb begin
    for (int entry = 0; entry < L2_CAM; entry++) begin
      cam_cover[entry] = whole_cover(
        sf_msg,
        cam_data[entry*BSW_L2E_W+BSW_L2E_VIRT_BIT],
        cam_data[entry*BSW_L2E_W+BSW_L2E_VMID_LSB+:BSW_VMID_W]
      );
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      sa_cover[entry] = sa_valid[entry] && context_cover(
          sf_msg, entry_virt[entry], entry_vmid[entry], entry_asid[entry], entry_global[entry]);
    end
  end

  // Mark the entries the fence in progress found, and those of finished fences
  // Every fence is watched. Marks move to the finished set at the finish, where they are checked
  // from then on, and are dropped when their entry is cleared or written again.
  logic [ENTRIES-1:0] sa_cur;
  logic [ENTRIES-1:0] sa_old;
  logic [ L2_CAM-1:0] cam_cur;
  logic [ L2_CAM-1:0] cam_old;

  wire  [ENTRIES-1:0] sa_keep = sa_valid & ~sa_rewrite;
  wire  [ L2_CAM-1:0] cam_keep = cam_valid & ~cam_write;
  wire  [ENTRIES-1:0] sa_cur_next = sa_keep & (sa_cur | (sf_start_valid ? sa_cover : '0));
  wire  [ L2_CAM-1:0] cam_cur_next = cam_keep & (cam_cur | (sf_start_valid ? cam_cover : '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_cur  <= '0;
      sa_old  <= '0;
      cam_cur <= '0;
      cam_old <= '0;
    end else if (sf_finish_valid) begin
      sa_cur  <= '0;
      sa_old  <= sa_keep & (sa_old | sa_cur_next);
      cam_cur <= '0;
      cam_old <= cam_keep & (cam_old | cam_cur_next);
    end else begin
      sa_cur  <= sa_cur_next;
      sa_old  <= sa_keep & sa_old;
      cam_cur <= cam_cur_next;
      cam_old <= cam_keep & cam_old;
    end
  end

  wire [ENTRIES-1:0] sa_due = sa_old | (sf_finish_valid ? sa_cur : '0);
  wire [ L2_CAM-1:0] cam_due = cam_old | (sf_finish_valid ? cam_cur : '0);

  a_twin_l2_bank_removed :
  assert property (@(posedge clk) disable iff (!rst_n) (sa_valid & sa_due) == '0)
  else $error("bsw_l2: bank entry still valid at or after the finish of a fence that covers it");

  a_twin_l2_cam_removed :
  assert property (@(posedge clk) disable iff (!rst_n) (cam_valid & cam_due) == '0)
  else
    $error(
        "bsw_l2: CAM entries %h still valid at or after the finish of a covering fence",
        cam_valid & cam_due
    );

  // Carry the fill and the fence counts of its P2 cycle along the pipeline
  logic [BSW_SEQ_W-1:0] p2_fill_seq;
  logic [BSW_SEQ_W-1:0] p3_fill_seq;
  logic [BSW_VPN_W-1:0] p2_fill_vpn;
  logic [BSW_VPN_W-1:0] p3_fill_vpn;
  logic [BSW_L2E_W-1:0] p2_fill_key;
  logic [BSW_L2E_W-1:0] p3_fill_key;
  logic [BSW_SEQ_W-1:0] p3_started;
  logic                 p3_new;
  logic [BSW_SEQ_W-1:0] p3_new_seq;

  always_ff @(posedge clk) begin
    p2_fill_seq <= p1_seq;
    p3_fill_seq <= p2_fill_seq;
    p2_fill_vpn <= p1_vpn;
    p3_fill_vpn <= p2_fill_vpn;
    p2_fill_key <= p1_key;
    p3_fill_key <= p2_fill_key;
    p3_started  <= started_q;
    p3_new      <= sf_start_valid;
    p3_new_seq  <= sf_msg_seq;
  end

  wire p3_fill_op = p3_valid &&
      ((p3_op == BSW_L2_OP_FILL) || (p3_op == BSW_L2_OP_INSTALL) || (p3_op == BSW_L2_OP_CAMFILL));

  // Find a fence that started by the fill's P2 cycle after its stamp and covers it
  // A fence counts while the fill's stamp is at most 120 fences behind the last fence started
  // before P2, or, for a fence that started in P2 itself, at most 120 behind that fence.
  logic rule2_hit;
  logic [BSW_SEQ_W-1:0] rule2_seq;

  always_comb begin
    logic [BSW_SEQ_W-1:0] lag;
    logic [BSW_SEQ_W-1:0] fence;
    logic                 counted;
    rule2_hit = 1'b0;
    rule2_seq = '0;
    fence = '0;
    counted = 1'b0;
    lag = p3_started - p3_fill_seq;
    if (p3_fill_op) begin
      for (int distance = 1; distance <= RULE2_WINDOW; distance++) begin
        fence = p3_fill_seq + BSW_SEQ_W'(distance);
        counted = ((lag <= RULE2_WINDOW) && (BSW_SEQ_W'(distance) <= lag)) ||
            (p3_new && (fence == p3_new_seq));
        if (counted && hist_live[fence[KEEP_W-1:0]] && fill_cover(
                hist_msg[fence[KEEP_W-1:0]], p3_fill_key, p3_fill_vpn
            ) && !rule2_hit) begin
          rule2_hit = 1'b1;
          rule2_seq = fence;
        end
      end
    end
  end

  a_twin_l2_rule2 :
  assert property (@(posedge clk) disable iff (!rst_n) !rule2_hit || (!sa_commit_p3 && !cam_commit_p3))
  else
    $error(
        "bsw_l2: fill stamped %0d installed after covering fence %0d started",
        p3_fill_seq,
        rule2_seq
    );

endmodule

`default_nettype wire
