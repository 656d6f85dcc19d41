// Range check and derived sizes of a staged parameter set, one step per cycle.
module cel_csr_derive
  import cel_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      start_i,
    input  set_desc_t desc_i,      // held from start_i until done_o
    output logic      busy_o,
    output logic      done_o,
    output logic      range_ok_o,  // with done_o
    output set_cfg_t  cfg_o        // with done_o when range_ok_o, gen zero
);
  `include "cel_assert.svh"

  localparam int unsigned MUL_A_W = 24;
  localparam int unsigned MUL_B_W = T_W;
  localparam int unsigned DIV_STEP_W = 4;

  typedef enum logic [3:0] {
    DV_IDLE,
    DV_RANGE,
    DV_DIVIDE,
    DV_Y,
    DV_V,
    DV_S,
    DV_NODES,
    DV_BODY,
    DV_NODE_BYTES,
    DV_SUM
  } derive_state_e;

  derive_state_e state_q, state_d;

  logic [MUL_A_W-1:0] mul_a_q, mul_a_d;
  logic [MUL_B_W-1:0] mul_b_q, mul_b_d;
  logic [MUL_A_W-1:0] mul_acc_q, mul_acc_d;
  logic mul_done;

  logic [ELEM_W-1:0] rem_q, rem_d;
  logic [ELEM_W-1:0] dividend_q, dividend_d;
  logic [DIV_STEP_W-1:0] div_step_q, div_step_d;

  set_cfg_t cfg_q, cfg_d;
  logic [MUL_A_W-1:0] body_q, body_d;
  logic done_q, done_d;
  logic range_ok_q, range_ok_d;

  // ---------------------------------------------------------------------------
  // STATIC FIELD VALUES
  // ---------------------------------------------------------------------------
  function automatic logic [3:0] bit_length(input logic [10:0] value);
    logic [3:0] length;
    length = '0;
    for (int unsigned i = 0; i < 11; i++) begin
      if (value[i]) length = 4'(i + 1);
    end
    return length;
  endfunction

  logic [5:0] lambda_bytes;
  logic [7:0] two_lb;
  logic [7:0] three_lb;
  logic [7:0] six_lb;
  logic [ELEM_W-1:0] p_minus_one;
  logic [N_W-1:0] v_count;
  logic [T_W-1:0] t_minus_w;
  logic is_rsdpg;
  logic is_fast;
  logic static_ok;

  assign is_rsdpg = (desc_i.variant == VARIANT_RSDPG);
  assign is_fast = (desc_i.tree == TREE_FAST);
  assign p_minus_one = desc_i.p - ELEM_W'(1);
  assign v_count = is_rsdpg ? desc_i.m : desc_i.n;
  assign t_minus_w = desc_i.t - desc_i.w;

  always_comb begin
    unique case (desc_i.lambda)
      LAMBDA_192: lambda_bytes = 6'd24;
      LAMBDA_256: lambda_bytes = 6'd32;
      default: lambda_bytes = 6'd16;
    endcase
  end

  assign two_lb   = {1'b0, lambda_bytes, 1'b0};
  assign three_lb = two_lb + 8'(lambda_bytes);
  assign six_lb   = {three_lb[6:0], 1'b0};

  // every legal range but z | p - 1, which the divide step checks
  always_comb begin
    static_ok = 1'b1;
    if (desc_i.lambda == 2'd3) static_ok = 1'b0;
    if (desc_i.p < ELEM_W'(3) || desc_i.p > ELEM_W'(1021)) static_ok = 1'b0;
    if (desc_i.z < ELEM_W'(3) || desc_i.z >= desc_i.p) static_ok = 1'b0;
    if (desc_i.g < ELEM_W'(2) || desc_i.g >= desc_i.p) static_ok = 1'b0;
    if (desc_i.n < N_W'(2) || desc_i.n > N_W'(MAX_N)) static_ok = 1'b0;
    if (desc_i.k < N_W'(1) || desc_i.k >= desc_i.n) static_ok = 1'b0;
    if (is_rsdpg && (desc_i.m < N_W'(1) || desc_i.m >= desc_i.n)) static_ok = 1'b0;
    if (desc_i.t < (is_fast ? T_W'(4) : T_W'(2)) || desc_i.t > T_W'(MAX_T)) static_ok = 1'b0;
    if (desc_i.w < T_W'(1) || desc_i.w >= desc_i.t) static_ok = 1'b0;
    if (desc_i.budget.mat_v == '0 || desc_i.budget.err == '0) static_ok = 1'b0;
    if (desc_i.budget.err_round == '0 || desc_i.budget.u_round == '0) static_ok = 1'b0;
    if (desc_i.budget.chall1 == '0 || desc_i.budget.chall2 == '0) static_ok = 1'b0;
    if (is_rsdpg && desc_i.budget.mat_w == '0) static_ok = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // SHIFT-ADD MULTIPLIER
  // ---------------------------------------------------------------------------
  assign mul_done = (mul_b_q == '0);

  function automatic logic [9:0] bytes_of_bits(input logic [MUL_A_W-1:0] bits);
    logic [MUL_A_W-1:0] rounded;
    rounded = bits + MUL_A_W'(7);
    return 10'(rounded >> 3);
  endfunction

  // ---------------------------------------------------------------------------
  // STEPS
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [ELEM_W:0] rem_shifted;
    logic [ T_W-1:0] truncated_nodes;

    state_d = state_q;
    mul_a_d = mul_a_q;
    mul_b_d = mul_b_q;
    mul_acc_d = mul_acc_q;
    rem_d = rem_q;
    dividend_d = dividend_q;
    div_step_d = div_step_q;
    cfg_d = cfg_q;
    body_d = body_q;
    done_d = 1'b0;
    range_ok_d = range_ok_q;
    rem_shifted = '0;
    truncated_nodes = '0;

    // one partial product per cycle while a multiply runs
    if (!mul_done) begin
      if (mul_b_q[0]) mul_acc_d = mul_acc_q + mul_a_q;
      mul_a_d = mul_a_q << 1;
      mul_b_d = mul_b_q >> 1;
    end

    unique case (state_q)
      DV_IDLE: begin
        if (start_i) state_d = DV_RANGE;
      end

      DV_RANGE: begin
        cfg_d = '0;
        cfg_d.desc = desc_i;
        cfg_d.lambda_bytes = lambda_bytes;
        cfg_d.width_p = bit_length(11'(p_minus_one));
        cfg_d.width_z = bit_length(11'(desc_i.z - ELEM_W'(1)));
        cfg_d.n_minus_k = desc_i.n - desc_i.k;
        cfg_d.n_minus_m = is_rsdpg ? desc_i.n - desc_i.m : '0;
        cfg_d.v_count = v_count;
        cfg_d.depth = bit_length(desc_i.t - T_W'(1));
        rem_d = '0;
        dividend_d = p_minus_one;
        div_step_d = DIV_STEP_W'(ELEM_W - 1);
        if (static_ok) begin
          state_d = DV_DIVIDE;
        end else begin
          range_ok_d = 1'b0;
          done_d = 1'b1;
          state_d = DV_IDLE;
        end
      end

      // restoring division of p - 1 by z, remainder only
      DV_DIVIDE: begin
        rem_shifted = {rem_q, dividend_q[ELEM_W-1]};
        dividend_d  = dividend_q << 1;
        if (rem_shifted >= {1'b0, desc_i.z}) rem_shifted = rem_shifted - {1'b0, desc_i.z};
        rem_d = rem_shifted[ELEM_W-1:0];
        div_step_d = div_step_q - DIV_STEP_W'(1);
        // The accumulator clears whatever the remainder, so its enable does
        // not wait for the last divide step.
        if (div_step_q == '0) begin
          mul_acc_d = '0;
          if (rem_d != '0) begin
            range_ok_d = 1'b0;
            done_d = 1'b1;
            state_d = DV_IDLE;
          end else begin
            mul_a_d = MUL_A_W'(desc_i.n);
            mul_b_d = MUL_B_W'(cfg_q.width_p);
            state_d = DV_Y;
          end
        end
      end

      DV_Y: begin
        if (mul_done) begin
          cfg_d.y_bytes = bytes_of_bits(mul_acc_q);
          mul_a_d = MUL_A_W'(cfg_q.v_count);
          mul_b_d = MUL_B_W'(cfg_q.width_z);
          mul_acc_d = '0;
          state_d = DV_V;
        end
      end

      DV_V: begin
        if (mul_done) begin
          cfg_d.v_bytes = bytes_of_bits(mul_acc_q);
          mul_a_d = MUL_A_W'(cfg_q.n_minus_k);
          mul_b_d = MUL_B_W'(cfg_q.width_p);
          mul_acc_d = '0;
          state_d = DV_S;
        end
      end

      DV_S: begin
        if (mul_done) begin
          cfg_d.s_bytes = bytes_of_bits(mul_acc_q);
          cfg_d.resp_bytes = 11'(cfg_q.y_bytes) + 11'(cfg_q.v_bytes) + 11'(two_lb);
          mul_a_d = MUL_A_W'(t_minus_w);
          mul_b_d = MUL_B_W'(cfg_q.depth);
          mul_acc_d = '0;
          state_d = DV_NODES;
        end
      end

      DV_NODES: begin
        if (mul_done) begin
          truncated_nodes = (mul_acc_q > MUL_A_W'(desc_i.w)) ? desc_i.w : T_W'(mul_acc_q);
          cfg_d.nodes_max = is_fast ? desc_i.w : truncated_nodes;
          mul_a_d = MUL_A_W'(cfg_q.resp_bytes);
          mul_b_d = t_minus_w;
          mul_acc_d = '0;
          state_d = DV_BODY;
        end
      end

      DV_BODY: begin
        if (mul_done) begin
          body_d = mul_acc_q;
          mul_a_d = MUL_A_W'(three_lb);
          mul_b_d = cfg_q.nodes_max;
          mul_acc_d = '0;
          state_d = DV_NODE_BYTES;
        end
      end

      DV_NODE_BYTES: begin
        if (mul_done) begin
          body_d  = body_q + mul_acc_q;
          state_d = DV_SUM;
        end
      end

      DV_SUM: begin
        cfg_d.sig_bytes = LEN_W'(body_q) + LEN_W'(six_lb);
        cfg_d.pk_bytes = 16'(cfg_q.s_bytes) + 16'(two_lb);
        range_ok_d = 1'b1;
        done_d = 1'b1;
        state_d = DV_IDLE;
      end

      default: state_d = DV_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DV_IDLE;
      mul_a_q <= '0;
      mul_b_q <= '0;
      mul_acc_q <= '0;
      rem_q <= '0;
      dividend_q <= '0;
      div_step_q <= '0;
      cfg_q <= '0;
      body_q <= '0;
      done_q <= 1'b0;
      range_ok_q <= 1'b0;
    end else begin
      state_q <= state_d;
      mul_a_q <= mul_a_d;
      mul_b_q <= mul_b_d;
      mul_acc_q <= mul_acc_d;
      rem_q <= rem_d;
      dividend_q <= dividend_d;
      div_step_q <= div_step_d;
      cfg_q <= cfg_d;
      body_q <= body_d;
      done_q <= done_d;
      range_ok_q <= range_ok_d;
    end
  end

  assign busy_o = (state_q != DV_IDLE);
  assign done_o = done_q;
  assign range_ok_o = range_ok_q;
  assign cfg_o = cfg_q;

  `CEL_ASSERT(DeriveStartIdle, start_i |-> (state_q == DV_IDLE))
  `CEL_ASSERT(DeriveDescHeld, busy_o |-> $stable(desc_i))
  `CEL_ASSERT(DeriveProductFits,
              (state_q == DV_BODY && mul_done) |-> (mul_acc_q < MUL_A_W'(1 << 20)))
endmodule
