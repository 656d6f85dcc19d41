// cmt_1 registers of the cores with two paths: TR_LOAD, TR_CAPTURE and TR_EMIT of TREG_CMT1.
module cel_tree_cmt1
  import cel_pkg::*;
  import cel_tree_pkg::*;
#(
    parameter int unsigned PATHS = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             abort_i,
    input  logic             clear_i,
    input  logic       [5:0] lb_i,
    // TREG_CMT1 commands of either side, in order
    input  logic             cmd_valid_i,
    output logic             cmd_ready_o,
    input  tree_op_e         cmd_op_i,
    input  tree_side_e       cmd_side_i,
    input  tree_reg_e        cmd_reg_i,
    input  logic             cmd_core_i,
    input  logic             cmd_to_pack_i,
    output logic             idle_o,
    output logic             done_o,
    // byte streams in
    input  logic             pack_valid_i,
    output logic             pack_ready_o,
    input  bs_beat_t         pack_i,
    input  logic             rng_valid_i,
    output logic             rng_ready_o,
    input  bs_beat_t         rng_i,
    input  logic             sqz_valid_i,
    output logic             sqz_ready_o,
    input  bs_beat_t         sqz_i,
    // byte streams out
    output logic             abs_valid_o,
    input  logic             abs_ready_i,
    output bs_beat_t         abs_o,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output bs_beat_t         out_o,
    output logic             error_o
);
  `include "cel_assert.svh"

  localparam int unsigned WORDS = DIGEST_W / WORD_W;

  typedef enum logic [1:0] {
    S_IDLE,
    S_RECV,
    S_EMIT,
    S_FINISH
  } state_e;

  // where received bytes come from
  typedef enum logic [1:0] {
    SRC_PACK,
    SRC_RNG,
    SRC_SQZ
  } source_e;

  // STATE
  state_e state_q;
  source_e source_q;
  logic core_q;
  logic to_pack_q;
  logic [WCNT_W-1:0] word_q;
  logic [WCNT_W-1:0] dig_words;
  logic last_word;

  assign dig_words = WCNT_W'(lb_i >> 2);
  assign last_word = (word_q + 1'b1 == dig_words);

  // COMMAND ACCEPT
  logic accept;

  assign cmd_ready_o = (state_q == S_IDLE) && !abort_i;
  assign idle_o = (state_q == S_IDLE);
  assign accept = cmd_valid_i && cmd_ready_o;

  // STREAMS
  logic receiving;
  logic rx_valid;
  logic [WORD_W-1:0] rx_data;
  logic rx_fire;
  logic emitting;
  logic emit_fire;
  bs_beat_t beat;

  logic [PATHS-1:0][WORDS-1:0][WORD_W-1:0] reg_q;
  logic [PATHS-1:0][WORDS-1:0] reg_parity_q;

  assign receiving = (state_q == S_RECV);

  always_comb begin
    unique case (source_q)
      SRC_PACK: begin
        rx_valid = pack_valid_i;
        rx_data  = pack_i.data;
      end
      SRC_RNG: begin
        rx_valid = rng_valid_i;
        rx_data  = rng_i.data;
      end
      default: begin
        rx_valid = sqz_valid_i;
        rx_data  = sqz_i.data;
      end
    endcase
  end

  assign pack_ready_o = abort_i || (receiving && (source_q == SRC_PACK));
  assign rng_ready_o = abort_i || (receiving && (source_q == SRC_RNG));
  assign sqz_ready_o = abort_i || (receiving && (source_q == SRC_SQZ));
  assign rx_fire = receiving && rx_valid && !abort_i;

  assign emitting = (state_q == S_EMIT);
  assign emit_fire = emitting && (to_pack_q ? out_ready_i : abs_ready_i) && !abort_i;

  always_comb begin
    beat = '0;
    beat.data = reg_q[core_q][word_q[2:0]];
    beat.nbytes = 4'd8;
    beat.last = last_word;
  end

  assign abs_valid_o = emitting && !to_pack_q && !abort_i;
  assign out_valid_o = emitting && to_pack_q && !abort_i;
  assign abs_o = beat;
  assign out_o = beat;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      source_q <= SRC_PACK;
      core_q <= 1'b0;
      to_pack_q <= 1'b0;
      word_q <= '0;
    end else if (abort_i) begin
      state_q <= S_IDLE;
      word_q  <= '0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          word_q <= '0;
          if (accept) begin
            core_q <= cmd_core_i;
            to_pack_q <= cmd_to_pack_i;
            unique case (cmd_op_i)
              TR_LOAD: begin
                state_q  <= S_RECV;
                source_q <= (cmd_side_i == TSIDE_VERIFY) ? SRC_PACK : SRC_RNG;
              end
              TR_CAPTURE: begin
                state_q  <= S_RECV;
                source_q <= SRC_SQZ;
              end
              TR_EMIT: state_q <= S_EMIT;
              default: state_q <= S_FINISH;
            endcase
          end
        end
        S_RECV: begin
          if (rx_fire) begin
            word_q <= word_q + 1'b1;
            if (last_word) begin
              word_q  <= '0;
              state_q <= S_FINISH;
            end
          end
        end
        S_EMIT: begin
          if (emit_fire) begin
            word_q <= word_q + 1'b1;
            if (last_word) begin
              word_q  <= '0;
              state_q <= S_FINISH;
            end
          end
        end
        S_FINISH: state_q <= S_IDLE;
        default:  state_q <= S_IDLE;
      endcase
    end
  end

  // REGISTERS
  // Each word carries its own parity from the cycle it is written. A register holds data from
  // its last word until the next load, capture, clear or abort, and its valid bit is held with
  // its complement.
  logic [PATHS-1:0] valid_q;
  (* keep *)logic [PATHS-1:0] valid_n_q;  // complement of valid_q
  logic [PATHS-1:0] valid_d;

  always_comb begin
    valid_d = valid_q;
    if (abort_i || clear_i) begin
      valid_d = '0;
    end else begin
      if (accept && (cmd_op_i inside {TR_LOAD, TR_CAPTURE})) valid_d[cmd_core_i] = 1'b0;
      if (rx_fire && last_word) valid_d[core_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      valid_n_q <= '1;
    end else begin
      valid_q   <= valid_d;
      valid_n_q <= ~valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (abort_i || clear_i) begin
      reg_q <= '0;
      reg_parity_q <= '0;
    end else if (rx_fire) begin
      reg_q[core_q][word_q[2:0]] <= rx_data;
      reg_parity_q[core_q][word_q[2:0]] <= ^rx_data;
    end
  end

  // CHECKS
  logic [PATHS-1:0] core_bad;

  always_comb begin
    for (int unsigned c = 0; c < PATHS; c++) begin
      core_bad[c] = (valid_q[c] == valid_n_q[c]);
      for (int unsigned w = 0; w < WORDS; w++) begin
        if (valid_q[c] && (WCNT_W'(w) < dig_words) && ((^reg_q[c][w]) != reg_parity_q[c][w])) begin
          core_bad[c] = 1'b1;
        end
      end
    end
  end

  assign error_o = (core_bad != '0);

  // OUTPUTS
  assign done_o  = (state_q == S_FINISH);

  // ASSERTIONS
  `CEL_ASSERT_HANDSHAKE(Cmt1AbsHold, abs_valid_o, abs_ready_i, abs_o, abort_i)
  `CEL_ASSERT_HANDSHAKE(Cmt1OutHold, out_valid_o, out_ready_i, out_o, abort_i)
  `CEL_ASSERT_DIS(Cmt1OnlyCmt1, accept |-> (cmd_reg_i == TREG_CMT1), abort_i)
  `CEL_ASSERT_DIS(
      Cmt1FullBeats,
      rx_fire |-> ((source_q == SRC_PACK) ? pack_i.nbytes : (source_q == SRC_RNG) ? rng_i.nbytes : sqz_i.nbytes) == 4'd8,
      abort_i)
  `CEL_ASSERT_DIS(Cmt1SqzLastOnFinal,
                  (rx_fire && (source_q == SRC_SQZ)) |-> (sqz_i.last == last_word), abort_i)
  `CEL_ASSERT_DIS(Cmt1RngLastOnFinal,
                  (rx_fire && (source_q == SRC_RNG)) |-> (rng_i.last == last_word), abort_i)
  `CEL_ASSERT_DIS(Cmt1PackLastOnFinal,
                  (rx_fire && (source_q == SRC_PACK)) |-> (pack_i.last == last_word), abort_i)
endmodule
