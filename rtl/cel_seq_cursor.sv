// Signature write cursor of the sequencer, with its parity and the written flag.
module cel_seq_cursor
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      restart_i,      // idle, or entering the clean-up
    input  logic                      step_i,         // a cursor micro-instruction runs
    input  val_e                      len_i,
    input  logic                      restart_at_i,   // restart at len_i instead of advancing
    input  job_const_t                job_const_i,
    input  set_cfg_t                  cfg_i,
    input  logic                      start_i,
    input  logic                      write_issue_i,
    output logic       [CURSOR_W-1:0] cursor_o,
    output logic       [         1:0] moved_o,
    output logic                      tail_empty_o,
    output logic                      written_o,
    output logic                      parity_error_o
);

  `include "cel_assert.svh"

  logic [CURSOR_W-1:0] cursor_q;
  logic [CURSOR_W-1:0] cursor_d;
  (* keep *)
  logic                cursor_parity_q;
  logic                cursor_parity_d;
  logic [         1:0] cursor_moved_q;  // the issue stage sees an old cursor
  logic [         1:0] cursor_moved_d;
  (* keep *)
  logic                cursor_moved_parity_q;
  // copies kept apart in synthesis
  (* keep *)
  logic [         1:0] tail_empty_q;  // cursor at sig_bytes, with a complement copy
  (* keep *)
  logic [         2:0] written_q;  // a signature write was issued, three copies
  logic                written;

  assign written = (written_q[0] & written_q[1]) | (written_q[0] & written_q[2]) |
      (written_q[1] & written_q[2]);

  // cursor steps
  // The sums are registered a cycle ahead with their own parity, so the
  // micro-instruction only selects one; a cursor step waits a cycle after a
  // move. A flipped sum bit then shows as a cursor parity error.
  logic [CURSOR_W-1:0] cursor_lb3_q;
  logic [CURSOR_W-1:0] cursor_lb3_d;
  (* keep *)
  logic                cursor_lb3_parity_q;
  logic [CURSOR_W-1:0] cursor_resp_q;
  logic [CURSOR_W-1:0] cursor_resp_d;
  (* keep *)
  logic                cursor_resp_parity_q;
  logic [CURSOR_W-1:0] cursor_value;
  logic [CURSOR_W-1:0] cursor_step;
  logic                cursor_step_parity;

  assign cursor_lb3_d  = cursor_q + CURSOR_W'(job_const_i.lb3);
  assign cursor_resp_d = cursor_q + CURSOR_W'(cfg_i.resp_bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_lb3_q         <= '0;
      cursor_lb3_parity_q  <= 1'b0;
      cursor_resp_q        <= '0;
      cursor_resp_parity_q <= 1'b0;
    end else begin
      cursor_lb3_q         <= cursor_lb3_d;
      cursor_lb3_parity_q  <= ^cursor_lb3_d;
      cursor_resp_q        <= cursor_resp_d;
      cursor_resp_parity_q <= ^cursor_resp_d;
    end
  end

  always_comb begin
    unique case (len_i)
      VAL_LB3:        cursor_value = CURSOR_W'(job_const_i.lb3);
      VAL_LB6:        cursor_value = CURSOR_W'(job_const_i.lb6);
      VAL_RESP_BYTES: cursor_value = CURSOR_W'(cfg_i.resp_bytes);
      default:        cursor_value = '0;
    endcase
  end

  always_comb begin
    cursor_step = cursor_q;
    cursor_step_parity = cursor_parity_q;
    if (restart_at_i) begin
      cursor_step = cursor_value;
      cursor_step_parity = ^cursor_value;
    end else if (len_i == VAL_LB3) begin
      cursor_step = cursor_lb3_q;
      cursor_step_parity = cursor_lb3_parity_q;
    end else if (len_i == VAL_RESP_BYTES) begin
      cursor_step = cursor_resp_q;
      cursor_step_parity = cursor_resp_parity_q;
    end
  end

  always_comb begin
    cursor_d = cursor_q;
    cursor_parity_d = cursor_parity_q;
    if (step_i && !cursor_moved_q[0]) begin
      cursor_d = cursor_step;
      cursor_parity_d = cursor_step_parity;
    end
  end

  // A cleared moved flag would let a read or write take a stale cursor
  // address, so the flags carry a parity that the run checks every cycle.
  assign cursor_moved_d = {
    cursor_moved_q[0], restart_i ? (cursor_q != '0) : (cursor_d != cursor_q)
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q              <= '0;
      cursor_parity_q       <= 1'b0;
      cursor_moved_q        <= '0;
      cursor_moved_parity_q <= 1'b0;
      tail_empty_q          <= 2'b10;
      written_q             <= '0;
    end else begin
      if (restart_i) begin
        cursor_q <= '0;
        cursor_parity_q <= 1'b0;
        tail_empty_q <= (cfg_i.sig_bytes == '0) ? 2'b01 : 2'b10;
      end else begin
        cursor_q <= cursor_d;
        cursor_parity_q <= cursor_parity_d;
        tail_empty_q <= (LEN_W'(cursor_d) == cfg_i.sig_bytes) ? 2'b01 : 2'b10;
      end
      cursor_moved_q <= cursor_moved_d;
      cursor_moved_parity_q <= ^cursor_moved_d;
      if (start_i) written_q <= '0;
      else if (write_issue_i) written_q <= '1;
      else written_q <= {3{written}};
    end
  end

  assign cursor_o = cursor_q;
  assign moved_o = cursor_moved_q;
  assign tail_empty_o = tail_empty_q[0];
  assign written_o = written;
  assign parity_error_o = ((^cursor_q) != cursor_parity_q) || (tail_empty_q[0] == tail_empty_q[1]) ||
      ((^cursor_moved_q) != cursor_moved_parity_q);

  `CEL_ASSERT_KNOWN(SeqCursorKnown, cursor_q)
endmodule
