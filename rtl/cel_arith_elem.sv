// Two-element pipeline for g^x lookups, modular products and the response sum.
module cel_arith_elem
  import cel_pkg::*;
  import cel_arith_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    kill_i,
    input  logic       [SET_W-1:0]                  set_i,
    input  red_const_t                              const_i,
    // pair of elements: result = (g^x b + add) mod p
    input  logic                                    valid_i,
    input  logic       [  N_W-1:0]                  index_i,
    input  logic       [      1:0]                  elem_valid_i,
    input  logic       [      1:0]                  dest_i,
    input  elem_t      [      1:0]                  x_i,
    input  elem_t      [      1:0]                  b_i,
    input  elem_t      [      1:0]                  add_i,
    // g^x table copies, one per element
    output logic       [      1:0]                  tab_re_o,
    output logic       [      1:0][GTAB_ADDR_W-1:0] tab_addr_o,
    input  logic       [      1:0][GTAB_WORD_W-1:0] tab_word_i,
    // results, two per cycle
    output logic                                    valid_o,
    output logic       [  N_W-1:0]                  index_o,
    output logic       [      1:0]                  elem_valid_o,
    output logic       [      1:0]                  dest_o,
    output elem_t      [      1:0]                  result_o,
    output logic                                    sec_o,
    output logic                                    ded_o
);
  `include "cel_assert.svh"

  typedef struct packed {
    logic valid;
    logic [N_W-1:0] index;
    logic [1:0] elem_valid;
    logic [1:0] dest;
    elem_t [1:0] b;
    elem_t [1:0] add;
  } elem_meta_t;

  localparam int unsigned TAG0_W = N_W + 2 + 2 + ELEM_W;

  elem_meta_t meta1_q, meta2_q, meta3_q, meta4_q;
  logic [1:0][GTAB_WORD_W-1:0] word_q;
  elem_t [1:0] power, power_q;
  logic [1:0] single, double;
  logic [1:0][PROD_W-1:0] prod_q;
  logic [1:0] red_valid;
  elem_t [1:0] red_value;
  logic [TAG0_W-1:0] tag0;
  logic [ELEM_W-1:0] tag1;
  logic [1:0][ELEM_W:0] sum;
  logic out_valid_q;
  logic [N_W-1:0] out_index_q;
  logic [1:0] out_elem_valid_q;
  logic [1:0] out_dest_q;
  elem_t [1:0] out_result_q;
  logic sec_q, ded_q;
  logic [N_W-1:0] out_index_d;
  logic [1:0] out_elem_valid_d;
  logic [1:0] out_dest_d;
  elem_t add0_d, add1_d;

  // LOOKUP
  for (genvar e = 0; e < 2; e++) begin : g_lookup
    assign tab_re_o[e]   = valid_i && elem_valid_i[e] && !kill_i;
    assign tab_addr_o[e] = {set_i, x_i[e]};

    cel_secded_dec #(
        .DATA_W(ELEM_W)
    ) u_dec (
        .data_i  (word_q[e][ELEM_W-1:0]),
        .check_i (word_q[e][GTAB_WORD_W-1:ELEM_W]),
        .data_o  (power[e]),
        .single_o(single[e]),
        .double_o(double[e])
    );
  end

  // CONTROL PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta1_q <= '0;
      meta2_q <= '0;
      meta3_q <= '0;
      meta4_q <= '0;
      sec_q <= 1'b0;
      ded_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      meta1_q.valid <= valid_i && !kill_i;
      meta2_q.valid <= meta1_q.valid && !kill_i;
      meta3_q.valid <= meta2_q.valid && !kill_i;
      meta4_q.valid <= meta3_q.valid && !kill_i;
      sec_q <= meta2_q.valid && |(meta2_q.elem_valid & single);
      ded_q <= meta2_q.valid && |(meta2_q.elem_valid & double);
      out_valid_q <= red_valid[0] && !kill_i;
      if (valid_i) begin
        meta1_q.index <= index_i;
        meta1_q.elem_valid <= elem_valid_i;
        meta1_q.dest <= dest_i;
        meta1_q.b <= b_i;
        meta1_q.add <= add_i;
      end
      if (meta1_q.valid) begin
        meta2_q.index <= meta1_q.index;
        meta2_q.elem_valid <= meta1_q.elem_valid;
        meta2_q.dest <= meta1_q.dest;
        meta2_q.b <= meta1_q.b;
        meta2_q.add <= meta1_q.add;
      end
      if (meta2_q.valid) begin
        meta3_q.index <= meta2_q.index;
        meta3_q.elem_valid <= meta2_q.elem_valid;
        meta3_q.dest <= meta2_q.dest;
        meta3_q.b <= meta2_q.b;
        meta3_q.add <= meta2_q.add;
      end
      if (meta3_q.valid) begin
        meta4_q.index <= meta3_q.index;
        meta4_q.elem_valid <= meta3_q.elem_valid;
        meta4_q.dest <= meta3_q.dest;
        meta4_q.b <= meta3_q.b;
        meta4_q.add <= meta3_q.add;
      end
    end
  end

  // MACRO OUTPUT REGISTER, DECODE, PRODUCT
  always_ff @(posedge clk_i) begin
    if (meta1_q.valid) word_q <= tab_word_i;
    if (meta2_q.valid) power_q <= power;
    for (int unsigned e = 0; e < 2; e++) begin
      if (meta3_q.valid) prod_q[e] <= meta3_q.elem_valid[e] ? power_q[e] * meta3_q.b[e] : '0;
    end
  end

  // REDUCTION
  assign tag0 = {meta4_q.index, meta4_q.elem_valid, meta4_q.dest, meta4_q.add[0]};
  assign tag1 = meta4_q.add[1];

  cel_arith_barrett #(
      .TAG_W(TAG0_W)
  ) u_reduce0 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (meta4_q.valid),
      .value_i  (RED_IN_W'(prod_q[0])),
      .modulus_i(const_i.p),
      .mu_i     (const_i.mu_p),
      .tag_i    (tag0),
      .valid_o  (red_valid[0]),
      .value_o  (red_value[0]),
      .tag_o    ({out_index_d, out_elem_valid_d, out_dest_d, add0_d})
  );

  cel_arith_barrett #(
      .TAG_W(ELEM_W)
  ) u_reduce1 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (meta4_q.valid),
      .value_i  (RED_IN_W'(prod_q[1])),
      .modulus_i(const_i.p),
      .mu_i     (const_i.mu_p),
      .tag_i    (tag1),
      .valid_o  (red_valid[1]),
      .value_o  (red_value[1]),
      .tag_o    (add1_d)
  );

  // SUM
  assign sum[0] = red_value[0] + add0_d;
  assign sum[1] = red_value[1] + add1_d;

  always_ff @(posedge clk_i) begin
    if (red_valid[0]) begin
      out_index_q <= out_index_d;
      out_elem_valid_q <= out_elem_valid_d;
      out_dest_q <= out_dest_d;
      for (int unsigned e = 0; e < 2; e++) begin
        out_result_q[e] <= (sum[e] >= (ELEM_W + 1)'(const_i.p)) ?
            ELEM_W'(sum[e] - (ELEM_W + 1)'(const_i.p)) : ELEM_W'(sum[e]);
      end
    end
  end

  assign valid_o = out_valid_q;
  assign index_o = out_index_q;
  assign elem_valid_o = out_elem_valid_q;
  assign dest_o = out_dest_q;
  assign result_o = out_result_q;
  assign sec_o = sec_q;
  assign ded_o = ded_q;

  // ASSERTIONS
  `CEL_ASSERT(ElemExponentBelowZ, (valid_i && elem_valid_i[0]) |-> (x_i[0] < const_i.z))
  `CEL_ASSERT(ElemExponentBelowZ1, (valid_i && elem_valid_i[1]) |-> (x_i[1] < const_i.z))
  `CEL_ASSERT(ElemFirstValid, valid_i |-> elem_valid_i[0])
  `CEL_ASSERT(ElemReducersInStep, red_valid[0] == red_valid[1])
  `CEL_ASSERT(ElemAddRange, (valid_i && elem_valid_i[0]) |-> (add_i[0] < const_i.p))
endmodule
