// Builds one set's reduction constants and g^x table and checks the order of g.
module cel_arith_load
  import cel_pkg::*;
  import cel_arith_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic       [      SET_W-1:0] set_i,
    input  set_desc_t                    desc_i,
    output logic                         busy_o,
    // constants of the set being loaded
    output logic                         const_we_o,
    output logic       [      SET_W-1:0] const_set_o,
    output red_const_t                   const_o,
    // g^x table entries
    output logic                         tab_we_o,
    output logic       [GTAB_ADDR_W-1:0] tab_addr_o,
    output logic       [     ELEM_W-1:0] tab_data_o,
    output logic                         done_o,
    output logic                         ok_o
);
  `include "cel_assert.svh"

  localparam int unsigned DIV_STEPS = RED_SHIFT + 1;
  localparam int unsigned STEP_W = $clog2(DIV_STEPS + 1);
  localparam int unsigned REM_W = ELEM_W + 1;
  localparam int unsigned EXP_W = ELEM_W + 1;

  typedef enum logic [2:0] {
    LoadIdle,
    LoadDivide,
    LoadWrite,
    LoadMultiply,
    LoadWait
  } load_state_e;

  load_state_e state_q, state_d;
  logic [SET_W-1:0] set_q;
  logic [ELEM_W-1:0] p_q, z_q, g_q;
  logic [STEP_W-1:0] step_q;
  logic [REM_W-1:0] rem_p_q, rem_z_q;
  logic [RED_SHIFT:0] quot_p_q, quot_z_q;
  logic [ELEM_W-1:0] fold_p_q, fold_z_q;
  logic [RED_MU_W-1:0] mu_p_q;  // mu of the table reducer
  logic [EXP_W-1:0] exp_q;
  logic [ELEM_W-1:0] power_q;
  logic [PROD_W-1:0] prod_q;
  logic bad_order_q;
  logic done_q, ok_q;

  logic dividend_bit;
  logic [REM_W-1:0] shift_p, shift_z;
  logic sub_p, sub_z;
  logic red_valid;
  logic [ELEM_W-1:0] red_value;
  logic last_step;

  // SHIFT-SUBTRACT DIVISION OF 2^22 BY p AND z
  assign dividend_bit = (step_q == '0);
  assign shift_p = {rem_p_q[REM_W-2:0], dividend_bit};
  assign shift_z = {rem_z_q[REM_W-2:0], dividend_bit};
  assign sub_p = (shift_p >= REM_W'(p_q));
  assign sub_z = (shift_z >= REM_W'(z_q));
  assign last_step = (step_q == STEP_W'(DIV_STEPS - 1));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LoadIdle:     if (start_i) state_d = LoadDivide;
      LoadDivide:   if (last_step) state_d = LoadWrite;
      LoadWrite:    state_d = (exp_q == EXP_W'(z_q)) ? LoadIdle : LoadMultiply;
      LoadMultiply: state_d = LoadWait;
      LoadWait:     if (red_valid) state_d = LoadWrite;
      default:      state_d = LoadIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LoadIdle;
      set_q <= '0;
      p_q <= '0;
      z_q <= '0;
      g_q <= '0;
      step_q <= '0;
      rem_p_q <= '0;
      rem_z_q <= '0;
      quot_p_q <= '0;
      quot_z_q <= '0;
      fold_p_q <= '0;
      fold_z_q <= '0;
      mu_p_q <= '0;
      exp_q <= '0;
      power_q <= '0;
      bad_order_q <= 1'b0;
      done_q <= 1'b0;
      ok_q <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= 1'b0;
      unique case (state_q)
        LoadIdle: begin
          if (start_i) begin
            set_q <= set_i;
            p_q <= desc_i.p;
            z_q <= desc_i.z;
            g_q <= desc_i.g;
            step_q <= '0;
            rem_p_q <= '0;
            rem_z_q <= '0;
            quot_p_q <= '0;
            quot_z_q <= '0;
          end
        end
        LoadDivide: begin
          step_q   <= step_q + 1'b1;
          rem_p_q  <= sub_p ? shift_p - REM_W'(p_q) : shift_p;
          rem_z_q  <= sub_z ? shift_z - REM_W'(z_q) : shift_z;
          quot_p_q <= {quot_p_q[RED_SHIFT-1:0], sub_p};
          quot_z_q <= {quot_z_q[RED_SHIFT-1:0], sub_z};
          // after the dividend bit of weight 4 the remainder is 2^20 mod q
          if (step_q == STEP_W'(FOLD_SHIFT)) begin
            fold_p_q <= ELEM_W'(sub_p ? shift_p - REM_W'(p_q) : shift_p);
            fold_z_q <= ELEM_W'(sub_z ? shift_z - REM_W'(z_q) : shift_z);
          end
          if (last_step) begin
            mu_p_q <= const_o.mu_p;
            exp_q <= '0;
            power_q <= ELEM_W'(1);
            bad_order_q <= 1'b0;
          end
        end
        LoadWrite: begin
          if (exp_q == EXP_W'(z_q)) begin
            done_q <= 1'b1;
            ok_q   <= !bad_order_q && (power_q == ELEM_W'(1));
          end else if ((exp_q != '0) && (power_q == ELEM_W'(1))) begin
            bad_order_q <= 1'b1;
          end
        end
        LoadWait: begin
          if (red_valid) begin
            power_q <= red_value;
            exp_q   <= exp_q + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // g^x = g^(x-1) g, one product at a time
  always_ff @(posedge clk_i) begin
    if (state_q == LoadWrite) prod_q <= power_q * g_q;
  end

  cel_arith_barrett #(
      .TAG_W(1)
  ) u_reduce (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (state_q == LoadMultiply),
      .value_i  (RED_IN_W'(prod_q)),
      .modulus_i(p_q),
      .mu_i     (mu_p_q),
      .tag_i    (1'b0),
      .valid_o  (red_valid),
      .value_o  (red_value),
      .tag_o    ()
  );

  // OUTPUTS
  assign busy_o = (state_q != LoadIdle);
  assign const_we_o = (state_q == LoadDivide) && last_step;
  assign const_set_o = set_q;
  always_comb begin
    const_o.p = p_q;
    const_o.z = z_q;
    const_o.mu_p = RED_MU_W'({quot_p_q[RED_SHIFT-1:0], sub_p});
    const_o.mu_z = RED_MU_W'({quot_z_q[RED_SHIFT-1:0], sub_z});
    const_o.fold_p = fold_p_q;
    const_o.fold_z = fold_z_q;
  end

  assign tab_we_o = (state_q == LoadWrite) && (exp_q < EXP_W'(z_q));
  assign tab_addr_o = {set_q, exp_q[ELEM_W-1:0]};
  assign tab_data_o = power_q;
  assign done_o = done_q;
  assign ok_o = ok_q;

  `CEL_ASSERT(LoadNoStartWhileBusy, start_i |-> (state_q == LoadIdle))
  // every g^x entry is written once, so no write repeats the one before it
  `CEL_ASSERT(LoadTableWriteOnce, (tab_we_o && $past(tab_we_o)) |-> $changed(tab_addr_o))
  `CEL_ASSERT(
      LoadMuFits,
      const_we_o |-> (quot_p_q[RED_SHIFT-1:RED_MU_W-1] == '0) && (quot_z_q[RED_SHIFT-1:RED_MU_W-1] == '0))
endmodule
