// Shootdown port checks
`default_nettype none

module bsw_formal_twin_shoot #(
    parameter NUM_HARTS = 1,
    parameter NUM_SLICES = 2,
    // The operand checks follow every fence through a record that no lemma ties to the unit's
    // queues, so they stay off in the proof, which checks one watched fence in shoot msg instead.
    parameter CHECK_OPERANDS = 0
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [                 NUM_HARTS-1:0] fence_valid,
    input wire [                 NUM_HARTS-1:0] fence_ready,
    input wire [                 NUM_HARTS-1:0] fence_done,
    input wire [               2*NUM_HARTS-1:0] starve,
    input wire                                  fb_valid,
    input wire [                BSW_FMSG_W-1:0] fb_msg,
    input wire [               2*NUM_HARTS-1:0] l1_ack,
    input wire [                NUM_SLICES-1:0] slice_ack,
    input wire                                  ac_hold,
    input wire [                NUM_SLICES-1:0] ac_issued,
    input wire [                NUM_SLICES-1:0] ac_waiting,
    input wire [                 BSW_SEQ_W-1:0] fence_next_seq,
    input wire                                  miss_aged,
    input wire [               2*NUM_HARTS-1:0] l1_aged,
    input wire [                NUM_SLICES-1:0] slice_aged,
    input wire                                  aged_hold,
    input wire [NUM_HARTS*BSW_FENCE_TYPE_W-1:0] fence_type,
    input wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs1,
    input wire [        NUM_HARTS*BSW_XLEN-1:0] fence_rs2,
    input wire [                 NUM_HARTS-1:0] fence_rs1_x0,
    input wire [                 NUM_HARTS-1:0] fence_rs2_x0,
    input wire [                 NUM_HARTS-1:0] fence_virt,
    input wire [      NUM_HARTS*BSW_VMID_W-1:0] fence_vmid,
    input wire [                 NUM_HARTS-1:0] bcast_en,
    input wire [               NUM_HARTS*3-1:0] queue_count
);

  `include "bsw_defs.vh"

  localparam NUM_L1 = 2 * NUM_HARTS;
  localparam NUM_TARGETS = NUM_L1 + NUM_SLICES;
  localparam QUEUE_DEPTH = 4;
  localparam RECORDS = 8;

  integer h;
  integer t;
  genvar g;
  genvar e;

  // Count fences at the ports
  wire [NUM_TARGETS-1:0] target_ack = {slice_ack, l1_ack};
  wire [NUM_HARTS-1:0] accept = fence_valid & fence_ready;
  wire [BSW_HART_W-1:0] fb_hart = fb_msg[BSW_FMSG_HART_LSB+:BSW_HART_W];

  reg out_of_reset_q;
  reg [BSW_SEQ_W-1:0] sent_all_q;
  reg [BSW_SEQ_W-1:0] done_all_q;
  reg [BSW_SEQ_W-1:0] accepted_q[0:NUM_HARTS-1];
  reg [BSW_SEQ_W-1:0] sent_q[0:NUM_HARTS-1];
  reg [BSW_SEQ_W-1:0] done_q[0:NUM_HARTS-1];
  reg [BSW_SEQ_W-1:0] ack_count_q[0:NUM_TARGETS-1];
  reg [BSW_SEQ_W-1:0] acked_q[0:NUM_TARGETS-1];

  wire [BSW_SEQ_W-1:0] bcast_now = sent_all_q + {{BSW_SEQ_W - 1{1'b0}}, fb_valid};
  wire [BSW_SEQ_W-1:0] done_now = done_all_q + {{BSW_SEQ_W - 1{1'b0}}, |fence_done};
  wire [BSW_SEQ_W-1:0] in_flight = bcast_now - done_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      sent_all_q <= {BSW_SEQ_W{1'b0}};
      done_all_q <= {BSW_SEQ_W{1'b0}};
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        accepted_q[h] <= {BSW_SEQ_W{1'b0}};
        sent_q[h] <= {BSW_SEQ_W{1'b0}};
        done_q[h] <= {BSW_SEQ_W{1'b0}};
      end
      for (t = 0; t < NUM_TARGETS; t = t + 1) begin
        ack_count_q[t] <= {BSW_SEQ_W{1'b0}};
        acked_q[t] <= {BSW_SEQ_W{1'b0}};
      end
    end else begin
      out_of_reset_q <= 1'b1;
      sent_all_q <= bcast_now;
      done_all_q <= done_now;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (accept[h]) accepted_q[h] <= accepted_q[h] + 1'b1;
        if (fb_valid && (fb_hart == h[BSW_HART_W-1:0])) sent_q[h] <= sent_q[h] + 1'b1;
        if (fence_done[h]) done_q[h] <= done_q[h] + 1'b1;
      end
      for (t = 0; t < NUM_TARGETS; t = t + 1) begin
        if (target_ack[t]) ack_count_q[t] <= ack_count_q[t] + 1'b1;
        acked_q[t] <= ack_count_q[t];
      end
    end
  end

  // Delay the port inputs
  reg hold_q;
  reg issued_q;
  reg waiting_q;
  reg starve_q;
  reg aged_any_q;
  reg aged_hold_q;
  reg [NUM_HARTS-1:0] valid_q;
  reg [NUM_HARTS-1:0] ready_q;
  reg open_q;
  reg [NUM_HARTS-1:0] owed_q;
  reg turn_aged_q;

  // Rebuild the owed flags and the cause of a turn from the ports
  wire hold_rise = ac_hold && !hold_q;
  wire hold_fall = !ac_hold && hold_q;
  wire [NUM_HARTS-1:0] owed_now = hold_rise ? (valid_q & {NUM_HARTS{open_q}}) :
      (owed_q & valid_q & ~ready_q & {NUM_HARTS{open_q}});
  wire turn_aged_now = hold_fall ? aged_hold_q : turn_aged_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= 1'b1;
      issued_q    <= 1'b0;
      waiting_q   <= 1'b0;
      starve_q    <= 1'b0;
      aged_any_q  <= 1'b0;
      aged_hold_q <= 1'b0;
      valid_q     <= {NUM_HARTS{1'b0}};
      ready_q     <= {NUM_HARTS{1'b0}};
      open_q      <= 1'b0;
      owed_q      <= {NUM_HARTS{1'b0}};
      turn_aged_q <= 1'b0;
    end else begin
      hold_q      <= ac_hold;
      issued_q    <= |ac_issued;
      waiting_q   <= |ac_waiting;
      starve_q    <= |starve;
      aged_any_q  <= miss_aged || (|l1_aged) || (|slice_aged);
      aged_hold_q <= aged_hold;
      valid_q     <= fence_valid;
      ready_q     <= fence_ready;
      open_q      <= !(|starve) && !aged_hold;
      owed_q      <= owed_now;
      turn_aged_q <= turn_aged_now;
    end
  end

  // Find a target that has acknowledged no fence beyond the last done
  reg done_caught_up;

  always @(*) begin
    done_caught_up = 1'b0;
    for (t = 0; t < NUM_TARGETS; t = t + 1) begin
      if (acked_q[t] == done_now) done_caught_up = 1'b1;
    end
  end

  // Check done against the acknowledgments
  generate
    for (g = 0; g < NUM_TARGETS; g = g + 1) begin : g_done
      a_done_acked :
      assert property (@(posedge clk) !rst_n || (acked_q[g] - done_now <= BSW_SEQ_W'(4)));
    end
  endgenerate

  a_done_prompt :
  assert property (@(posedge clk) !rst_n || done_caught_up);
  a_done_single :
  assert property (@(posedge clk) !rst_n || ((fence_done & (fence_done - 1'b1)) == 0));
  a_done_flight :
  assert property (@(posedge clk) !rst_n || (in_flight <= BSW_SEQ_W'(4)));

  // Check each hart's counts
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_hart
      wire sent_here = fb_valid && (fb_hart == g[BSW_HART_W-1:0]);
      wire [BSW_SEQ_W-1:0] sent_now = sent_q[g] + {{BSW_SEQ_W - 1{1'b0}}, sent_here};
      wire [BSW_SEQ_W-1:0] queued = accepted_q[g] - sent_now;

      a_done_open :
      assert property (@(posedge clk) !rst_n || !fence_done[g] || (sent_q[g] != done_q[g]));
      a_queue_count :
      assert property (@(posedge clk) !rst_n || (queued <= BSW_SEQ_W'(4)));
      a_queue_room :
      assert property (@(posedge clk) !rst_n || !fence_ready[g] || (queued < BSW_SEQ_W'(4)));
      a_ready_wait :
      assert property (@(posedge clk) !rst_n || !fence_ready[g] || !waiting_q || (|owed_q));
      a_turn_accepted :
      assert property (@(posedge clk) !rst_n || ac_hold || turn_aged_now ||
          (accepted_q[g] == done_q[g]));
    end
  endgenerate

  // Check the sequence numbers
  a_next_seq :
  assert property (@(posedge clk) !rst_n || (fence_next_seq == bcast_now + 1'b1));

  // Check the fence ports
  a_ready_reset :
  assert property (@(posedge clk) (rst_n && out_of_reset_q) || (fence_ready == 0));
  a_ready_starve :
  assert property (@(posedge clk) !rst_n || !starve_q || (fence_ready == 0));
  a_ready_aged :
  assert property (@(posedge clk) !rst_n || !aged_hold_q || (fence_ready == 0));

  // Keep fences and AtomicCompares apart
  a_ready_issued :
  assert property (@(posedge clk) !rst_n || (fence_ready == 0) || !issued_q);
  a_ready_hold :
  assert property (@(posedge clk) !rst_n || (fence_ready == 0) || (ac_hold && hold_q));
  a_accept_issued :
  assert property (@(posedge clk) !rst_n || (accept == 0) || (ac_issued == 0));
  a_bcast_issued :
  assert property (@(posedge clk) !rst_n || !fb_valid || ((ac_issued == 0) && !issued_q));
  a_bcast_aged :
  assert property (@(posedge clk) !rst_n || !fb_valid || !aged_hold_q);
  a_turn_idle :
  assert property (@(posedge clk) !rst_n || ac_hold || (bcast_now == done_now));
  a_turn_owed :
  assert property (@(posedge clk) !rst_n || !hold_fall || (owed_q == 0));

  // Check the aged hold
  a_aged_hold :
  assert property (@(posedge clk) !rst_n || (aged_hold == aged_any_q));

  // Decode a fence at its port into the broadcast fields that its form uses
  // The value and the care mask follow the form table of the interface specification. The
  // sequence number and the fields a form does not use are left out of the mask.
  function automatic [2*BSW_FMSG_W-1:0] expect_fields(
      input [BSW_FENCE_TYPE_W-1:0] kind, input [BSW_XLEN-1:0] rs1, input [BSW_XLEN-1:0] rs2,
      input rs1_x0, input rs2_x0, input virt_bit, input [BSW_VMID_W-1:0] vmid,
      input [BSW_HART_W-1:0] hart, input bcast);
    reg [BSW_FMSG_W-1:0] value;
    reg [BSW_FMSG_W-1:0] care;
    reg nop;
    reg gvma;
    reg vvma;
    reg virt;
    begin
      nop = (kind == BSW_FENCE_W_INVAL) || (kind == BSW_FENCE_INVAL_IR);
      gvma = (kind == BSW_FENCE_HFENCE_GVMA) || (kind == BSW_FENCE_HINVAL_GVMA);
      vvma = (kind == BSW_FENCE_HFENCE_VVMA) || (kind == BSW_FENCE_HINVAL_VVMA);
      virt = gvma || vvma || (!nop && virt_bit);
      value = {BSW_FMSG_W{1'b0}};
      care = {BSW_FMSG_W{1'b0}};

      // Set the form, the hart and the scope
      value[BSW_FMSG_TYPE_LSB+:BSW_FENCE_TYPE_W] = kind;
      value[BSW_FMSG_HART_LSB+:BSW_HART_W] = hart;
      value[BSW_FMSG_BCAST_BIT] = bcast;
      value[BSW_FMSG_NOP_BIT] = nop;
      care[BSW_FMSG_TYPE_LSB+:BSW_FENCE_TYPE_W] = {BSW_FENCE_TYPE_W{1'b1}};
      care[BSW_FMSG_HART_LSB+:BSW_HART_W] = {BSW_HART_W{1'b1}};
      care[BSW_FMSG_BCAST_BIT] = 1'b1;
      care[BSW_FMSG_NOP_BIT] = 1'b1;

      // Set the stage and the filter flags
      if (!nop) begin
        value[BSW_FMSG_VIRT_BIT] = virt;
        value[BSW_FMSG_GSTAGE_BIT] = gvma;
        value[BSW_FMSG_USE_ADDR_BIT] = !rs1_x0;
        value[BSW_FMSG_USE_ASID_BIT] = !gvma && !rs2_x0;
        care[BSW_FMSG_VIRT_BIT] = 1'b1;
        care[BSW_FMSG_GSTAGE_BIT] = 1'b1;
        care[BSW_FMSG_USE_ADDR_BIT] = 1'b1;
        care[BSW_FMSG_USE_ASID_BIT] = 1'b1;
      end

      // Take the page from address bits 49:12, which a GVMA operand holds in bits 47:10
      if (!nop && !rs1_x0) begin
        value[BSW_FMSG_VPN_LSB+:BSW_VPN_W] = gvma ? rs1[10+:BSW_VPN_W] : rs1[12+:BSW_VPN_W];
        care[BSW_FMSG_VPN_LSB+:BSW_VPN_W]  = {BSW_VPN_W{1'b1}};
      end

      // Take the ASID or the VMID
      if (!nop && !gvma && !rs2_x0) begin
        value[BSW_FMSG_ASID_LSB+:BSW_ASID_W] = rs2[BSW_ASID_W-1:0];
        care[BSW_FMSG_ASID_LSB+:BSW_ASID_W]  = {BSW_ASID_W{1'b1}};
      end
      if (gvma) begin
        value[BSW_FMSG_ALL_VMID_BIT] = rs2_x0;
        care[BSW_FMSG_ALL_VMID_BIT]  = 1'b1;
      end
      if (gvma && !rs2_x0) begin
        value[BSW_FMSG_VMID_LSB+:BSW_VMID_W] = rs2[BSW_VMID_W-1:0];
        care[BSW_FMSG_VMID_LSB+:BSW_VMID_W]  = {BSW_VMID_W{1'b1}};
      end else if (virt && !gvma) begin
        value[BSW_FMSG_VMID_LSB+:BSW_VMID_W] = vmid;
        care[BSW_FMSG_VMID_LSB+:BSW_VMID_W]  = {BSW_VMID_W{1'b1}};
      end

      expect_fields = {care, value};
    end
  endfunction

  // Check the operands of every broadcast
  // Each hart's fences are recorded by acceptance count, so the oldest record not yet broadcast is
  // at the hart's broadcast count. A hart has at most five fences accepted and not broadcast, four
  // queued and one in the broadcast register, so eight records never wrap onto a live one.
  generate
    if (CHECK_OPERANDS) begin : g_operands
      for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_hart
        wire [BSW_FENCE_TYPE_W-1:0] kind = fence_type[g*BSW_FENCE_TYPE_W+:BSW_FENCE_TYPE_W];
        wire [BSW_XLEN-1:0] rs1 = fence_rs1[g*BSW_XLEN+:BSW_XLEN];
        wire [BSW_XLEN-1:0] rs2 = fence_rs2[g*BSW_XLEN+:BSW_XLEN];
        wire [BSW_VMID_W-1:0] vmid = fence_vmid[g*BSW_VMID_W+:BSW_VMID_W];
        wire [2*BSW_FMSG_W-1:0] fields = expect_fields(
            kind,
            rs1,
            rs2,
            fence_rs1_x0[g],
            fence_rs2_x0[g],
            fence_virt[g],
            vmid,
            g[BSW_HART_W-1:0],
            bcast_en[g]
        );
        wire sent_here = fb_valid && (fb_hart == g[BSW_HART_W-1:0]);
        wire [BSW_SEQ_W-1:0] sent_now = sent_q[g] + {{BSW_SEQ_W - 1{1'b0}}, sent_here};
        wire [BSW_SEQ_W-1:0] recorded = accepted_q[g] - sent_q[g];
        wire [2:0] count = queue_count[g*3+:3];
        reg [BSW_FMSG_W-1:0] record_value_q[0:RECORDS-1];
        reg [BSW_FMSG_W-1:0] record_care_q[0:RECORDS-1];
        integer r;

        // Record each fence at its acceptance
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            for (r = 0; r < RECORDS; r = r + 1) begin
              record_value_q[r] <= {BSW_FMSG_W{1'b0}};
              record_care_q[r]  <= {BSW_FMSG_W{1'b0}};
            end
          end else if (accept[g]) begin
            record_value_q[accepted_q[g][2:0]] <= fields[0+:BSW_FMSG_W];
            record_care_q[accepted_q[g][2:0]]  <= fields[BSW_FMSG_W+:BSW_FMSG_W];
          end
        end

        wire [BSW_FMSG_W-1:0] sent_value = record_value_q[sent_q[g][2:0]];
        wire [BSW_FMSG_W-1:0] sent_care = record_care_q[sent_q[g][2:0]];

        a_msg_operands :
        assert property (@(posedge clk) !rst_n || !sent_here ||
            ((recorded != 0) && (((fb_msg ^ sent_value) & sent_care) == {BSW_FMSG_W{1'b0}})));
        a_msg_recorded :
        assert property (@(posedge clk) !rst_n || (accepted_q[g] - sent_now == BSW_SEQ_W'(count)));

        // Compare every queue entry with the record of its fence
        // The entries are read through the unit's hierarchy, because the queue memory has no
        // port. The entry at offset k from the read pointer holds acceptance number sent_now + k.
        for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin : g_entry
          wire [1:0] read_ptr = bsw_shoot.g_hart[g].u_queue.fifo_rd_ptr;
          wire [1:0] offset = e[1:0] - read_ptr;
          wire [BSW_FMSG_W-1:0] entry = bsw_shoot.g_hart[g].u_queue.fifo_mem[e][BSW_FMSG_W-1:0];
          wire [BSW_SEQ_W-1:0] number = sent_now + {{BSW_SEQ_W - 2{1'b0}}, offset};
          wire [BSW_FMSG_W-1:0] entry_value = record_value_q[number[2:0]];
          wire [BSW_FMSG_W-1:0] entry_care = record_care_q[number[2:0]];

          a_msg_queue_entry :
          assert property (@(posedge clk) !rst_n || ({1'b0, offset} >= count) ||
              (((entry ^ entry_value) & entry_care) == {BSW_FMSG_W{1'b0}}));
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
