// Suspended sponge contexts with lane parity checked when one is resumed.
module cel_shake_ctx
  import cel_pkg::*;
  import cel_shake_pkg::*;
#(
    parameter int unsigned CONTEXTS = 3
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               abort_i,
    // suspend into context save_ctx_i
    input  logic               save_i,
    input  logic [        1:0] save_ctx_i,
    input  logic [STATE_W-1:0] save_state_i,
    input  logic [  POS_W-1:0] save_pos_i,
    input  logic               save_rate256_i,
    // command being accepted
    input  logic [        1:0] new_ctx_i,
    input  logic               new_resume_i,
    output logic               new_resume_hit_o,
    output logic [  POS_W-1:0] new_pos_o,
    output logic               new_rate256_o,
    // state of the running command's context
    input  logic [        1:0] load_ctx_i,
    output logic [STATE_W-1:0] load_state_o,
    // compare the loaded context with its parity
    input  logic               load_check_i,
    input  logic               check_i,
    output logic               error_o
);
  `include "cel_assert.svh"

  localparam int unsigned PARITY_W = KECCAK_LANES + 1;  // lanes, then position and rate

  logic [ STATE_W-1:0] state_q      [CONTEXTS];
  logic [   POS_W-1:0] pos_q        [CONTEXTS];
  (* keep *)
  logic [PARITY_W-1:0] parity_q     [CONTEXTS];
  logic [CONTEXTS-1:0] valid_q;
  logic [CONTEXTS-1:0] valid_d;
  logic [CONTEXTS-1:0] rate256_q;
  logic                new_ok;
  logic                load_ok;
  logic [   POS_W-1:0] load_pos;
  logic                load_rate256;
  logic [PARITY_W-1:0] load_parity;
  logic                load_error;
  logic                valid_error;

  function automatic logic [PARITY_W-1:0] parity_of(
      input logic [STATE_W-1:0] state, input logic [POS_W-1:0] pos, input logic rate256);
    logic [PARITY_W-1:0] parity;
    for (int unsigned l = 0; l < KECCAK_LANES; l++) parity[l] = ^state[LANE_W*l+:LANE_W];
    parity[KECCAK_LANES] = ^{pos, rate256};
    return parity;
  endfunction

  // SELECT
  assign new_ok  = (32'(new_ctx_i) < CONTEXTS);
  assign load_ok = (32'(load_ctx_i) < CONTEXTS);

  always_comb begin
    new_pos_o = '0;
    new_rate256_o = 1'b0;
    new_resume_hit_o = 1'b0;
    load_state_o = '0;
    load_pos = '0;
    load_rate256 = 1'b0;
    load_parity = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (new_ok && new_ctx_i == 2'(c)) begin
        new_pos_o = pos_q[c];
        new_rate256_o = rate256_q[c];
        new_resume_hit_o = new_resume_i && valid_q[c];
      end
      if (load_ok && load_ctx_i == 2'(c)) begin
        load_state_o = state_q[c];
        load_pos = pos_q[c];
        load_rate256 = rate256_q[c];
        load_parity = parity_q[c];
      end
    end
  end

  // STORAGE
  always_comb begin
    valid_d = valid_q;
    if (abort_i) valid_d = '0;
    else if (save_i && 32'(save_ctx_i) < CONTEXTS) valid_d[save_ctx_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= valid_d;
  end

  // Contents are qualified by valid_q, so they carry no reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (save_i && save_ctx_i == 2'(c)) begin
        state_q[c]   <= save_state_i;
        pos_q[c]     <= save_pos_i;
        rate256_q[c] <= save_rate256_i;
        parity_q[c]  <= parity_of(save_state_i, save_pos_i, save_rate256_i);
      end
    end
  end

  // CHECKS
  // The position is taken at the accept, one cycle before the state loads,
  // and both are checked at the load, long before any output leaves.
  assign load_error = load_check_i && load_ok && (parity_of(
      load_state_o, load_pos, load_rate256
  ) != load_parity);

  // a flipped valid bit would start a digest from zero or from a stale context
  (* keep_hierarchy = "yes" *)
  cel_par_check #(
      .WIDTH  (CONTEXTS),
      .GROUP_W(1)
  ) u_valid_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .d_i    (valid_d),
      .q_i    (valid_q),
      .check_i(check_i),
      .error_o(valid_error)
  );

  assign error_o = load_error || valid_error;

  `CEL_ASSERT_DIS(CtxLoadValid, load_check_i |-> ((valid_q & (CONTEXTS'(1) << load_ctx_i)) != '0),
                  abort_i)
endmodule
