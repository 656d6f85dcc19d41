// Modular multiply-accumulate lanes, g^x tables and the chall1 memory.
module cel_arith
  import cel_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         abort_i,
    input  set_cfg_t                                     cfg_i,
    // commands from cel_seq
    input  logic                                         cmd_valid_i,
    output logic                                         cmd_ready_o,
    input  arith_cmd_t                                   cmd_i,
    output logic                                         done_o,
    // descriptor load from cel_csr
    input  logic                                         load_valid_i,
    output logic                                         load_ready_o,
    input  logic             [SET_W-1:0]                 load_set_i,
    input  set_desc_t                                    load_desc_i,
    output logic                                         load_done_o,
    output logic                                         load_ok_o,
    // element inputs
    input  logic                                         fp_valid_i,
    output logic                                         fp_ready_o,
    input  es_beat_t                                     fp_i,
    input  logic                                         fz_valid_i,
    output logic                                         fz_ready_o,
    input  es_beat_t                                     fz_i,
    input  logic                                         y_valid_i,
    output logic                                         y_ready_o,
    input  es_beat_t                                     y_i,
    // matrix bank rows, two cycles from request to data
    output logic                                         row_req_o,
    output logic             [1:0][8:0]                  row_addr_o,
    output logic                                         row_s_o,
    input  logic                                         row_valid_i,
    input  elem_t            [1:0][LANES*COLS_PER_GROUP-1:0] row_i,
    // v buffer of cel_mat
    input  elem_t            [MAX_N-1:0]                 v_i,
    // results towards cel_pack
    output logic                                         s_valid_o,
    input  logic                                         s_ready_i,
    output es_beat_t                                     s_o,
    output logic                                         y_valid_o,
    input  logic                                         y_ready_i,
    output es_beat_t                                     y_o,
    output logic                                         busy_o,
    output logic                                         sweep_done_o,
    output logic                                         fault_o,
    output logic                                         sec_o
);
endmodule
