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
    output logic                      ded_o,
    output logic                      sec_o
);
  `include "cel_assert.svh"

  localparam int unsigned CMD_DEPTH = 2;

  // ABORT, SET AND SPONGE DONE
  // The abort is registered at the port, and both sides run a cycle behind it. Only the
  // ready, valid and done outputs see abort_i itself, so nothing is offered or reported in
  // the abort cycle. The set, which changes only between jobs, and the sponge's done pulse are
  // registered too, so neither reaches the sides' wide registers from the port. The done
  // pulse then also follows the last squeezed beat through its port register.
  logic kill_q;
  set_cfg_t cfg_q;
  logic shake_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
      cfg_q <= '0;
      shake_done_q <= 1'b0;
    end else begin
      kill_q <= abort_i;
      cfg_q <= cfg_i;
      shake_done_q <= shake_done_i;
    end
  end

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
      .clear_i    (kill_q),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_cmd),
      .level_o    ()
  );

  assign cmd_ready_o = queue_in_ready || abort_i;

  // SIDES
  // One command runs at a time across both sides, so done pulses stay in
  // command order and the sponge, stream and done ports have one owner.
  logic verify_valid;
  logic verify_ready;
  logic verify_done;
  logic verify_equal;
  logic verify_fault;
  logic verify_shake_valid;
  shake_cmd_t verify_shake_cmd;
  logic verify_sqz_ready;
  logic verify_abs_valid;
  bs_beat_t verify_abs;
  logic verify_ff_valid;
  ff_beat_t verify_ff;
  logic verify_out_valid;
  bs_beat_t verify_out;
  logic sign_valid;
  logic sign_ready;
  logic sign_idle;
  logic sign_done;
  logic sign_equal;
  logic sign_fault;
  logic sign_shake_valid;
  shake_cmd_t sign_shake_cmd;
  logic sign_sqz_ready;
  logic sign_abs_valid;
  bs_beat_t sign_abs;
  logic sign_ff_valid;
  ff_beat_t sign_ff;
  logic sign_out_valid;
  bs_beat_t sign_out;
  logic to_sign;

  assign to_sign = (queue_cmd.side != TSIDE_VERIFY);

  // PATH SEEDS
  // Verify after sign takes each cover node's seed from the Sign-side seed
  // tree. TR_EMIT_BODY with to_path puts it into this buffer, and the Verify
  // side then reads it ahead of the node's Merkle value from the parser.
  logic path_q;
  logic path_in_valid;
  logic path_in_ready;
  logic path_valid;
  logic path_ready;
  bs_beat_t path_beat;
  logic verify_pack_valid;
  logic verify_pack_ready;
  bs_beat_t verify_pack;

  // STREAM PORTS
  // Each byte stream in is registered at the port, and the sides take it from there.
  logic pack_port_valid;
  bs_beat_t pack_port;
  logic rng_port_valid;
  logic rng_port_ready;
  bs_beat_t rng_port;
  logic sqz_port_valid;
  logic sqz_port_ready;
  bs_beat_t sqz_port;

  cel_tree_port #(
      .WIDTH($bits(bs_beat_t))
  ) u_pack_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .abort_i    (abort_i),
      .kill_i     (kill_q),
      .in_valid_i (pack_valid_i),
      .in_ready_o (pack_ready_o),
      .in_i       (pack_i),
      .out_valid_o(pack_port_valid),
      .out_ready_i(verify_pack_ready && !path_valid),
      .out_o      (pack_port)
  );

  // The TRNG port takes a beat only while the Sign side waits for one, because the
  // sequencer's watchdog pauses while the tree is ready for random bytes that have not come.
  cel_tree_port #(
      .WIDTH($bits(bs_beat_t)),
      .AHEAD(1'b0)
  ) u_rng_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .abort_i    (abort_i),
      .kill_i     (kill_q),
      .in_valid_i (rng_valid_i),
      .in_ready_o (rng_ready_o),
      .in_i       (rng_i),
      .out_valid_o(rng_port_valid),
      .out_ready_i(rng_port_ready),
      .out_o      (rng_port)
  );

  cel_tree_port #(
      .WIDTH($bits(bs_beat_t))
  ) u_sqz_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .abort_i    (abort_i),
      .kill_i     (kill_q),
      .in_valid_i (sqz_valid_i),
      .in_ready_o (sqz_ready_o),
      .in_i       (sqz_i),
      .out_valid_o(sqz_port_valid),
      .out_ready_i(sqz_port_ready),
      .out_o      (sqz_port)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) path_q <= 1'b0;
    else if (kill_q) path_q <= 1'b0;
    else if (sign_valid && sign_ready) path_q <= queue_cmd.to_path;
  end

  cel_fifo #(
      .WIDTH($bits(bs_beat_t)),
      .DEPTH(SEED_W / 64)
  ) u_path (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (kill_q),
      .in_valid_i (path_in_valid),
      .in_ready_o (path_in_ready),
      .in_data_i  (sign_out),
      .out_valid_o(path_valid),
      .out_ready_i(path_ready),
      .out_data_o (path_beat),
      .level_o    ()
  );

  assign path_in_valid = sign_out_valid && path_q;
  assign verify_pack_valid = path_valid || pack_port_valid;
  assign path_ready = path_valid && verify_pack_ready;

  always_comb begin
    verify_pack = pack_port;
    if (path_valid) begin
      verify_pack = path_beat;
      verify_pack.last = 1'b0;
    end
  end
  assign verify_valid = queue_valid && !to_sign && sign_idle;
  assign sign_valid   = queue_valid && to_sign && verify_ready;

  // VERIFY SIDE
  cel_tree_verify u_verify (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (kill_q),
      .cfg_i            (cfg_q),
      .cmd_valid_i      (verify_valid),
      .cmd_ready_o      (verify_ready),
      .cmd_i            (queue_cmd),
      .done_o           (verify_done),
      .equal_o          (verify_equal),
      .shake_cmd_valid_o(verify_shake_valid),
      .shake_cmd_ready_i(shake_cmd_ready_i),
      .shake_cmd_o      (verify_shake_cmd),
      .shake_done_i     (shake_done_q),
      .pack_valid_i     (verify_pack_valid),
      .pack_ready_o     (verify_pack_ready),
      .pack_i           (verify_pack),
      .sqz_valid_i      (sqz_port_valid),
      .sqz_ready_o      (verify_sqz_ready),
      .sqz_i            (sqz_port),
      .abs_valid_o      (verify_abs_valid),
      .abs_ready_i      (abs_ready_i),
      .abs_o            (verify_abs),
      .ff_valid_o       (verify_ff_valid),
      .ff_ready_i       (ff_ready_i),
      .ff_o             (verify_ff),
      .out_valid_o      (verify_out_valid),
      .out_ready_i      (out_ready_i),
      .out_o            (verify_out),
      .chall2_i         (chall2_i),
      .salt_o           (salt_verify_o),
      .fault_o          (verify_fault)
  );

  // SIGN SIDE
  cel_tree_sign u_sign (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (kill_q),
      .cfg_i            (cfg_q),
      .cmd_valid_i      (sign_valid),
      .cmd_ready_o      (sign_ready),
      .idle_o           (sign_idle),
      .cmd_i            (queue_cmd),
      .done_o           (sign_done),
      .equal_o          (sign_equal),
      .shake_cmd_valid_o(sign_shake_valid),
      .shake_cmd_ready_i(shake_cmd_ready_i),
      .shake_cmd_o      (sign_shake_cmd),
      .shake_done_i     (shake_done_q),
      .rng_valid_i      (rng_port_valid),
      .rng_ready_o      (rng_port_ready),
      .rng_i            (rng_port),
      .sqz_valid_i      (sqz_port_valid),
      .sqz_ready_o      (sign_sqz_ready),
      .sqz_i            (sqz_port),
      .abs_valid_o      (sign_abs_valid),
      .abs_ready_i      (abs_ready_i),
      .abs_o            (sign_abs),
      .ff_valid_o       (sign_ff_valid),
      .ff_ready_i       (ff_ready_i),
      .ff_o             (sign_ff),
      .out_valid_o      (sign_out_valid),
      .out_ready_i      (path_q ? path_in_ready : out_ready_i),
      .out_o            (sign_out),
      .chall2_i         (chall2_i),
      .salt_o           (salt_sign_o),
      .sweep_done_o     (sweep_done_o),
      .fault_o          (sign_fault),
      .ded_o            (ded_o),
      .sec_o            (sec_o)
  );

  assign queue_ready = (verify_valid && verify_ready) || (sign_valid && sign_ready);

  // SHARED PORTS
  // The selects come from the sides' own flops, and abort_i only gates the valid bits.
  assign shake_cmd_valid_o = (verify_shake_valid || sign_shake_valid) && !abort_i;
  assign shake_cmd_o = sign_shake_valid ? sign_shake_cmd : verify_shake_cmd;
  assign sqz_port_ready = verify_sqz_ready || sign_sqz_ready;
  assign abs_valid_o = (verify_abs_valid || sign_abs_valid) && !abort_i;
  assign abs_o = sign_abs_valid ? sign_abs : verify_abs;
  assign ff_valid_o = (verify_ff_valid || sign_ff_valid) && !abort_i;
  assign ff_o = sign_ff_valid ? sign_ff : verify_ff;
  assign out_valid_o = (verify_out_valid || (sign_out_valid && !path_q)) && !abort_i;
  assign out_o = sign_out_valid ? sign_out : verify_out;

  // RESULTS
  assign done_o = (verify_done || sign_done) && !abort_i;
  assign equal_o = (verify_done && verify_equal) || (sign_done && sign_equal);
  assign fault_o = verify_fault || sign_fault;

  // ASSERTIONS
  `CEL_ASSERT_DIS(PathSeedOnly, path_in_valid |-> (sign_out.nbytes == 4'd8), kill_q)
  `CEL_ASSERT(DoneOnce, !(verify_done && sign_done))
  `CEL_ASSERT_DIS(OneSideRuns, !(verify_valid && sign_valid), kill_q)
  `CEL_ASSERT_DIS(SpongeOneOwner, !(verify_shake_valid && sign_shake_valid), kill_q)
  `CEL_ASSERT_DIS(
      StreamOneOwner,
      !(verify_abs_valid && sign_abs_valid) && !(verify_ff_valid && sign_ff_valid) && !(verify_out_valid && sign_out_valid),
      kill_q)
  `CEL_ASSERT_HANDSHAKE(ShakeCmdHold, shake_cmd_valid_o, shake_cmd_ready_i, shake_cmd_o, abort_i)
endmodule
