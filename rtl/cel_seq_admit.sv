// Job admission of the sequencer: start checks and the parked presign binding.
module cel_seq_admit
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  job_t                         job_i,
    input  set_cfg_t                     cfg_i,
    input  logic        [PARAM_SETS-1:0] set_loaded_i,
    input  slot_info_t  [ KEY_SLOTS-1:0] slot_info_i,
    input  logic                         start_last_i,
    input  logic                         aborting_i,
    input  job_status_e                  status_i,
    input  logic                         lc_change_i,
    input  logic                         fault_outside_i,
    input  logic                         job_bus_error_i,
    input  logic                         park_i,                  // a PRESIGN ends with OK
    output job_status_e                  status_o,
    output logic                         parity_error_o,
    output pc_digits_t                   entry_o,
    output logic        [   UADDR_W-1:0] entry_addr_o,
    output logic                         scrub_set_o,
    output logic                         presign_parity_error_o,
    output logic                         presign_repaired_o,
    output logic                         presign_valid_o,
    output logic        [    SLOT_W-1:0] presign_slot_o,
    output logic        [     SET_W-1:0] presign_set_o
);

  `include "cel_assert.svh"

  // ---------------------------------------------------------------------------
  // JOB CHECKS
  // ---------------------------------------------------------------------------
  job_status_e check_status;
  job_status_e check_status_q;  // taken on the last start cycle, inputs steady since the first
  (* keep *)
  logic        check_parity_q;
  logic        presign_match;

  cel_seq_check #(
      .KEY_SLOTS(KEY_SLOTS)
  ) u_check (
      .job_i          (job_i),
      .cfg_i          (cfg_i),
      .set_loaded_i   (set_loaded_i),
      .slot_info_i    (slot_info_i),
      .presign_match_i(presign_match),
      .status_o       (check_status),
      .entry_o        (entry_o),
      .entry_addr_o   (entry_addr_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_status_q <= ST_OK;
      check_parity_q <= 1'b0;
    end else begin
      check_status_q <= check_status;
      check_parity_q <= ^check_status;
    end
  end

  assign status_o = check_status_q;
  assign parity_error_o = (^check_status_q) != check_parity_q;

  // ---------------------------------------------------------------------------
  // PRESIGN BINDING
  // ---------------------------------------------------------------------------
  logic presign_discard;
  logic presign_start_discard;
  logic presign_bus_error;
  logic presign_dropped;

  // KEYGEN, PRESIGN and SIGN discard it whatever their outcome, so one
  // commitment never meets two challenges; so does ZEROIZE_SLOT of its slot.
  assign presign_start_discard = start_last_i &&
      ((job_i.opcode inside {8'(OP_KEYGEN), 8'(OP_SIGN), 8'(OP_PRESIGN)}) ||
       ((job_i.opcode == 8'(OP_ZEROIZE_SLOT)) && presign_valid_o &&
        (job_i.slot == 8'(presign_slot_o))));
  // The job queue can turn a PRESIGN that ends OK into BUS_ERROR until its
  // completion is written, also after the end of its program, so such a
  // PRESIGN parks nothing and its working memory is scrubbed.
  assign presign_bus_error = job_bus_error_i && (job_i.opcode == 8'(OP_PRESIGN));
  assign presign_discard = presign_start_discard || lc_change_i || fault_outside_i ||
      presign_bus_error || (aborting_i && (status_i inside {ST_FAULT, ST_ABORTED, ST_NO_ENTROPY}));
  // discards after which no job clears the parked working memory
  assign scrub_set_o = presign_dropped || (presign_valid_o && (lc_change_i || fault_outside_i)) ||
      (presign_start_discard && (job_i.opcode == 8'(OP_ZEROIZE_SLOT))) ||
      (presign_bus_error && (park_i || presign_valid_o));

  cel_seq_presign u_presign (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .park_i        (park_i && !presign_discard),
      .discard_i     (presign_discard),
      .slot_i        (job_i.slot[SLOT_W-1:0]),
      .set_i         (job_i.set[SET_W-1:0]),
      .gen_i         (cfg_i.gen),
      .set_loaded_i  (set_loaded_i),
      .match_o       (presign_match),
      .dropped_o     (presign_dropped),
      .parity_error_o(presign_parity_error_o),
      .repaired_o    (presign_repaired_o),
      .valid_o       (presign_valid_o),
      .slot_o        (presign_slot_o),
      .set_o         (presign_set_o)
  );

  `CEL_ASSERT_KNOWN(SeqCheckStatusKnown, check_status_q)
  `CEL_ASSERT(SeqPresignBusErrorParksNothing, presign_bus_error |=> !presign_valid_o)
endmodule
