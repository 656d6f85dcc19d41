// Testbench of cel_arith with cel_mat attached, checked against a reference written from the specification.
module tb_arith;
  import cel_pkg::*;
  import cel_arith_pkg::*;

  parameter int unsigned LANES = 8;
  parameter int unsigned PATHS = 1;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET, DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  set_cfg_t cfg;
  logic [SET_W-1:0] job_set;
  logic abort;

  logic ar_cmd_valid, ar_cmd_ready, ar_done;
  arith_cmd_t ar_cmd;
  logic load_valid, load_ready, load_done, load_ok;
  logic [SET_W-1:0] load_set;
  set_desc_t load_desc;
  logic ar_fp_valid, ar_fp_ready, ar_fz_valid, ar_fz_ready, ar_y_valid, ar_y_ready;
  es_beat_t ar_fp, ar_fz, ar_y;
  // the second path's sampler, connected with two paths
  logic ar_fp1_valid, ar_fp1_ready, ar_fz1_valid, ar_fz1_ready;
  es_beat_t ar_fp1, ar_fz1;
  logic [PATHS-1:0] fp_valid_all, fp_ready_all, fz_valid_all, fz_ready_all;
  es_beat_t [PATHS-1:0] fp_all, fz_all;
  logic row_req, row_s, row_valid;
  logic [1:0][8:0] row_addr;
  elem_t [1:0][LANES*COLS_PER_GROUP-1:0] row;
  elem_t [MAX_N-1:0] mat_v;
  logic v_loaded;
  logic s_valid, s_ready, y_valid, y_ready;
  es_beat_t s_out, y_out;
  logic ar_sweep_done, ar_fault, ar_sec;

  logic mat_cmd_valid, mat_cmd_ready, mat_done, mat_tag_hit;
  mat_cmd_t mat_cmd;
  logic mt_fp_valid, mt_fp_ready, mt_fz_valid, mt_fz_ready, mt_s_valid, mt_s_ready;
  logic mt_v_valid, mt_v_ready;
  es_beat_t mt_fp, mt_fz, mt_s, mt_v;
  logic mat_sweep_done, mat_fault, mat_sec;

  // Sign side between the two units
  logic e_we, ep_start, ep_wr_valid, ep_rd_valid, ep_rd_ready, v_show, s_keygen;
  logic [VBUF_W-1:0] v_show_buffer;
  e_write_t  e_write;
  ep_start_t ep_start_cfg;
  es_beat_t ep_wr, ep_rd;
  elem_t [2*PATHS-1:0][MAX_N-1:0] v_buf;
  elem_t [2*PATHS-1:0][MAX_N-1:0] v_buf_arith;
  logic [N_W-1:0] v_written;

  cel_arith #(
      .LANES(LANES),
      .PATHS(PATHS)
  ) u_arith (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .abort_i        (abort),
      .cfg_i          (cfg),
      .cmd_valid_i    (ar_cmd_valid),
      .cmd_ready_o    (ar_cmd_ready),
      .cmd_i          (ar_cmd),
      .done_o         (ar_done),
      .load_valid_i   (load_valid),
      .load_ready_o   (load_ready),
      .load_set_i     (load_set),
      .load_desc_i    (load_desc),
      .load_done_o    (load_done),
      .load_ok_o      (load_ok),
      .fp_valid_i     (fp_valid_all),
      .fp_ready_o     (fp_ready_all),
      .fp_i           (fp_all),
      .fz_valid_i     (fz_valid_all),
      .fz_ready_o     (fz_ready_all),
      .fz_i           (fz_all),
      .y_valid_i      (ar_y_valid),
      .y_ready_o      (ar_y_ready),
      .y_i            (ar_y),
      .row_req_o      (row_req),
      .row_addr_o     (row_addr),
      .row_s_o        (row_s),
      .row_valid_i    (row_valid),
      .row_i          (row),
      .v_i            (mat_v),
      .v_loaded_i     (v_loaded),
      .s_valid_o      (s_valid),
      .s_ready_i      (s_ready),
      .s_o            (s_out),
      .y_valid_o      (y_valid),
      .y_ready_i      (y_ready),
      .y_o            (y_out),
      .e_we_o         (e_we),
      .e_write_o      (e_write),
      .ep_start_o     (ep_start),
      .ep_start_cfg_o (ep_start_cfg),
      .ep_wr_valid_o  (ep_wr_valid),
      .ep_wr_o        (ep_wr),
      .ep_rd_valid_i  (ep_rd_valid),
      .ep_rd_ready_o  (ep_rd_ready),
      .ep_rd_i        (ep_rd),
      .v_buf_i        (v_buf_arith),
      .v_written_i    (v_written),
      .v_show_o       (v_show),
      .v_show_buffer_o(v_show_buffer),
      .s_keygen_o     (s_keygen),
      .sweep_done_o   (ar_sweep_done),
      .fault_o        (ar_fault),
      .sec_o          (ar_sec)
  );

  cel_mat #(
      .LANES(LANES),
      .PATHS(PATHS)
  ) u_mat (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .abort_i        (abort),
      .cfg_i          (cfg),
      .cfg_set_i      (job_set),
      .cmd_valid_i    (mat_cmd_valid),
      .cmd_ready_o    (mat_cmd_ready),
      .cmd_i          (mat_cmd),
      .done_o         (mat_done),
      .tag_hit_o      (mat_tag_hit),
      .fp_valid_i     (mt_fp_valid),
      .fp_ready_o     (mt_fp_ready),
      .fp_i           (mt_fp),
      .fz_valid_i     (mt_fz_valid),
      .fz_ready_o     (mt_fz_ready),
      .fz_i           (mt_fz),
      .s_valid_i      (mt_s_valid),
      .s_ready_o      (mt_s_ready),
      .s_i            (mt_s),
      .v_valid_i      (mt_v_valid),
      .v_ready_o      (mt_v_ready),
      .v_i            (mt_v),
      .row_req_i      (row_req),
      .row_addr_i     (row_addr),
      .row_s_i        (row_s),
      .row_valid_o    (row_valid),
      .row_o          (row),
      .v_o            (mat_v),
      .v_loaded_o     (v_loaded),
      .e_we_i         (e_we),
      .e_write_i      (e_write),
      .ep_start_i     (ep_start),
      .ep_start_cfg_i (ep_start_cfg),
      .ep_wr_valid_i  (ep_wr_valid),
      .ep_wr_i        (ep_wr),
      .ep_rd_valid_o  (ep_rd_valid),
      .ep_rd_ready_i  (ep_rd_ready),
      .ep_rd_o        (ep_rd),
      .v_written_o    (v_written),
      .v_show_i       (v_show),
      .v_show_buffer_i(v_show_buffer),
      .v_buf_o        (v_buf),
      .sweep_done_o   (mat_sweep_done),
      .fault_o        (mat_fault),
      .sec_o          (mat_sec)
  );

  `include "tb_arith_ref.svh"
  `include "tb_arith_drive.svh"
  `include "tb_arith_tests.svh"
  `include "tb_arith_sign.svh"
  `include "tb_arith_order.svh"
  `include "tb_arith_paths.svh"
  // ---------------------------------------------------------------------------
  // PROGRESS WATCHDOG
  // ---------------------------------------------------------------------------
  // A hang fails the run: no done and no stream transfer for this many cycles.
  localparam int unsigned IDLE_LIMIT = 200_000;
  int unsigned idle_cycles = 0;
  always @(posedge clk) begin
    if (ar_done || mat_done || load_done || (ar_fp_valid && ar_fp_ready) ||
        (ar_fz_valid && ar_fz_ready) || (ar_y_valid && ar_y_ready) || (s_valid && s_ready) ||
        (ar_fp1_valid && ar_fp1_ready) || (ar_fz1_valid && ar_fz1_ready) ||
        (y_valid && y_ready) || (mt_fp_valid && mt_fp_ready) || (mt_fz_valid && mt_fz_ready) ||
        (mt_s_valid && mt_s_ready) || (mt_v_valid && mt_v_ready) || !ar_sweep_done || !mat_sweep_done) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
      if (idle_cycles > IDLE_LIMIT) $fatal(1, "watchdog: no progress for %0d cycles", IDLE_LIMIT);
    end
  end

endmodule
