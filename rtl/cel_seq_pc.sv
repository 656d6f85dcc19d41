// Microcode program counter as coded base-15 digits, with the fetched word registered beside it.
module cel_seq_pc
  import cel_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic taken_i,
    input logic load_i,  // wins over advance_i
    input pc_digits_t load_digits_i,
    input logic [UADDR_W-1:0] load_addr_i,  // the same address, linear
    output uword_t word_o,
    output logic fetch_o,  // no word this cycle, the ROM is read after a load
    output logic illegal_o
);
  `include "cel_assert.svh"

  logic [PC_LEVELS-1:0][D3_W-1:0] pc_q;
  logic [PC_LEVELS-1:0][D3_W-1:0] pc_d;
  (* keep *)
  logic [UADDR_W-1:0] uaddr_q;
  logic [UADDR_W-1:0] uaddr_d;
  logic [UADDR_W-1:0] uaddr_next;
  (* keep *)
  logic uaddr_parity_q;
  logic uaddr_parity_d;
  logic [PC_LEVELS-1:0] digit_illegal;
  logic [PC_LEVELS-1:0][PC_DIGIT_W-1:0] digit;
  pc_digits_t next_digits;
  (* keep *)
  uword_t word_q;
  uword_t word_d;
  (* keep *)
  logic word_parity_q;
  logic word_parity_d;
  logic fetch_q;
  logic [UADDR_W-1:0] target_addr;
  uword_t next_word;
  uword_t target_word;

  // unused-address word, parked in the register by a load and at reset
  function automatic uword_t trap_word();
    uword_t w;
    w = '0;
    w.kind = UOP_TRAP;
    return w;
  endfunction

  // DIGIT DECODE
  function automatic logic [PC_DIGIT_W-1:0] digit_value(input logic [D3_W-1:0] code);
    logic [PC_DIGIT_W-1:0] value;
    value = '0;
    for (int unsigned i = 1; i <= PC_DIGITS; i++) begin
      if (code == D3_CODE[i]) value = PC_DIGIT_W'(i - 1);
    end
    return value;
  endfunction

  function automatic logic [UADDR_W-1:0] linear(input pc_digits_t digits);
    return UADDR_W'(digits[2*PC_DIGIT_W+:PC_DIGIT_W]) * UADDR_W'(PC_DIGITS * PC_DIGITS) +
        UADDR_W'(digits[PC_DIGIT_W+:PC_DIGIT_W]) * UADDR_W'(PC_DIGITS) +
        UADDR_W'(digits[0+:PC_DIGIT_W]);
  endfunction

  function automatic logic [PC_LEVELS-1:0][D3_W-1:0] pc_code(input pc_digits_t digits);
    logic [PC_LEVELS-1:0][D3_W-1:0] code;
    for (int unsigned l = 0; l < PC_LEVELS; l++) begin
      code[l] = D3_CODE[PC_DIGIT_W'(digits[l*PC_DIGIT_W+:PC_DIGIT_W]+1'b1)];
    end
    return code;
  endfunction

  for (genvar l = 0; l < PC_LEVELS; l++) begin : g_digit
    cel_d3_check u_check (
        .state_i  (pc_q[l]),
        .illegal_o(digit_illegal[l])
    );
    assign digit[l] = digit_value(pc_q[l]);
  end

  // ---------------------------------------------------------------------------
  // FETCH
  // ---------------------------------------------------------------------------
  // The word is registered. Two ROM copies read the next word and the branch
  // target from registers while the current word is decoded, so the ROM is
  // off the path into the address and the word. A load leaves one cycle
  // without a word, in which the target copy reads the new address. The load
  // parks a trap word in the register, so a flipped fetch flag cannot run the
  // word of the previous program.
  assign target_addr = fetch_q ? uaddr_q : word_q.target_addr;
  assign uaddr_next  = uaddr_q + 1'b1;

  cel_seq_rom #(
      .PATHS(PATHS)
  ) u_rom_next (
      .addr_i(uaddr_next),
      .word_o(next_word)
  );

  cel_seq_rom #(
      .PATHS(PATHS)
  ) u_rom_target (
      .addr_i(target_addr),
      .word_o(target_word)
  );

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // The linear address and the word carry a parity each, checked in every
  // cycle, so a flipped bit stops the job before the word runs. The two
  // address copies are also compared in full. That compare is registered, and
  // it still comes before the word fetched from the compared address runs.
  logic mismatch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mismatch_q <= 1'b0;
    else if (load_i) mismatch_q <= 1'b0;  // a load rewrites both copies
    else mismatch_q <= (linear({digit[2], digit[1], digit[0]}) != uaddr_q);
  end

  assign illegal_o = (|digit_illegal) || ((^uaddr_q) != uaddr_parity_q) || mismatch_q ||
      (!fetch_q && ((^word_q) != word_parity_q));
  assign word_o = word_q;
  assign fetch_o = fetch_q;

  // NEXT ADDRESS
  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int unsigned l = 0; l < PC_LEVELS; l++) begin
      if (carry && (digit[l] == PC_DIGIT_W'(PC_DIGITS - 1))) begin
        next_digits[l*PC_DIGIT_W+:PC_DIGIT_W] = '0;
      end else begin
        next_digits[l*PC_DIGIT_W+:PC_DIGIT_W] = digit[l] + PC_DIGIT_W'(carry);
        carry = 1'b0;
      end
    end
  end

  // The entry address comes in linear beside its digits, and each parity is
  // taken before the select, to keep the digit decode and the parity trees off
  // the paths into uaddr_q and word_q.
  always_comb begin
    pc_d = pc_q;
    uaddr_d = uaddr_q;
    uaddr_parity_d = uaddr_parity_q;
    word_d = word_q;
    word_parity_d = word_parity_q;
    if (load_i) begin
      pc_d = pc_code(load_digits_i);
      uaddr_d = load_addr_i;
      uaddr_parity_d = ^load_addr_i;
      word_d = trap_word();
      word_parity_d = ^trap_word();
    end else if (fetch_q) begin
      word_d = target_word;
      word_parity_d = ^target_word;
    end else if (advance_i) begin
      pc_d = taken_i ? pc_code(word_q.target) : pc_code(next_digits);
      uaddr_d = taken_i ? word_q.target_addr : uaddr_next;
      uaddr_parity_d = taken_i ? (^word_q.target_addr) : (^uaddr_next);
      word_d = taken_i ? target_word : next_word;
      word_parity_d = taken_i ? (^target_word) : (^next_word);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= pc_code(pc_digits(ENTRY_CLEAN));
      uaddr_q <= UADDR_W'(ENTRY_CLEAN);
      uaddr_parity_q <= ^(UADDR_W'(ENTRY_CLEAN));
      word_q <= trap_word();
      word_parity_q <= ^trap_word();
      fetch_q <= 1'b1;
    end else begin
      pc_q <= pc_d;
      uaddr_q <= uaddr_d;
      uaddr_parity_q <= uaddr_parity_d;
      word_q <= word_d;
      word_parity_q <= word_parity_d;
      fetch_q <= load_i;
    end
  end

  `CEL_ASSERT(PcLoadKnown, load_i |-> !$isunknown(load_digits_i))
  `CEL_ASSERT(PcLoadAgrees, load_i |-> (load_addr_i == linear(load_digits_i)))
  `CEL_ASSERT(PcNoAdvanceInFetch, fetch_q |-> !advance_i)
  `CEL_ASSERT_KNOWN(PcKnown, pc_q)
endmodule
