// Matrix bank, e' store, e and v buffers, all SECDED protected.
module cel_mat
  import cel_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         abort_i,
    input  set_cfg_t                                     cfg_i,
    input  logic             [SET_W-1:0]                 cfg_set_i,
    // commands from cel_seq
    input  logic                                         cmd_valid_i,
    output logic                                         cmd_ready_o,
    input  mat_cmd_t                                     cmd_i,
    output logic                                         done_o,
    output logic                                         tag_hit_o,
    // element inputs
    input  logic                                         fp_valid_i,
    output logic                                         fp_ready_o,
    input  es_beat_t                                     fp_i,
    input  logic                                         fz_valid_i,
    output logic                                         fz_ready_o,
    input  es_beat_t                                     fz_i,
    input  logic                                         s_valid_i,
    output logic                                         s_ready_o,
    input  es_beat_t                                     s_i,
    input  logic                                         v_valid_i,
    output logic                                         v_ready_o,
    input  es_beat_t                                     v_i,
    // row reads for cel_arith, two cycles from request to data
    input  logic                                         row_req_i,
    input  logic             [1:0][8:0]                  row_addr_i,
    input  logic                                         row_s_i,
    output logic                                         row_valid_o,
    output elem_t            [1:0][LANES*COLS_PER_GROUP-1:0] row_o,
    // v buffer selected by the last MAT_LOAD_V
    output elem_t            [MAX_N-1:0]                 v_o,
    output logic                                         sweep_done_o,
    output logic                                         fault_o,
    output logic                                         sec_o
);
endmodule
