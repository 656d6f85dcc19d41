// Proof harness of the distance-three state check over every coded state of the sequencer.
module cel_d3_formal
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    localparam int unsigned JOB_CODES  = 8,
    localparam int unsigned LOOP_CODES = 8,
    localparam int unsigned CODES      = JOB_CODES + LOOP_CODES + PC_DIGITS,
    localparam int unsigned SEL_W      = $clog2(CODES),
    localparam int unsigned POS_W      = $clog2(D3_W)
) (
    // clock and reset of the concurrent twins only
    input  logic             clk_i,
    input  logic             rst_ni,
    // the code word under test and the bit flipped in it
    input  logic [SEL_W-1:0] sel_i,
    input  logic [POS_W-1:0] pos_i,
    output logic             clean_illegal_o,
    output logic             flipped_illegal_o
);
  `include "cel_assert.svh"

  // LEGAL WORDS
  // The job and loop states are listed by name, and the count checks below
  // fail once an enum holds a state that is not listed. The PC digits take
  // D3_CODE[1] to D3_CODE[PC_DIGITS].
  typedef logic [CODES-1:0][D3_W-1:0] code_list_t;

  localparam job_state_e JOB_LIST[JOB_CODES] = '{
      JOB_IDLE,
      JOB_START,
      JOB_RUN,
      JOB_ABORT,
      JOB_CLEAN,
      JOB_RESULT,
      JOB_SCRUB,
      JOB_QUIET
  };
  localparam loop_state_e LOOP_LIST[LOOP_CODES] = '{
      LOOP_OFF,
      LOOP_FIRST,
      LOOP_MID,
      LOOP_LAST,
      LOOP_PAIR_FIRST,
      LOOP_PAIR_MID,
      LOOP_PAIR_LAST,
      LOOP_PAIR_ONLY
  };

  function automatic code_list_t design_codes();
    code_list_t list;
    list = '0;
    for (int unsigned i = 0; i < JOB_CODES; i++) list[i] = JOB_LIST[i];
    for (int unsigned i = 0; i < LOOP_CODES; i++) list[JOB_CODES+i] = LOOP_LIST[i];
    for (int unsigned i = 0; i < PC_DIGITS; i++) list[JOB_CODES+LOOP_CODES+i] = D3_CODE[i+1];
    return list;
  endfunction

  function automatic int unsigned job_count();
    job_state_e job;
    return job.num();
  endfunction

  function automatic int unsigned loop_count();
    loop_state_e loop;
    return loop.num();
  endfunction

  localparam code_list_t CODE_LIST = design_codes();

  // CHECKS AS THE SEQUENCER INSTANTIATES THEM
  logic [D3_W-1:0] code;
  logic [D3_W-1:0] flipped;

  assign code = CODE_LIST[sel_i];
  assign flipped = code ^ (D3_W'(1) << pos_i);

  cel_d3_check u_clean (
      .state_i  (code),
      .illegal_o(clean_illegal_o)
  );

  cel_d3_check u_flipped (
      .state_i  (flipped),
      .illegal_o(flipped_illegal_o)
  );

  // PROPERTIES
  logic legal;
  logic chk_counts;
  logic chk_code_legal;
  logic chk_flip_flagged;

  assign legal = (sel_i < SEL_W'(CODES)) && (pos_i < POS_W'(D3_W));
  assign chk_counts = (job_count() == JOB_CODES) && (loop_count() == LOOP_CODES);
  assign chk_code_legal = !clean_illegal_o;
  assign chk_flip_flagged = flipped_illegal_o;

`ifdef FORMAL
  always_comb begin
    assume (legal);
    D3Counts : assert (chk_counts);
    D3CodeLegal : assert (chk_code_legal);
    D3FlipFlagged : assert (chk_flip_flagged);
  end
`endif

  // concurrent twins for the simulator
  `CEL_ASSERT(D3CountsSva, chk_counts)
  `CEL_ASSERT(D3CodeLegalSva, legal |-> chk_code_legal)
  `CEL_ASSERT(D3FlipFlaggedSva, legal |-> chk_flip_flagged)
endmodule
