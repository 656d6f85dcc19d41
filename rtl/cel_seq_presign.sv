// Binding of the one parked presign to its slot, set and set generation.
module cel_seq_presign
  import cel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic park_i,  // a PRESIGN ends with OK
    input logic discard_i,
    input logic [SLOT_W-1:0] slot_i,
    input logic [SET_W-1:0] set_i,
    input logic [GEN_W-1:0] gen_i,
    input logic [PARAM_SETS-1:0] set_loaded_i,
    // binding seen at job start
    output logic match_o,
    output logic dropped_o,  // discarded on its own, with no job to clear memory
    output logic parity_error_o,
    output logic repaired_o,
    output logic valid_o,
    output logic [SLOT_W-1:0] slot_o,
    output logic [SET_W-1:0] set_o
);
  `include "cel_assert.svh"

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SET_W-1:0]  set;
    logic [GEN_W-1:0]  gen;
  } binding_t;

  // copies kept apart in synthesis
  (* keep *)
  logic     [2:0] valid_q;  // three copies
  logic           valid;
  (* keep *)
  binding_t       binding_q;
  (* keep *)
  logic           parity_q;
  (* keep *)
  binding_t       copy_q;
  (* keep *)
  logic           copy_parity_q;
  binding_t       binding;
  logic           first_bad;
  logic           copy_bad;
  logic           repair;
  logic           parity_bad;
  logic           set_gone;

  assign valid = (valid_q[0] & valid_q[1]) | (valid_q[0] & valid_q[2]) | (valid_q[1] & valid_q[2]);

  // CHECK AND REPAIR
  // The binding is held twice with a parity bit on each copy. One copy that
  // fails its parity is rewritten from the other. Both failing, or both
  // passing while they differ, cannot be resolved and discards the presign.
  assign first_bad = (^binding_q) != parity_q;
  assign copy_bad = (^copy_q) != copy_parity_q;
  assign binding = first_bad ? copy_q : binding_q;
  assign parity_bad = valid && ((first_bad && copy_bad) || (!first_bad && !copy_bad && (binding_q != copy_q)));
  assign repair = valid && !parity_bad && (first_bad || copy_bad);

  // a reload takes the set out of the loaded sets while it runs
  assign set_gone = valid && !set_loaded_i[binding.set];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      binding_q     <= '0;
      parity_q      <= 1'b0;
      copy_q        <= '0;
      copy_parity_q <= 1'b0;
    end else if (park_i) begin
      valid_q       <= '1;
      binding_q     <= '{slot: slot_i, set: set_i, gen: gen_i};
      parity_q      <= ^{slot_i, set_i, gen_i};
      copy_q        <= '{slot: slot_i, set: set_i, gen: gen_i};
      copy_parity_q <= ^{slot_i, set_i, gen_i};
    end else if (discard_i || set_gone || parity_bad) begin
      valid_q       <= '0;
      binding_q     <= '0;
      parity_q      <= 1'b0;
      copy_q        <= '0;
      copy_parity_q <= 1'b0;
    end else begin
      valid_q <= {3{valid}};
      if (repair) begin
        binding_q     <= binding;
        parity_q      <= ^binding;
        copy_q        <= binding;
        copy_parity_q <= ^binding;
      end
    end
  end

  assign match_o = valid && !parity_bad && (binding.slot == slot_i) && (binding.set == set_i) &&
      (binding.gen == gen_i);
  assign parity_error_o = parity_bad;
  assign dropped_o = set_gone || parity_bad;
  assign valid_o = valid && !parity_bad;
  assign slot_o = valid_o ? binding.slot : '0;
  assign set_o = valid_o ? binding.set : '0;
  // a copy of the binding or of the valid bit rewritten from the others
  assign repaired_o = repair || (valid && (valid_q != '1)) || (!valid && (valid_q != '0));

  `CEL_ASSERT(PresignParkAlone, park_i |-> !discard_i)
  `CEL_ASSERT_KNOWN(PresignValidKnown, valid_o)
endmodule
