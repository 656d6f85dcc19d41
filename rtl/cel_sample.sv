// Squeeze FIFOs, rejection samplers and the Fisher-Yates challenge sampler.
module cel_sample
  import cel_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    abort_i,
    input  set_cfg_t                cfg_i,
    // commands from cel_seq
    input  logic                    cmd_valid_i,
    output logic                    cmd_ready_o,
    input  sample_cmd_t             cmd_i,
    output logic                    done_o,
    // squeezed bytes from cel_shake
    input  logic                    fifo_p_valid_i,
    output logic                    fifo_p_ready_o,
    input  bs_beat_t                fifo_p_i,
    input  logic                    fifo_z_valid_i,
    output logic                    fifo_z_ready_o,
    input  bs_beat_t                fifo_z_i,
    input  logic                    fifo_c_valid_i,
    output logic                    fifo_c_ready_o,
    input  bs_beat_t                fifo_c_i,
    // sampled elements
    output logic                    fp_arith_valid_o,
    input  logic                    fp_arith_ready_i,
    output es_beat_t                fp_arith_o,
    output logic                    fp_mat_valid_o,
    input  logic                    fp_mat_ready_i,
    output es_beat_t                fp_mat_o,
    output logic                    fz_arith_valid_o,
    input  logic                    fz_arith_ready_i,
    output es_beat_t                fz_arith_o,
    output logic                    fz_mat_valid_o,
    input  logic                    fz_mat_ready_i,
    output es_beat_t                fz_mat_o,
    // chall2, valid from the SMP_CHALL2 done until the next SMP_CHALL2
    output logic        [MAX_T-1:0] chall2_o,
    output logic                    fault_o,
    // a queue, a bit buffer or a sampler's state failed its parity
    output logic                    parity_fault_o
);
  `include "cel_assert.svh"

  localparam int unsigned FIFO_DEPTH = 64;
  localparam int unsigned CMD_DEPTH = 2;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned CMD_W = $bits(sample_cmd_t);
  localparam int unsigned SAMPLERS = 3;
  localparam int unsigned PENDING_W = 4;

  // ---------------------------------------------------------------------------
  // RESET RELEASE
  // ---------------------------------------------------------------------------
  // Readies stay low in reset and in the first cycle after it.
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // COMMAND DISPATCH
  // ---------------------------------------------------------------------------
  logic to_p;
  logic to_z;
  logic to_c;
  logic cmd_illegal;
  logic cmd_fire;
  logic cmd_p_in_ready;
  logic cmd_z_in_ready;
  logic cmd_c_in_ready;
  logic cmd_fault_q;

  always_comb begin
    to_p = 1'b0;
    to_z = 1'b0;
    to_c = 1'b0;
    case (cmd_i.op)
      SMP_FP, SMP_FP_STAR: to_p = 1'b1;
      SMP_FZ: to_z = 1'b1;
      SMP_CHALL2: to_c = 1'b1;
      default: ;
    endcase
    if (!(cmd_i.dst inside {SDST_ARITH, SDST_MAT}) && !to_c) begin
      to_p = 1'b0;
      to_z = 1'b0;
    end
  end

  assign cmd_illegal = !(to_p || to_z || to_c);

  // An illegal command is taken and flagged as a fault, so the sequencer
  // never waits on it.
  always_comb begin
    cmd_ready_o = 1'b1;
    if (to_p) cmd_ready_o = cmd_p_in_ready;
    if (to_z) cmd_ready_o = cmd_z_in_ready;
    if (to_c) cmd_ready_o = cmd_c_in_ready;
    if (abort_i) cmd_ready_o = 1'b1;
    if (!live_q) cmd_ready_o = 1'b0;
  end

  assign cmd_fire = cmd_valid_i && cmd_ready_o && !abort_i;

  logic cmd_p_valid;
  logic cmd_p_ready;
  sample_cmd_t cmd_p;
  logic cmd_z_valid;
  logic cmd_z_ready;
  sample_cmd_t cmd_z;
  logic cmd_c_valid;
  logic cmd_c_ready;
  sample_cmd_t cmd_c;
  logic [$clog2(CMD_DEPTH+1)-1:0] cmd_p_level;
  logic [$clog2(CMD_DEPTH+1)-1:0] cmd_z_level;
  logic [$clog2(CMD_DEPTH+1)-1:0] cmd_c_level;
  logic [2*SAMPLERS-1:0] queue_error;  // command queues, then squeeze FIFOs

  cel_sample_queue #(
      .WIDTH  (CMD_W),
      .DEPTH  (CMD_DEPTH),
      .GROUP_W(16)
  ) u_cmd_p (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (cmd_fire && to_p),
      .in_ready_o (cmd_p_in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(cmd_p_valid),
      .out_ready_i(cmd_p_ready),
      .out_data_o (cmd_p),
      .level_o    (cmd_p_level),
      .error_o    (queue_error[0])
  );

  cel_sample_queue #(
      .WIDTH  (CMD_W),
      .DEPTH  (CMD_DEPTH),
      .GROUP_W(16)
  ) u_cmd_z (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (cmd_fire && to_z),
      .in_ready_o (cmd_z_in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(cmd_z_valid),
      .out_ready_i(cmd_z_ready),
      .out_data_o (cmd_z),
      .level_o    (cmd_z_level),
      .error_o    (queue_error[1])
  );

  cel_sample_queue #(
      .WIDTH  (CMD_W),
      .DEPTH  (CMD_DEPTH),
      .GROUP_W(16)
  ) u_cmd_c (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (cmd_fire && to_c),
      .in_ready_o (cmd_c_in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(cmd_c_valid),
      .out_ready_i(cmd_c_ready),
      .out_data_o (cmd_c),
      .level_o    (cmd_c_level),
      .error_o    (queue_error[2])
  );

  // ---------------------------------------------------------------------------
  // SQUEEZE FIFOS
  // ---------------------------------------------------------------------------
  logic p_in_ready;
  logic z_in_ready;
  logic c_in_ready;
  logic p_word_valid;
  logic p_word_ready;
  logic [WORD_W-1:0] p_word;
  logic p_word_last;
  logic z_word_valid;
  logic z_word_ready;
  logic [WORD_W-1:0] z_word;
  logic z_word_last;
  logic c_word_valid;
  logic c_word_ready;
  logic [WORD_W-1:0] c_word;
  logic c_word_last;

  cel_sample_fifo #(
      .DEPTH (FIFO_DEPTH),
      .WORD_W(WORD_W)
  ) u_fifo_p (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (fifo_p_valid_i && fifo_p_ready_o),
      .in_ready_o (p_in_ready),
      .in_i       (fifo_p_i),
      .out_valid_o(p_word_valid),
      .out_ready_i(p_word_ready),
      .out_data_o (p_word),
      .out_last_o (p_word_last),
      .error_o    (queue_error[3])
  );

  cel_sample_fifo #(
      .DEPTH (FIFO_DEPTH),
      .WORD_W(WORD_W)
  ) u_fifo_z (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (fifo_z_valid_i && fifo_z_ready_o),
      .in_ready_o (z_in_ready),
      .in_i       (fifo_z_i),
      .out_valid_o(z_word_valid),
      .out_ready_i(z_word_ready),
      .out_data_o (z_word),
      .out_last_o (z_word_last),
      .error_o    (queue_error[4])
  );

  cel_sample_fifo #(
      .DEPTH (FIFO_DEPTH),
      .WORD_W(WORD_W)
  ) u_fifo_c (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (fifo_c_valid_i && fifo_c_ready_o),
      .in_ready_o (c_in_ready),
      .in_i       (fifo_c_i),
      .out_valid_o(c_word_valid),
      .out_ready_i(c_word_ready),
      .out_data_o (c_word),
      .out_last_o (c_word_last),
      .error_o    (queue_error[5])
  );

  // abort drops whatever the producer still sends
  assign fifo_p_ready_o = live_q && (p_in_ready || abort_i);
  assign fifo_z_ready_o = live_q && (z_in_ready || abort_i);
  assign fifo_c_ready_o = live_q && (c_in_ready || abort_i);

  // ---------------------------------------------------------------------------
  // SAMPLERS
  // ---------------------------------------------------------------------------
  logic p_out_valid;
  logic p_out_ready;
  es_beat_t p_out;
  sample_dst_e p_out_dst;
  logic z_out_valid;
  logic z_out_ready;
  es_beat_t z_out;
  sample_dst_e z_out_dst;
  logic [SAMPLERS-1:0] sampler_done;
  logic [SAMPLERS-1:0] sampler_fault;
  logic [SAMPLERS-1:0] sampler_parity;

  cel_sample_reject #(
      .WORD_W(WORD_W)
  ) u_sampler_p (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .cmd_valid_i   (cmd_p_valid),
      .cmd_ready_o   (cmd_p_ready),
      .cmd_i         (cmd_p),
      .width_i       (cfg_i.width_p),
      .modulus_i     (cfg_i.desc.p),
      .word_valid_i  (p_word_valid),
      .word_ready_o  (p_word_ready),
      .word_i        (p_word),
      .word_last_i   (p_word_last),
      .out_valid_o   (p_out_valid),
      .out_ready_i   (p_out_ready),
      .out_o         (p_out),
      .out_dst_o     (p_out_dst),
      .done_o        (sampler_done[0]),
      .fault_o       (sampler_fault[0]),
      .parity_error_o(sampler_parity[0])
  );

  cel_sample_reject #(
      .WORD_W(WORD_W)
  ) u_sampler_z (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .cmd_valid_i   (cmd_z_valid),
      .cmd_ready_o   (cmd_z_ready),
      .cmd_i         (cmd_z),
      .width_i       (cfg_i.width_z),
      .modulus_i     (cfg_i.desc.z),
      .word_valid_i  (z_word_valid),
      .word_ready_o  (z_word_ready),
      .word_i        (z_word),
      .word_last_i   (z_word_last),
      .out_valid_o   (z_out_valid),
      .out_ready_i   (z_out_ready),
      .out_o         (z_out),
      .out_dst_o     (z_out_dst),
      .done_o        (sampler_done[1]),
      .fault_o       (sampler_fault[1]),
      .parity_error_o(sampler_parity[1])
  );

  cel_sample_chall2 #(
      .WORD_W(WORD_W)
  ) u_sampler_c (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .cmd_valid_i   (cmd_c_valid),
      .cmd_ready_o   (cmd_c_ready),
      .cmd_i         (cmd_c),
      .t_i           (cfg_i.desc.t),
      .w_i           (cfg_i.desc.w),
      .word_valid_i  (c_word_valid),
      .word_ready_o  (c_word_ready),
      .word_i        (c_word),
      .word_last_i   (c_word_last),
      .chall2_o      (chall2_o),
      .done_o        (sampler_done[2]),
      .fault_o       (sampler_fault[2]),
      .parity_error_o(sampler_parity[2])
  );

  // ---------------------------------------------------------------------------
  // OUTPUT ROUTING
  // ---------------------------------------------------------------------------
  assign fp_arith_valid_o = p_out_valid && (p_out_dst == SDST_ARITH) && !abort_i;
  assign fp_mat_valid_o = p_out_valid && (p_out_dst == SDST_MAT) && !abort_i;
  assign fp_arith_o = p_out;
  assign fp_mat_o = p_out;
  assign p_out_ready = (p_out_dst == SDST_ARITH) ? fp_arith_ready_i : fp_mat_ready_i;

  assign fz_arith_valid_o = z_out_valid && (z_out_dst == SDST_ARITH) && !abort_i;
  assign fz_mat_valid_o = z_out_valid && (z_out_dst == SDST_MAT) && !abort_i;
  assign fz_arith_o = z_out;
  assign fz_mat_o = z_out;
  assign z_out_ready = (z_out_dst == SDST_ARITH) ? fz_arith_ready_i : fz_mat_ready_i;

  // ---------------------------------------------------------------------------
  // DONE MERGE AND FAULT
  // ---------------------------------------------------------------------------
  // Completions that meet in one cycle are counted and reported one per cycle.
  logic [PENDING_W-1:0] pending_q;
  logic [PENDING_W-1:0] pending_total;
  logic done_q;

  assign pending_total = pending_q + PENDING_W'(sampler_done[0]) +
                         PENDING_W'(sampler_done[1]) + PENDING_W'(sampler_done[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      done_q <= 1'b0;
      cmd_fault_q <= 1'b0;
      fault_o <= 1'b0;
      parity_fault_o <= 1'b0;
    end else if (abort_i) begin
      pending_q <= '0;
      done_q <= 1'b0;
      cmd_fault_q <= 1'b0;
      fault_o <= 1'b0;
      parity_fault_o <= 1'b0;
    end else begin
      done_q <= (pending_total != '0);
      pending_q <= pending_total - PENDING_W'(pending_total != '0);
      if (cmd_fire && cmd_illegal) cmd_fault_q <= 1'b1;
      fault_o <= cmd_fault_q || (sampler_fault != '0);
      if ((queue_error != '0) || (sampler_parity != '0)) parity_fault_o <= 1'b1;
    end
  end

  assign done_o = done_q;

  // queue levels and most of the set configuration are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, cmd_p_level, cmd_z_level, cmd_c_level};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `CEL_ASSERT_HANDSHAKE(SampleCmdHold, cmd_valid_i, cmd_ready_o, cmd_i, abort_i)
  `CEL_ASSERT_HANDSHAKE(SampleFifoPHold, fifo_p_valid_i, fifo_p_ready_o, fifo_p_i, abort_i)
  `CEL_ASSERT_HANDSHAKE(SampleFifoZHold, fifo_z_valid_i, fifo_z_ready_o, fifo_z_i, abort_i)
  `CEL_ASSERT_HANDSHAKE(SampleFifoCHold, fifo_c_valid_i, fifo_c_ready_o, fifo_c_i, abort_i)
  `CEL_ASSERT_HANDSHAKE(SampleFpArithHold, fp_arith_valid_o, fp_arith_ready_i, fp_arith_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(SampleFpMatHold, fp_mat_valid_o, fp_mat_ready_i, fp_mat_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(SampleFzArithHold, fz_arith_valid_o, fz_arith_ready_i, fz_arith_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(SampleFzMatHold, fz_mat_valid_o, fz_mat_ready_i, fz_mat_o, abort_i)
  `CEL_ASSERT(SampleFifoBeatBytes,
              fifo_p_valid_i |-> (fifo_p_i.nbytes != '0) && (fifo_p_i.nbytes <= 4'd8))
  `CEL_ASSERT(SamplePendingRange, pending_total < PENDING_W'(2 ** PENDING_W - 1))
  `CEL_ASSERT(SampleFaultSticky, fault_o && !abort_i |=> fault_o)
  `CEL_ASSERT(SampleParitySticky, parity_fault_o && !abort_i |=> parity_fault_o)
  `CEL_ASSERT_KNOWN(SampleDoneKnown, done_o)
  `CEL_ASSERT_KNOWN(SampleFaultKnown, {fault_o, parity_fault_o})
  `CEL_ASSERT_KNOWN(SampleCmdReadyKnown, cmd_ready_o)
  `CEL_COVER(SampleDoneQueued, (sampler_done[0] + sampler_done[1] + sampler_done[2]) >= 2'd2)
  `CEL_COVER(SampleIllegalCmd, cmd_fire && cmd_illegal)
endmodule
