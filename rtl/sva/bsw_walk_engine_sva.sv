// Walk engine A/D update checker
module bsw_walk_engine_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      eng_start,
    input logic [    BSW_WREQ_W-1:0] eng_start_msg,
    input logic                      eng_read_valid,
    input logic                      eng_read_atomic,
    input logic                      eng_read_set_d,
    input logic [BSW_AXI_DATA_W-1:0] eng_read_pte,
    input logic                      eng_phase_g,
    input logic                      eng_g_final,
    input logic                      eng_g_write,
    input logic                      eng_read_abandon,
    input logic                      eng_walking,
    input logic [    BSW_FMSG_W-1:0] sf_msg
);

  `include "bsw_defs.vh"
  `include "bsw_walk.vh"

  // Keep the request of the current walk
  logic [BSW_MISS_W-1:0] miss_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= '0;
    end else if (eng_start) begin
      miss_q <= eng_start_msg[BSW_WREQ_MISS_LSB+:BSW_MISS_W];
    end
  end

  // Access that the compared PTE must allow
  wire implicit = eng_phase_g && !eng_g_final;
  wire [BSW_ACC_W-1:0] acc = implicit ? (eng_g_write ? BSW_ACC_WRITE : BSW_ACC_READ) :
      miss_q[BSW_MISS_ACC_LSB+:BSW_ACC_W];
  wire user = eng_phase_g || (miss_q[BSW_MISS_PRIV_LSB+:BSW_PRIV_W] == BSW_PRIV_U);
  wire hlvx = miss_q[BSW_MISS_HLVX_BIT] && !implicit;
  wire virt = miss_q[BSW_MISS_VIRT_BIT];
  wire sum = virt ? miss_q[BSW_MISS_VSUM_BIT] : miss_q[BSW_MISS_SUM_BIT];
  wire mxr = !implicit && (miss_q[BSW_MISS_MXR_BIT] || (!eng_phase_g && virt && miss_q[BSW_MISS_VMXR_BIT]));

  // Recompute the permission of the compared PTE
  wire r = eng_read_pte[BSW_PTE_R_BIT];
  wire w = eng_read_pte[BSW_PTE_W_BIT];
  wire x = eng_read_pte[BSW_PTE_X_BIT];
  wire u = eng_read_pte[BSW_PTE_U_BIT];
  wire read_ok = hlvx ? x : (r || (mxr && x));
  wire type_ok = (acc == BSW_ACC_EXEC) ? x : (acc == BSW_ACC_WRITE) ? w : read_ok;
  wire priv_ok = eng_phase_g ? u : user ? u : (!u || (sum && acc != BSW_ACC_EXEC));

  a_ac_permitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_read_valid && eng_read_atomic |-> type_ok && priv_ok)
  else $error("bsw_walk_engine: AtomicCompare of a PTE that denies the access");

  a_ac_set_d :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_read_valid && eng_read_atomic |-> eng_read_set_d == (acc == BSW_ACC_WRITE))
  else $error("bsw_walk_engine: AtomicCompare sets D for a non-write or misses it for a write");

  // A/D update only where the stage enables it
  a_ac_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_read_valid && eng_read_atomic |->
      (eng_phase_g ? miss_q[BSW_MISS_S2_ADUE_BIT] : miss_q[BSW_MISS_S1_ADUE_BIT]))
  else $error("bsw_walk_engine: AtomicCompare with the stage's ADUE clear");

  // Corner cases
  c_addr_fence_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_read_abandon && eng_walking && sf_msg[BSW_FMSG_USE_ADDR_BIT] && !sf_msg[BSW_FMSG_NOP_BIT]);

endmodule
