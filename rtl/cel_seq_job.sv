// Job held by the sequencer in two copies with parity, and its constants.
module cel_seq_job
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        load_i,
    input  job_t                        job_i,
    input  logic                        start_i,
    input  logic                        settled_i,            // last start cycle
    input  set_cfg_t                    cfg_i,
    output job_t                        job_o,
    output logic       [AXI_ADDR_W-1:0] sig_addr_o,           // of the first copy
    output job_const_t                  const_o,
    output logic                        parity_error_o,       // either copy
    output logic                        bad_o,                // both copies
    output logic                        const_parity_error_o
);

  `include "cel_assert.svh"

  // copies kept apart in synthesis
  (* keep *)
  job_t job_q;
  (* keep *)
  job_t job_copy_q;  // second copy, used when job_q fails its parity
  (* keep *)
  logic job_parity_q;
  (* keep *)
  logic job_copy_parity_q;
  logic job_copy_parity_error;
  logic job_parity_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q             <= '0;
      job_parity_q      <= 1'b0;
      job_copy_q        <= '0;
      job_copy_parity_q <= 1'b0;
    end else begin
      if (load_i) begin
        job_q             <= job_i;
        job_parity_q      <= ^job_i;
        job_copy_q        <= job_i;
        job_copy_parity_q <= ^job_i;
      end
    end
  end

  assign job_parity_error = (^job_q) != job_parity_q;
  assign job_copy_parity_error = (^job_copy_q) != job_copy_parity_q;

  // The copy takes over when job_q fails its parity, so the clean-up after
  // that fault still zeroizes the right slot and overwrites the right buffer.
  assign job_o = (job_parity_error && !job_copy_parity_error) ? job_copy_q : job_q;
  assign sig_addr_o = job_q.sig_addr;
  assign parity_error_o = job_parity_error || job_copy_parity_error;
  assign bad_o = job_parity_error && job_copy_parity_error;

  cel_seq_const u_const (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (start_i),
      .settled_i     (settled_i),
      .cfg_i         (cfg_i),
      .sig_addr_i    (job_q.sig_addr),
      .const_o       (const_o),
      .parity_error_o(const_parity_error_o)
  );

  `CEL_ASSERT_KNOWN(SeqJobKnown, job_o)
endmodule
