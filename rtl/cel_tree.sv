// Seed and Merkle trees, reference trees, salt and digest registers.
module cel_tree
  import cel_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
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
    output logic                      equal_n_o,          // complement of equal_o
    // own sponge commands
    output logic       [   PATHS-1:0] shake_cmd_valid_o,
    input  logic       [   PATHS-1:0] shake_cmd_ready_i,
    output shake_cmd_t                shake_cmd_o,
    input  logic       [   PATHS-1:0] shake_done_i,
    // bytes parsed from the signature
    input  logic                      pack_valid_i,
    output logic                      pack_ready_o,
    input  bs_beat_t                  pack_i,
    // seed and salt bytes for Sign
    input  logic                      rng_valid_i,
    output logic                      rng_ready_o,
    input  bs_beat_t                  rng_i,
    // squeezed bytes
    input  logic       [   PATHS-1:0] sqz_valid_i,
    output logic       [   PATHS-1:0] sqz_ready_o,
    input  bs_beat_t   [   PATHS-1:0] sqz_i,
    // absorb streams towards cel_shake
    output logic                      abs_valid_o,
    input  logic                      abs_ready_i,
    output bs_beat_t                  abs_o,
    output logic       [   PATHS-1:0] ff_valid_o,
    input  logic       [   PATHS-1:0] ff_ready_i,
    output ff_beat_t   [   PATHS-1:0] ff_o,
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
  logic [PATHS-1:0] shake_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
      cfg_q <= '0;
      shake_done_q <= '0;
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
  logic verify_equal_n;
  logic verify_fault;
  logic verify_shake_valid;
  logic verify_shake_ready;
  logic verify_shake_done;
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
  logic sign_shake_ready;
  logic [PATHS-1:0] sign_shake_done;
  logic sign_shake_core;
  logic sign_split;
  shake_cmd_t sign_shake_cmd;
  logic sign_sqz_ready;
  logic sign_abs_valid;
  bs_beat_t sign_abs;
  logic sign_ff_valid;
  ff_beat_t sign_ff;
  logic sign_out_valid;
  bs_beat_t sign_out;
  logic [DIGEST_W-1:0] sign_dig_msg;
  logic sign_dig_msg_valid;
  logic to_sign;

  // The cmt_1 registers of two paths take the TREG_CMT1 commands of both sides. With one path
  // these are constants.
  logic to_cmt1;
  logic cmt1_valid;
  logic cmt1_ready;
  logic cmt1_idle;
  logic cmt1_done;
  logic cmt1_pack_ready;
  logic cmt1_rng_ready;
  logic cmt1_sqz_ready;
  logic cmt1_abs_valid;
  bs_beat_t cmt1_abs;
  logic cmt1_out_valid;
  bs_beat_t cmt1_out;
  logic cores_fault;

  assign to_sign = (queue_cmd.side != TSIDE_VERIFY);

  // PATH SEEDS
  // Verify after sign takes each cover node's seed from the Sign-side seed
  // tree. TR_EMIT_BODY with to_path puts it into this buffer, and the Verify
  // side then reads it ahead of the node's Merkle value from the parser. Its
  // TR_EMIT_CHALL1_IN with to_path takes dig_msg from the Sign side itself.
  logic path_q;
  logic path_in_valid;
  logic path_in_ready;
  logic path_valid;
  logic path_ready;
  bs_beat_t path_beat;
  logic verify_pack_valid;
  logic verify_pack_ready;
  logic pack_take;
  bs_beat_t verify_pack;

  // STREAM PORTS
  // Each byte stream in is registered at the port, and the sides take it from there.
  logic pack_port_valid;
  bs_beat_t pack_port;
  logic rng_port_valid;
  logic rng_port_ready;
  logic sign_rng_ready;
  bs_beat_t rng_port;
  logic side_sqz_valid;
  logic side_sqz_ready;
  bs_beat_t side_sqz;
  logic split_sqz_valid;
  logic split_sqz_ready;
  bs_beat_t split_sqz;
  logic side_ff_ready;

  assign pack_take = verify_pack_ready || cmt1_pack_ready;
  assign rng_port_ready = sign_rng_ready || cmt1_rng_ready;
  assign side_sqz_ready = verify_sqz_ready || sign_sqz_ready || cmt1_sqz_ready;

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
      .out_ready_i(pack_take && !path_valid),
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
  assign path_ready = path_valid && pack_take;

  always_comb begin
    verify_pack = pack_port;
    if (path_valid) begin
      verify_pack = path_beat;
      verify_pack.last = 1'b0;
    end
  end
  assign verify_valid = queue_valid && !to_sign && !to_cmt1 && sign_idle && cmt1_idle;
  assign sign_valid   = queue_valid && to_sign && !to_cmt1 && verify_ready && cmt1_idle;
  assign cmt1_valid   = queue_valid && to_cmt1 && sign_idle && verify_ready;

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
      .equal_n_o        (verify_equal_n),
      .shake_cmd_valid_o(verify_shake_valid),
      .shake_cmd_ready_i(verify_shake_ready),
      .shake_cmd_o      (verify_shake_cmd),
      .shake_done_i     (verify_shake_done),
      .pack_valid_i     (verify_pack_valid),
      .pack_ready_o     (verify_pack_ready),
      .pack_i           (verify_pack),
      .sqz_valid_i      (side_sqz_valid),
      .sqz_ready_o      (verify_sqz_ready),
      .sqz_i            (side_sqz),
      .abs_valid_o      (verify_abs_valid),
      .abs_ready_i      (abs_ready_i),
      .abs_o            (verify_abs),
      .ff_valid_o       (verify_ff_valid),
      .ff_ready_i       (side_ff_ready),
      .ff_o             (verify_ff),
      .out_valid_o      (verify_out_valid),
      .out_ready_i      (out_ready_i),
      .out_o            (verify_out),
      .chall2_i         (chall2_i),
      .sign_dig_msg_i   (sign_dig_msg),
      .salt_o           (salt_verify_o),
      .fault_o          (verify_fault)
  );

  // SIGN SIDE
  cel_tree_sign #(
      .PATHS(PATHS)
  ) u_sign (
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
      .shake_cmd_ready_i(sign_shake_ready),
      .shake_cmd_o      (sign_shake_cmd),
      .shake_core_o     (sign_shake_core),
      .split_o          (sign_split),
      .shake_done_i     (sign_shake_done),
      .rng_valid_i      (rng_port_valid),
      .rng_ready_o      (sign_rng_ready),
      .rng_i            (rng_port),
      .sqz_valid_i      (side_sqz_valid),
      .sqz_ready_o      (sign_sqz_ready),
      .sqz_i            (side_sqz),
      .split_sqz_valid_i(split_sqz_valid),
      .split_sqz_ready_o(split_sqz_ready),
      .split_sqz_i      (split_sqz),
      .abs_valid_o      (sign_abs_valid),
      .abs_ready_i      (abs_ready_i),
      .abs_o            (sign_abs),
      .ff_valid_o       (sign_ff_valid),
      .ff_ready_i       (side_ff_ready),
      .ff_o             (sign_ff),
      .out_valid_o      (sign_out_valid),
      .out_ready_i      (path_q ? path_in_ready : out_ready_i),
      .out_o            (sign_out),
      .chall2_i         (chall2_i),
      .salt_o           (salt_sign_o),
      .dig_msg_o        (sign_dig_msg),
      .dig_msg_valid_o  (sign_dig_msg_valid),
      .sweep_done_o     (sweep_done_o),
      .fault_o          (sign_fault),
      .ded_o            (ded_o),
      .sec_o            (sec_o)
  );

  assign queue_ready = (verify_valid && verify_ready) || (sign_valid && sign_ready) ||
      (cmt1_valid && cmt1_ready);
  assign shake_cmd_o = sign_shake_valid ? sign_shake_cmd : verify_shake_cmd;

  if (PATHS == 1) begin : g_one_path
    // ONE PATH
    // The squeeze stream enters one port register, and the sponge and fast-forward ports are
    // the sides' own.
    cel_tree_port #(
        .WIDTH($bits(bs_beat_t))
    ) u_sqz_port (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .abort_i    (abort_i),
        .kill_i     (kill_q),
        .in_valid_i (sqz_valid_i[0]),
        .in_ready_o (sqz_ready_o[0]),
        .in_i       (sqz_i[0]),
        .out_valid_o(side_sqz_valid),
        .out_ready_i(side_sqz_ready),
        .out_o      (side_sqz)
    );

    assign verify_shake_ready = shake_cmd_ready_i[0];
    assign sign_shake_ready = shake_cmd_ready_i[0];
    assign verify_shake_done = shake_done_q[0];
    assign sign_shake_done = shake_done_q[0];
    assign side_ff_ready = ff_ready_i[0];
    assign shake_cmd_valid_o[0] = (verify_shake_valid || sign_shake_valid) && !abort_i;
    assign ff_valid_o[0] = (verify_ff_valid || sign_ff_valid) && !abort_i;
    assign ff_o[0] = sign_ff_valid ? sign_ff : verify_ff;

    logic unused_split;

    assign unused_split = sign_shake_core ^ sign_split ^ split_sqz_ready;
    assign split_sqz_valid = 1'b0;
    assign split_sqz = '0;
    assign to_cmt1 = 1'b0;
    assign cmt1_ready = 1'b0;
    assign cmt1_idle = 1'b1;
    assign cmt1_done = 1'b0;
    assign cmt1_pack_ready = 1'b0;
    assign cmt1_rng_ready = 1'b0;
    assign cmt1_sqz_ready = 1'b0;
    assign cmt1_abs_valid = 1'b0;
    assign cmt1_abs = '0;
    assign cmt1_out_valid = 1'b0;
    assign cmt1_out = '0;
    assign cores_fault = 1'b0;
  end else begin : g_two_paths
    // TWO PATHS
    // Each core's squeeze stream enters a holding buffer that captures read in program order,
    // and each core's fast-forward input leaves a one-beat register. The Verify side's
    // fast-forward hashing runs on core 1 and its hashing from the absorb stream on core 0,
    // where that stream goes. The Sign side hashes on core 0.
    localparam logic VERIFY_CORE = 1'(PATHS - 1);

    logic clear;
    logic start;
    logic start_ff_core;
    logic side_shake_core;
    logic side_shake_ready;
    logic cores_error;
    logic cmt1_error;
    logic cores_fault_q;

    assign to_cmt1 = (queue_cmd.reg_sel == TREG_CMT1) &&
        (queue_cmd.op inside {TR_LOAD, TR_CAPTURE, TR_EMIT});
    assign clear = ((verify_valid && verify_ready) || (sign_valid && sign_ready)) &&
        (queue_cmd.op == TR_CLEAR);
    assign start = queue_valid && queue_ready;
    assign start_ff_core = (queue_cmd.op inside {TR_EMIT_SEED_SALT, TR_EMIT_CMT_IN}) ?
        queue_cmd.core : (to_sign ? 1'b0 : VERIFY_CORE);
    assign side_shake_core = sign_shake_valid ? sign_shake_core :
        ((verify_shake_cmd.src == ABS_TREE) ? 1'b0 : VERIFY_CORE);

    cel_tree_cores #(
        .PATHS(PATHS)
    ) u_cores (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .abort_i             (abort_i),
        .kill_i              (kill_q),
        .clear_i             (clear),
        .start_i             (start),
        .start_core_i        (queue_cmd.core),
        .start_ff_core_i     (start_ff_core),
        .split_i             (sign_split),
        .split_core_i        (sign_shake_core),
        .split_sqz_valid_o   (split_sqz_valid),
        .split_sqz_ready_i   (split_sqz_ready),
        .split_sqz_o         (split_sqz),
        .side_sqz_valid_o    (side_sqz_valid),
        .side_sqz_ready_i    (side_sqz_ready),
        .side_sqz_o          (side_sqz),
        .side_ff_valid_i     (verify_ff_valid || sign_ff_valid),
        .side_ff_ready_o     (side_ff_ready),
        .side_ff_i           (sign_ff_valid ? sign_ff : verify_ff),
        .side_shake_valid_i  (verify_shake_valid || sign_shake_valid),
        .side_shake_core_i   (side_shake_core),
        .side_shake_squeeze_i(shake_cmd_o.dst0 == SQZ_TREE),
        .side_shake_ready_o  (side_shake_ready),
        .sqz_valid_i         (sqz_valid_i),
        .sqz_ready_o         (sqz_ready_o),
        .sqz_i               (sqz_i),
        .ff_valid_o          (ff_valid_o),
        .ff_ready_i          (ff_ready_i),
        .ff_o                (ff_o),
        .shake_cmd_valid_o   (shake_cmd_valid_o),
        .shake_cmd_ready_i   (shake_cmd_ready_i),
        .error_o             (cores_error)
    );

    assign verify_shake_ready = side_shake_ready;
    assign sign_shake_ready = side_shake_ready;
    assign verify_shake_done = (shake_done_q != '0);
    assign sign_shake_done = shake_done_q;

    cel_tree_cmt1 #(
        .PATHS(PATHS)
    ) u_cmt1 (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .abort_i      (kill_q),
        .clear_i      (clear),
        .lb_i         (cfg_q.lambda_bytes),
        .cmd_valid_i  (cmt1_valid),
        .cmd_ready_o  (cmt1_ready),
        .cmd_op_i     (queue_cmd.op),
        .cmd_side_i   (queue_cmd.side),
        .cmd_reg_i    (queue_cmd.reg_sel),
        .cmd_core_i   (queue_cmd.core),
        .cmd_to_pack_i(queue_cmd.to_pack),
        .idle_o       (cmt1_idle),
        .done_o       (cmt1_done),
        .pack_valid_i (verify_pack_valid),
        .pack_ready_o (cmt1_pack_ready),
        .pack_i       (verify_pack),
        .rng_valid_i  (rng_port_valid),
        .rng_ready_o  (cmt1_rng_ready),
        .rng_i        (rng_port),
        .sqz_valid_i  (side_sqz_valid),
        .sqz_ready_o  (cmt1_sqz_ready),
        .sqz_i        (side_sqz),
        .abs_valid_o  (cmt1_abs_valid),
        .abs_ready_i  (abs_ready_i),
        .abs_o        (cmt1_abs),
        .out_valid_o  (cmt1_out_valid),
        .out_ready_i  (out_ready_i),
        .out_o        (cmt1_out),
        .error_o      (cmt1_error)
    );

    // FAULT
    // A failed check of the holding storage stays until the next abort or clear, which also
    // empties the storage, so an upset raises one fault only.

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) cores_fault_q <= 1'b0;
      else if (kill_q || clear) cores_fault_q <= 1'b0;
      else if (cores_error || cmt1_error) cores_fault_q <= 1'b1;
    end

    assign cores_fault = cores_fault_q;

    `CEL_ASSERT_DIS(Cmt1StreamOwner,
                    !(cmt1_abs_valid && (verify_abs_valid || sign_abs_valid)) &&
                    !(cmt1_out_valid && (verify_out_valid || sign_out_valid)),
                    kill_q)
    `CEL_ASSERT_DIS(SpongeToOneCore, $onehot0(shake_cmd_valid_o), abort_i)
  end

  // SHARED PORTS
  // The selects come from the sides' own flops, and abort_i only gates the valid bits.
  assign abs_valid_o = (verify_abs_valid || sign_abs_valid || cmt1_abs_valid) && !abort_i;
  assign abs_o = cmt1_abs_valid ? cmt1_abs : sign_abs_valid ? sign_abs : verify_abs;
  assign out_valid_o = (verify_out_valid || (sign_out_valid && !path_q) || cmt1_out_valid) &&
      !abort_i;
  assign out_o = cmt1_out_valid ? cmt1_out : sign_out_valid ? sign_out : verify_out;

  // RESULTS
  assign done_o = (verify_done || sign_done || cmt1_done) && !abort_i;
  assign equal_o = (verify_done && verify_equal) || (sign_done && sign_equal);
  assign equal_n_o = !(verify_done && !verify_equal_n) && !(sign_done && sign_equal);
  assign fault_o = verify_fault || sign_fault || cores_fault;

  // ASSERTIONS
  `CEL_ASSERT_DIS(PathSeedOnly, path_in_valid |-> (sign_out.nbytes == 4'd8), kill_q)
  // the Verify side takes the Sign side's dig_msg only while it is held under its check
  `CEL_ASSERT_DIS(
      OwnMsgHeld,
      (verify_valid && verify_ready && (queue_cmd.op == TR_EMIT_CHALL1_IN) && queue_cmd.to_path) |-> sign_dig_msg_valid,
      kill_q)
  `CEL_ASSERT(DoneOnce, $onehot0({verify_done, sign_done, cmt1_done}))
  `CEL_ASSERT_DIS(OneSideRuns, $onehot0({verify_valid, sign_valid, cmt1_valid}), kill_q)
  `CEL_ASSERT_DIS(SpongeOneOwner, !(verify_shake_valid && sign_shake_valid), kill_q)
  `CEL_ASSERT_DIS(
      StreamOneOwner,
      !(verify_abs_valid && sign_abs_valid) && !(verify_ff_valid && sign_ff_valid) && !(verify_out_valid && sign_out_valid),
      kill_q)
  `CEL_ASSERT_HANDSHAKE(ShakeCmdHold, shake_cmd_valid_o != '0,
                        (shake_cmd_valid_o & shake_cmd_ready_i) != '0, {
                        shake_cmd_o, shake_cmd_valid_o}, abort_i)
endmodule
