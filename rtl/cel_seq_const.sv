// Per-job constants of the sequencer, derived at job start and held with parity.
module cel_seq_const
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        load_i,         // job start
    input  logic                        settled_i,      // last start cycle
    input  set_cfg_t                    cfg_i,
    input  logic       [AXI_ADDR_W-1:0] sig_addr_i,
    output job_const_t                  const_o,
    output logic                        parity_error_o
);

  `include "cel_assert.svh"

  job_const_t const_d;
  job_const_t const_q;
  logic       const_parity_q;

  // the carry into the high bits of the body address is selected late
  localparam int unsigned BODY_LOW_W = 12;

  always_comb begin
    logic [8:0] lambda_bytes;
    logic [BODY_LOW_W:0] body_low;
    logic [AXI_ADDR_W-BODY_LOW_W-1:0] body_high;
    lambda_bytes = 9'(cfg_i.lambda_bytes);
    const_d.lb2 = 8'(lambda_bytes << 1);
    const_d.lb3 = 8'(lambda_bytes + (lambda_bytes << 1));
    const_d.lb6 = 9'((lambda_bytes + (lambda_bytes << 1)) << 1);
    const_d.v_elems = 15'(cfg_i.desc.k) * 15'(cfg_i.n_minus_k);
    const_d.w_elems = 15'(cfg_i.desc.m) * 15'(cfg_i.n_minus_m);
    const_d.ds_round_base = DS_W'({cfg_i.desc.t, 1'b0}) - 1'b1;
    const_d.ds_c3t = DS_W'({cfg_i.desc.t, 1'b0}) + DS_W'(cfg_i.desc.t);
    const_d.round_before_last = ROUND_W'(cfg_i.desc.t - 2'd2);
    // from the first job copy, because its parity error stops the job before
    // the body is read
    body_low = (BODY_LOW_W + 1)'(sig_addr_i[BODY_LOW_W-1:0]) + (BODY_LOW_W + 1)'(const_d.lb6);
    body_high = sig_addr_i[AXI_ADDR_W-1:BODY_LOW_W];
    if (body_low[BODY_LOW_W]) body_high = body_high + 1'b1;
    const_d.sig_body_addr = {body_high, body_low[BODY_LOW_W-1:0]};
    // VERIFY starts only when sig_len equals sig_bytes, and verify after sign
    // reads back exactly sig_bytes
    const_d.sig_body_len  = cfg_i.sig_bytes - LEN_W'(const_d.lb6);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_q        <= '0;
      const_parity_q <= 1'b0;
    end else begin
      // The parity is taken from const_q one cycle behind it. The start lasts
      // three cycles on steady inputs, so both settle before the first check.
      if (load_i) begin
        const_q        <= const_d;
        const_parity_q <= ^const_q;
      end
    end
  end

  assign const_o = const_q;
  assign parity_error_o = (^const_q) != const_parity_q;

  `CEL_ASSERT(SeqConstSteady, settled_i |-> (const_d == const_q))
endmodule
