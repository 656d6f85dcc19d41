// Two result slots: claim, completion in command order, and the y and s' output streams.
module cel_arith_slots
  import cel_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           kill_i,
    input  logic      [N_W-1:0]            n_i,
    input  logic      [N_W-1:0]            n_minus_k_i,
    // claim by the front end for the command in op_i
    input  logic                           claim_i,
    input  arith_op_e                      op_i,
    output logic                           free_o,
    output logic                           claim_ptr_o,
    // the front end or the matrix pass finishes a slot
    input  logic                           fe_complete_i,
    input  logic                           fe_slot_i,
    input  logic                           mac_complete_i,
    input  logic                           mac_slot_i,
    output logic                           done_o,
    // no slot holds work, or none holds work still to complete
    output logic                           idle_o,
    output logic                           settled_o,
    // result vectors of both slots
    input  elem_t     [    1:0][MAX_N-1:0] ybank_i,
    input  elem_t     [    1:0][MAX_N-1:0] sbank_i,
    output logic                           s_valid_o,
    input  logic                           s_ready_i,
    output es_beat_t                       s_o,
    output logic                           y_valid_o,
    input  logic                           y_ready_i,
    output es_beat_t                       y_o,
    output logic                           s_keygen_o,
    output logic                           v_show_o,
    output logic                           v_show_buffer_o
);
  `include "cel_assert.svh"

  logic [1:0] busy_q, complete_q, ready_q, has_s_q;
  logic [1:0] has_y_q, has_v_q, keygen_q;
  logic [1:0] s_sent_q, y_sent_q;
  logic claim_ptr_q, done_ptr_q, s_ptr_q, y_ptr_q;
  logic [N_W-1:0] y_pos_q, s_pos_q;
  logic y_fire, s_fire, y_last, s_last, s_skip, y_skip;
  logic done_fire;
  logic s_show;

  function automatic elem_t pick(input elem_t [MAX_N-1:0] vector, input int unsigned index);
    return (index < MAX_N) ? vector[index[7:0]] : '0;
  endfunction

  assign free_o = !busy_q[claim_ptr_q] && !complete_q[claim_ptr_q] && !ready_q[claim_ptr_q];
  assign done_fire = complete_q[done_ptr_q] && !kill_i;

  // ---------------------------------------------------------------------------
  // OUTPUT STREAMS
  // ---------------------------------------------------------------------------
  assign y_valid_o = ready_q[y_ptr_q] && has_y_q[y_ptr_q] && !y_sent_q[y_ptr_q] && !kill_i;
  assign y_skip = ready_q[y_ptr_q] && !has_y_q[y_ptr_q] && !y_sent_q[y_ptr_q] && !kill_i;
  assign s_valid_o = ready_q[s_ptr_q] && has_s_q[s_ptr_q] && !s_sent_q[s_ptr_q] && !kill_i;
  assign s_skip = ready_q[s_ptr_q] && !has_s_q[s_ptr_q] && !s_sent_q[s_ptr_q] && !kill_i;
  assign y_fire = y_valid_o && y_ready_i;
  assign s_fire = s_valid_o && s_ready_i;

  always_comb begin
    y_o = '0;
    s_o = '0;
    for (int unsigned i = 0; i < ELEMS_PER_BEAT; i++) begin
      y_o.elem[i] = pick(ybank_i[y_ptr_q], 32'(y_pos_q) + i);
      s_o.elem[i] = pick(sbank_i[s_ptr_q], 32'(s_pos_q) + i);
    end
    y_last = (32'(y_pos_q) + ELEMS_PER_BEAT >= 32'(n_i));
    s_last = (32'(s_pos_q) + ELEMS_PER_BEAT >= 32'(n_minus_k_i));
    y_o.count = y_last ? EPB_W'(n_i - y_pos_q) : EPB_W'(ELEMS_PER_BEAT);
    s_o.count = s_last ? EPB_W'(n_minus_k_i - s_pos_q) : EPB_W'(ELEMS_PER_BEAT);
    y_o.last = y_last;
    s_o.last = s_last;
  end

  // ---------------------------------------------------------------------------
  // SLOT STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      complete_q <= '0;
      ready_q <= '0;
      has_s_q <= '0;
      has_y_q <= '0;
      has_v_q <= '0;
      keygen_q <= '0;
      s_sent_q <= '0;
      y_sent_q <= '0;
      claim_ptr_q <= 1'b0;
      done_ptr_q <= 1'b0;
      s_ptr_q <= 1'b0;
      y_ptr_q <= 1'b0;
      y_pos_q <= '0;
      s_pos_q <= '0;
    end else if (kill_i) begin
      busy_q <= '0;
      complete_q <= '0;
      ready_q <= '0;
      s_sent_q <= '0;
      y_sent_q <= '0;
      claim_ptr_q <= 1'b0;
      done_ptr_q <= 1'b0;
      s_ptr_q <= 1'b0;
      y_ptr_q <= 1'b0;
      y_pos_q <= '0;
      s_pos_q <= '0;
    end else begin
      if (claim_i) begin
        busy_q[claim_ptr_q] <= 1'b1;
        has_s_q[claim_ptr_q] <= op_i inside {AR_VERIFY_ZERO, AR_KEYGEN_SYN, AR_COMMIT};
        has_y_q[claim_ptr_q] <= op_i inside {AR_RESPONSE, AR_RESPONSE_STORED, AR_VERIFY_ZERO};
        has_v_q[claim_ptr_q] <= op_i inside {AR_COMMIT, AR_RESPONSE_STORED};
        keygen_q[claim_ptr_q] <= (op_i == AR_KEYGEN_SYN);
        claim_ptr_q <= !claim_ptr_q;
      end
      if (fe_complete_i) begin
        busy_q[fe_slot_i] <= 1'b0;
        complete_q[fe_slot_i] <= 1'b1;
      end
      if (mac_complete_i) begin
        busy_q[mac_slot_i] <= 1'b0;
        complete_q[mac_slot_i] <= 1'b1;
      end
      if (done_fire) begin
        complete_q[done_ptr_q] <= 1'b0;
        ready_q[done_ptr_q] <= 1'b1;
        done_ptr_q <= !done_ptr_q;
      end
      if (y_fire || y_skip) begin
        y_pos_q <= (y_skip || y_last) ? '0 : y_pos_q + N_W'(ELEMS_PER_BEAT);
        if (y_skip || y_last) begin
          y_sent_q[y_ptr_q] <= 1'b1;
          y_ptr_q <= !y_ptr_q;
        end
      end
      if (s_fire || s_skip) begin
        s_pos_q <= (s_skip || s_last) ? '0 : s_pos_q + N_W'(ELEMS_PER_BEAT);
        if (s_skip || s_last) begin
          s_sent_q[s_ptr_q] <= 1'b1;
          s_ptr_q <= !s_ptr_q;
        end
      end
      for (int unsigned b = 0; b < 2; b++) begin
        if (ready_q[b] && y_sent_q[b] && s_sent_q[b]) begin
          ready_q[b]  <= 1'b0;
          y_sent_q[b] <= 1'b0;
          s_sent_q[b] <= 1'b0;
        end
      end
    end
  end

  // the v buffer of a Sign result goes to cel_pack with its first beat
  assign s_show = s_fire && (s_pos_q == '0) && has_v_q[s_ptr_q];
  assign v_show_o = s_show || (y_fire && (y_pos_q == '0) && has_v_q[y_ptr_q]);
  assign v_show_buffer_o = s_show ? s_ptr_q : y_ptr_q;
  assign s_keygen_o = keygen_q[s_ptr_q];
  assign claim_ptr_o = claim_ptr_q;
  assign done_o = done_fire;
  assign idle_o = ((busy_q | complete_q | ready_q) == '0);
  assign settled_o = ((busy_q | complete_q) == '0);

  `CEL_ASSERT_HANDSHAKE(SlotsSHold, s_valid_o, s_ready_i, s_o, kill_i)
  `CEL_ASSERT_HANDSHAKE(SlotsYHold, y_valid_o, y_ready_i, y_o, kill_i)
  `CEL_ASSERT(SlotsOneVShow, !(s_show && y_fire && (y_pos_q == '0) && has_v_q[y_ptr_q]))
  `CEL_ASSERT_DIS(SlotsClaimFree, claim_i |-> free_o, kill_i)
  `CEL_ASSERT_DIS(SlotsCompleteBusy, fe_complete_i |-> busy_q[fe_slot_i], kill_i)
endmodule
