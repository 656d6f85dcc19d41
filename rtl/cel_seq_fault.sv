// Own fault checks, watchdog and stop decisions of the sequencer.
module cel_seq_fault
  import cel_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   in_start_i,
    input  logic   in_run_i,
    input  logic   executing_i,
    input  logic   running_i,               // a job is taken and its status not decided
    // illegal states and codes
    input  logic   state_illegal_i,
    input  logic   exec_illegal_i,          // PC, loop or micro-instruction
    input  logic   count_error_i,
    input  logic   status_illegal_i,        // of a held job
    input  logic   result_illegal_i,
    // parity errors
    input  logic   board_parity_error_i,
    input  logic   cmd_parity_error_i,
    input  logic   presign_parity_error_i,
    input  logic   run_parity_error_i,      // round, cursor and constants
    input  logic   check_parity_error_i,
    input  logic   job_parity_error_i,
    input  logic   count_parity_error_i,    // start and abort counts, in their states
    // watchdog
    input  logic   progress_i,
    input  logic   dma_bus_wait_i,
    input  logic   rng_wait_i,
    // events
    input  logic   verify_reject_i,
    input  fault_t unit_fault_i,
    input  logic   key_fault_i,
    input  logic   lc_change_i,
    input  logic   rd_error_i,
    input  logic   wr_error_i,
    input  logic   abort_i,
    input  logic   rng_starved_i,
    input  logic   bus_stall_i,
    output logic   own_fault_o,
    output logic   any_fault_o,
    output logic   stop_fault_o,
    output logic   stop_bus_o,
    output logic   stop_abort_o,
    output logic   stop_entropy_o,
    output logic   fault_valid_o,
    output logic   fault_outside_o,
    output logic   zeroize_outside_o,       // of the fault outside a job, one from a key slot check
    output fault_t fault_o
);

  `include "cel_assert.svh"

  logic          own_illegal;
  logic          own_parity;
  logic          own_watchdog;
  logic          own_fault;
  logic          any_fault;
  logic   [15:0] watchdog_q;
  logic   [15:0] watchdog_d;
  (* keep *)
  logic          watchdog_parity_q;
  logic          watchdog_error;
  fault_t        fault_d;
  fault_t        fault_q;
  logic          fault_valid_q;
  logic          fault_outside_q;
  logic          zeroize_outside_q;

  assign own_illegal = state_illegal_i || (executing_i && exec_illegal_i) ||
                       (executing_i && count_error_i) || status_illegal_i || result_illegal_i;
  assign own_parity = board_parity_error_i || cmd_parity_error_i ||
                      ((in_start_i || executing_i) && presign_parity_error_i) ||
                      (in_run_i && run_parity_error_i) ||
                      (in_start_i && check_parity_error_i) ||
                      ((in_start_i || in_run_i) && job_parity_error_i) ||
                      count_parity_error_i || (executing_i && watchdog_error);
  assign own_watchdog = executing_i && (watchdog_q == '1);
  assign own_fault = own_illegal || own_parity || own_watchdog;
  assign any_fault = own_fault || (unit_fault_i != '0);

  // A fault raised in the cycle that takes the job is reported in its first
  // start cycle, when the job is already active, so it stops that job too.
  assign stop_fault_o = ((in_start_i || in_run_i) && (any_fault || lc_change_i)) ||
      (in_start_i && fault_valid_q);
  assign stop_bus_o = (in_start_i || in_run_i) && (rd_error_i || wr_error_i || bus_stall_i);
  assign stop_abort_o = (in_start_i || in_run_i) && abort_i;
  assign stop_entropy_o = (in_start_i || in_run_i) && rng_starved_i;

  always_comb begin
    fault_d = unit_fault_i;
    fault_d.illegal_state = unit_fault_i.illegal_state || own_illegal;
    fault_d.parity = unit_fault_i.parity || own_parity;
    fault_d.watchdog = unit_fault_i.watchdog || own_watchdog;
    fault_d.verify_reject = verify_reject_i;
  end

  // WATCHDOG
  // A slow bus or a TRNG that stops must not end the job, so the watchdog
  // holds while the DMA waits on the bus or random bytes are due. Its parity
  // is checked while a program runs, so an upset cannot delay the expiry.
  assign watchdog_error = (^watchdog_q) != watchdog_parity_q;

  always_comb begin
    watchdog_d = watchdog_q;
    if (!executing_i || progress_i) watchdog_d = '0;
    else if (!dma_bus_wait_i && !rng_wait_i) watchdog_d = watchdog_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_q        <= '0;
      watchdog_parity_q <= 1'b0;
      fault_q           <= '0;
      fault_valid_q     <= 1'b0;
      fault_outside_q   <= 1'b0;
      zeroize_outside_q <= 1'b0;
    end else begin
      watchdog_q        <= watchdog_d;
      watchdog_parity_q <= ^watchdog_d;
      fault_q           <= fault_d;
      fault_valid_q     <= (fault_d != '0);
      fault_outside_q   <= (fault_d != '0) && !running_i;
      zeroize_outside_q <= key_fault_i && !running_i;
    end
  end

  assign own_fault_o = own_fault;
  assign any_fault_o = any_fault;
  assign fault_valid_o = fault_valid_q;
  assign fault_outside_o = fault_outside_q;
  assign zeroize_outside_o = zeroize_outside_q;
  assign fault_o = fault_q;

  `CEL_ASSERT_KNOWN(SeqFaultValidKnown, fault_valid_o)
  `CEL_ASSERT(SeqFaultOutsideValid, fault_outside_o |-> fault_valid_o)
  `CEL_ASSERT(SeqZeroizeOutsideFault, zeroize_outside_o |-> fault_outside_o)
endmodule
