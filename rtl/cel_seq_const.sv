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
  (* keep *)
  job_const_t const_q;
  (* keep *)
  logic       const_parity_q;

  // the carry into the high bits of the body address is selected late
  localparam int unsigned BODY_LOW_W = 12;
  localparam int unsigned LB6_W = 9;

  // The body address is summed for each security level from the job alone,
  // so only selects follow cfg_i. The address comes from the first job copy,
  // because its parity error stops the job before the body is read.
  logic [LB6_W-1:0] lb6;
  logic [BODY_LOW_W:0] body_low_128;
  logic [BODY_LOW_W:0] body_low_192;
  logic [BODY_LOW_W:0] body_low_256;
  logic [AXI_ADDR_W-BODY_LOW_W-1:0] body_high;
  logic [AXI_ADDR_W-BODY_LOW_W-1:0] body_high_next;

  assign body_low_128 = (BODY_LOW_W + 1)'(sig_addr_i[BODY_LOW_W-1:0]) + (BODY_LOW_W + 1)'(6 * 16);
  assign body_low_192 = (BODY_LOW_W + 1)'(sig_addr_i[BODY_LOW_W-1:0]) + (BODY_LOW_W + 1)'(6 * 24);
  assign body_low_256 = (BODY_LOW_W + 1)'(sig_addr_i[BODY_LOW_W-1:0]) + (BODY_LOW_W + 1)'(6 * 32);
  assign body_high = sig_addr_i[AXI_ADDR_W-1:BODY_LOW_W];
  assign body_high_next = body_high + 1'b1;

  always_comb begin
    logic [8:0] lambda_bytes;
    logic [BODY_LOW_W:0] body_low;
    lambda_bytes = 9'(cfg_i.lambda_bytes);
    const_d.lb2 = 8'(lambda_bytes << 1);
    const_d.lb3 = 8'(lambda_bytes + (lambda_bytes << 1));
    const_d.lb6 = 9'((lambda_bytes + (lambda_bytes << 1)) << 1);
    const_d.v_elems = 15'(cfg_i.desc.k) * 15'(cfg_i.n_minus_k);
    const_d.w_elems = 15'(cfg_i.desc.m) * 15'(cfg_i.n_minus_m);
    const_d.ds_round_base = DS_W'({cfg_i.desc.t, 1'b0}) - 1'b1;
    const_d.ds_c3t = DS_W'({cfg_i.desc.t, 1'b0}) + DS_W'(cfg_i.desc.t);
    const_d.round_before_last = ROUND_W'(cfg_i.desc.t - 2'd2);
    // lambda_bytes is 16, 24 or 32 by the same select
    unique case (cfg_i.desc.lambda)
      LAMBDA_192: begin
        lb6 = LB6_W'(6 * 24);
        body_low = body_low_192;
      end
      LAMBDA_256: begin
        lb6 = LB6_W'(6 * 32);
        body_low = body_low_256;
      end
      default: begin
        lb6 = LB6_W'(6 * 16);
        body_low = body_low_128;
      end
    endcase
    const_d.sig_body_addr = {
      body_low[BODY_LOW_W] ? body_high_next : body_high, body_low[BODY_LOW_W-1:0]
    };
    // VERIFY starts only when sig_len equals sig_bytes, and verify after sign
    // reads back exactly sig_bytes
    const_d.sig_body_len = cfg_i.sig_bytes - LEN_W'(lb6);
    const_d.sig_bytes = cfg_i.sig_bytes;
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
