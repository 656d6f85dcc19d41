// Running job's descriptor and the values fixed for it, each with parity.
module cel_seq_job
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       load_i,
    input  job_t       job_i,
    input  logic       start_i,              // constants follow the set while the job starts
    input  logic       start_end_i,          // last cycle of the start
    input  set_cfg_t   cfg_i,
    output job_t       job_o,
    output job_const_t const_o,
    output logic       job_parity_error_o,
    output logic       const_parity_error_o
);
  `include "cel_assert.svh"

  job_t       job_q;
  logic       job_parity_q;
  job_const_t const_q;
  job_const_t const_d;
  logic       const_parity_q;

  always_comb begin
    logic [8:0] lambda_bytes;
    lambda_bytes = 9'(cfg_i.lambda_bytes);
    const_d.lb2 = 8'(lambda_bytes << 1);
    const_d.lb3 = 8'(lambda_bytes + (lambda_bytes << 1));
    const_d.lb6 = 9'((lambda_bytes + (lambda_bytes << 1)) << 1);
    const_d.v_elems = 15'(cfg_i.desc.k) * 15'(cfg_i.n_minus_k);
    const_d.w_elems = 15'(cfg_i.desc.m) * 15'(cfg_i.n_minus_m);
    const_d.ds_round_base = DS_W'({cfg_i.desc.t, 1'b0}) - 1'b1;
    const_d.ds_c3t = DS_W'({cfg_i.desc.t, 1'b0}) + DS_W'(cfg_i.desc.t);
    const_d.round_before_last = ROUND_W'(cfg_i.desc.t - 2'd2);
    const_d.sig_body_addr = job_q.sig_addr + AXI_ADDR_W'(const_d.lb6);
    // VERIFY starts only when sig_len equals sig_bytes, and verify after sign
    // reads back exactly sig_bytes
    const_d.sig_body_len = cfg_i.sig_bytes - LEN_W'(const_d.lb6);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q          <= '0;
      job_parity_q   <= 1'b0;
      const_q        <= '0;
      const_parity_q <= 1'b0;
    end else begin
      if (load_i) begin
        job_q        <= job_i;
        job_parity_q <= ^job_i;
      end
      // The parity is taken from const_q one cycle behind it. The start lasts
      // three cycles on steady inputs, so both settle before the first check.
      if (start_i) begin
        const_q        <= const_d;
        const_parity_q <= ^const_q;
      end
    end
  end

  assign job_o = job_q;
  assign const_o = const_q;
  assign job_parity_error_o = (^job_q) != job_parity_q;
  assign const_parity_error_o = (^const_q) != const_parity_q;

  `CEL_ASSERT(JobConstSteady, start_end_i |-> (const_d == const_q))
endmodule
