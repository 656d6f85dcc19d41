// Result slots: claim, completion in command order, and the y and s' output streams.
module cel_arith_slots
  import cel_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT,
    localparam int unsigned SLOTS = 2 * PATHS,
    localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    kill_i,
    input  logic      [         N_W-1:0]            n_i,
    input  logic      [         N_W-1:0]            n_minus_k_i,
    // claim by the front end for the command in op_i
    input  logic                                    claim_i,
    input  arith_op_e                               op_i,
    input  logic      [      VBUF_W-1:0]            claim_buffer_i,
    output logic                                    free_o,
    output logic      [SLOT_INDEX_W-1:0]            claim_ptr_o,
    // the front end or the matrix pass finishes a slot
    input  logic                                    fe_complete_i,
    input  logic      [SLOT_INDEX_W-1:0]            fe_slot_i,
    input  logic                                    mac_complete_i,
    input  logic      [SLOT_INDEX_W-1:0]            mac_slot_i,
    output logic                                    done_o,
    // no slot holds work, or none holds work still to complete
    output logic                                    idle_o,
    output logic                                    settled_o,
    // result vectors of every slot
    input  elem_t     [       SLOTS-1:0][MAX_N-1:0] ybank_i,
    input  elem_t     [       SLOTS-1:0][MAX_N-1:0] sbank_i,
    output logic                                    s_valid_o,
    input  logic                                    s_ready_i,
    output es_beat_t                                s_o,
    output logic                                    y_valid_o,
    input  logic                                    y_ready_i,
    output es_beat_t                                y_o,
    output logic                                    s_keygen_o,
    output logic                                    v_show_o,
    output logic      [      VBUF_W-1:0]            v_show_buffer_o,
    output logic                                    buffer_error_o
);
  `include "cel_assert.svh"

  logic [SLOTS-1:0] busy_q, complete_q, ready_q, has_s_q;
  logic [SLOTS-1:0] has_y_q, has_v_q, keygen_q;
  logic [SLOTS-1:0] s_sent_q, y_sent_q;
  logic [SLOT_INDEX_W-1:0] claim_ptr_q, done_ptr_q, s_ptr_q, y_ptr_q;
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
  // Slots are claimed, completed and drained in one ring order.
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
      claim_ptr_q <= '0;
      done_ptr_q <= '0;
      s_ptr_q <= '0;
      y_ptr_q <= '0;
      y_pos_q <= '0;
      s_pos_q <= '0;
    end else if (kill_i) begin
      busy_q <= '0;
      complete_q <= '0;
      ready_q <= '0;
      s_sent_q <= '0;
      y_sent_q <= '0;
      claim_ptr_q <= '0;
      done_ptr_q <= '0;
      s_ptr_q <= '0;
      y_ptr_q <= '0;
      y_pos_q <= '0;
      s_pos_q <= '0;
    end else begin
      if (claim_i) begin
        busy_q[claim_ptr_q] <= 1'b1;
        has_s_q[claim_ptr_q] <= op_i inside {AR_VERIFY_ZERO, AR_KEYGEN_SYN, AR_COMMIT};
        has_y_q[claim_ptr_q] <= op_i inside {AR_RESPONSE, AR_RESPONSE_STORED, AR_VERIFY_ZERO};
        has_v_q[claim_ptr_q] <= op_i inside {AR_COMMIT, AR_RESPONSE_STORED};
        keygen_q[claim_ptr_q] <= (op_i == AR_KEYGEN_SYN);
        claim_ptr_q <= claim_ptr_q + 1'b1;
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
        done_ptr_q <= done_ptr_q + 1'b1;
      end
      if (y_fire || y_skip) begin
        y_pos_q <= (y_skip || y_last) ? '0 : y_pos_q + N_W'(ELEMS_PER_BEAT);
        if (y_skip || y_last) begin
          y_sent_q[y_ptr_q] <= 1'b1;
          y_ptr_q <= y_ptr_q + 1'b1;
        end
      end
      if (s_fire || s_skip) begin
        s_pos_q <= (s_skip || s_last) ? '0 : s_pos_q + N_W'(ELEMS_PER_BEAT);
        if (s_skip || s_last) begin
          s_sent_q[s_ptr_q] <= 1'b1;
          s_ptr_q <= s_ptr_q + 1'b1;
        end
      end
      for (int unsigned b = 0; b < SLOTS; b++) begin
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
  assign s_keygen_o = keygen_q[s_ptr_q];
  assign claim_ptr_o = claim_ptr_q;
  assign done_o = done_fire;
  assign idle_o = ((busy_q | complete_q | ready_q) == '0);
  assign settled_o = ((busy_q | complete_q) == '0);

  // ---------------------------------------------------------------------------
  // V BUFFER OF EACH SLOT
  // ---------------------------------------------------------------------------
  if (PATHS > 1) begin : g_buffer
    // With two paths the v buffer is the round's, not the slot's, so each slot keeps it. The
    // copy carries a parity bit and is checked in every cycle in which its slot holds a Sign
    // result, because a flip would show cel_pack the v of another round.
    logic [SLOTS-1:0][VBUF_W-1:0] buffer_q;
    logic [SLOTS-1:0] parity_q;
    logic [SLOTS-1:0] wrong;
    logic error_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_q <= '0;
        parity_q <= '0;
        error_q  <= 1'b0;
      end else begin
        if (claim_i && !kill_i) begin
          buffer_q[claim_ptr_q] <= claim_buffer_i;
          parity_q[claim_ptr_q] <= ^claim_buffer_i;
        end
        error_q <= (wrong != '0) && !kill_i;
      end
    end

    for (genvar b = 0; b < SLOTS; b++) begin : g_check
      assign wrong[b] = (busy_q[b] || complete_q[b] || ready_q[b]) && has_v_q[b] &&
          ((^buffer_q[b]) != parity_q[b]);
    end

    assign v_show_buffer_o = s_show ? buffer_q[s_ptr_q] : buffer_q[y_ptr_q];
    assign buffer_error_o  = error_q;
  end else begin : g_buffer
    logic unused_buffer;

    assign unused_buffer   = ^claim_buffer_i;
    assign v_show_buffer_o = VBUF_W'(s_show ? s_ptr_q : y_ptr_q);
    assign buffer_error_o  = 1'b0;
  end

  `CEL_ASSERT_HANDSHAKE(SlotsSHold, s_valid_o, s_ready_i, s_o, kill_i)
  `CEL_ASSERT_HANDSHAKE(SlotsYHold, y_valid_o, y_ready_i, y_o, kill_i)
  `CEL_ASSERT(SlotsOneVShow, !(s_show && y_fire && (y_pos_q == '0) && has_v_q[y_ptr_q]))
  `CEL_ASSERT_DIS(SlotsClaimFree, claim_i |-> free_o, kill_i)
  `CEL_ASSERT_DIS(SlotsCompleteBusy, fe_complete_i |-> busy_q[fe_slot_i], kill_i)
  `CEL_ASSERT_DIS(SlotsMacCompleteBusy, mac_complete_i |-> busy_q[mac_slot_i], kill_i)
  `CEL_ASSERT_DIS(SlotsOneState,
                  ((busy_q & (complete_q | ready_q)) == '0) && ((complete_q & ready_q) == '0),
                  kill_i)
endmodule
