// Seed and Merkle trees, reference trees, salt and digest registers.
module cel_tree
  import cel_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      abort_i,
    input  set_cfg_t                  cfg_i,
    // commands from cel_seq
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  tree_cmd_t                 cmd_i,
    output logic                      done_o,
    output logic                      equal_o,
    // own sponge commands
    output logic                      shake_cmd_valid_o,
    input  logic                      shake_cmd_ready_i,
    output shake_cmd_t                shake_cmd_o,
    input  logic                      shake_done_i,
    // bytes parsed from the signature
    input  logic                      pack_valid_i,
    output logic                      pack_ready_o,
    input  bs_beat_t                  pack_i,
    // seed and salt bytes for Sign
    input  logic                      rng_valid_i,
    output logic                      rng_ready_o,
    input  bs_beat_t                  rng_i,
    // squeezed bytes
    input  logic                      sqz_valid_i,
    output logic                      sqz_ready_o,
    input  bs_beat_t                  sqz_i,
    // absorb streams towards cel_shake
    output logic                      abs_valid_o,
    input  logic                      abs_ready_i,
    output bs_beat_t                  abs_o,
    output logic                      ff_valid_o,
    input  logic                      ff_ready_i,
    output ff_beat_t                  ff_o,
    // byte stream towards cel_pack
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output bs_beat_t                  out_o,
    input  logic       [   MAX_T-1:0] chall2_i,
    output logic       [DIGEST_W-1:0] salt_verify_o,
    output logic       [DIGEST_W-1:0] salt_sign_o,
    output logic                      sweep_done_o,
    output logic                      fault_o,
    output logic                      sec_o
);
  `include "cel_assert.svh"

  localparam int unsigned CMD_DEPTH = 2;

  // COMMAND QUEUE
  logic queue_valid;
  logic queue_ready;
  tree_cmd_t queue_cmd;
  logic queue_in_ready;

  cel_fifo #(
      .WIDTH($bits(tree_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (cmd_valid_i && !abort_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_cmd),
      .level_o    ()
  );

  assign cmd_ready_o = queue_in_ready || abort_i;

  // VERIFY SIDE
  logic verify_valid;
  logic verify_ready;
  logic verify_done;
  logic verify_equal;
  logic verify_fault;

  assign verify_valid = queue_valid && (queue_cmd.side == TSIDE_VERIFY);

  cel_tree_verify u_verify (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort_i),
      .cfg_i            (cfg_i),
      .cmd_valid_i      (verify_valid),
      .cmd_ready_o      (verify_ready),
      .cmd_i            (queue_cmd),
      .done_o           (verify_done),
      .equal_o          (verify_equal),
      .shake_cmd_valid_o(shake_cmd_valid_o),
      .shake_cmd_ready_i(shake_cmd_ready_i),
      .shake_cmd_o      (shake_cmd_o),
      .shake_done_i     (shake_done_i),
      .pack_valid_i     (pack_valid_i),
      .pack_ready_o     (pack_ready_o),
      .pack_i           (pack_i),
      .sqz_valid_i      (sqz_valid_i),
      .sqz_ready_o      (sqz_ready_o),
      .sqz_i            (sqz_i),
      .abs_valid_o      (abs_valid_o),
      .abs_ready_i      (abs_ready_i),
      .abs_o            (abs_o),
      .ff_valid_o       (ff_valid_o),
      .ff_ready_i       (ff_ready_i),
      .ff_o             (ff_o),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_o            (out_o),
      .chall2_i         (chall2_i),
      .salt_o           (salt_verify_o),
      .sweep_done_o     (sweep_done_o),
      .fault_o          (verify_fault)
  );

  // SIGN SIDE
  // The Sign side holds no state yet, so TR_CLEAR completes at once. Its
  // other commands complete with the fault raised, so a Sign job ends with
  // FAULT instead of a wrong signature.
  logic sign_take;
  logic sign_unbuilt;
  logic sign_done_q;
  logic sign_fault_q;

  assign sign_take = queue_valid && (queue_cmd.side != TSIDE_VERIFY) && !sign_done_q && !abort_i;
  assign sign_unbuilt = sign_take && (queue_cmd.op != TR_CLEAR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_done_q  <= 1'b0;
      sign_fault_q <= 1'b0;
    end else if (abort_i) begin
      sign_done_q  <= 1'b0;
      sign_fault_q <= 1'b0;
    end else begin
      sign_done_q <= sign_take;
      if (sign_unbuilt) sign_fault_q <= 1'b1;
    end
  end

  assign queue_ready = (verify_valid && verify_ready) || sign_take;
  assign rng_ready_o = abort_i;
  assign salt_sign_o = '0;
  assign sec_o = 1'b0;

  // RESULTS
  assign done_o = verify_done || sign_done_q;
  assign equal_o = verify_done && verify_equal;
  assign fault_o = verify_fault || sign_fault_q;

  // ASSERTIONS
  `CEL_ASSERT(DoneOnce, !(verify_done && sign_done_q))
  `CEL_ASSERT_DIS(SignSideBuilt, !sign_unbuilt, abort_i)
  `CEL_ASSERT_HANDSHAKE(ShakeCmdHold, shake_cmd_valid_o, shake_cmd_ready_i, shake_cmd_o, abort_i)
endmodule
