// ---------------------------------------------------------------------------
// STREAM DRIVERS AND MONITORS
// ---------------------------------------------------------------------------
int gap_pct = 20;  // chance of an idle cycle between beats
int ready_pct = 70;  // chance of ready on the result streams
bit full_beats = 1'b0;
int full_count = ELEMS_PER_BEAT;  // elements per beat when full_beats is set
int errors = 0;
int ar_done_count = 0;
int mat_done_count = 0;
int sec_count = 0;
int fault_count = 0;
int y_vectors = 0;  // y vectors received
int s_vectors = 0;  // s' vectors received
int fp_elements = 0;  // elements taken on the F_p input
int y_hold_from = -1;  // y held off from this vector on, while not negative

// One element vector as beats of 1 to 4 elements with random idle cycles.
`define TB_ELEM_DRIVER(NAME, VALID, READY, DATA) \
  task automatic NAME(input vec_t values); \
    int pos = 0; \
    while (pos < values.size()) begin \
      int count; \
      @(negedge clk); \
      if (($urandom % 100) < gap_pct) begin \
        VALID = 1'b0; \
        continue; \
      end \
      count = full_beats ? full_count : 1 + ($urandom % ELEMS_PER_BEAT); \
      if (count > values.size() - pos) count = values.size() - pos; \
      DATA = '0; \
      for (int i = 0; i < count; i++) DATA.elem[i] = elem_t'(values[pos+i]); \
      DATA.count = EPB_W'(count); \
      DATA.last = (pos + count == values.size()); \
      VALID = 1'b1; \
      do @(posedge clk); while (!READY); \
      pos += count; \
    end \
    @(negedge clk); \
    VALID = 1'b0; \
  endtask

`TB_ELEM_DRIVER(drive_ar_fp, ar_fp_valid, ar_fp_ready, ar_fp)
`TB_ELEM_DRIVER(drive_ar_fz, ar_fz_valid, ar_fz_ready, ar_fz)
`TB_ELEM_DRIVER(drive_ar_fp1, ar_fp1_valid, ar_fp1_ready, ar_fp1)
`TB_ELEM_DRIVER(drive_ar_fz1, ar_fz1_valid, ar_fz1_ready, ar_fz1)
`TB_ELEM_DRIVER(drive_ar_y, ar_y_valid, ar_y_ready, ar_y)
`TB_ELEM_DRIVER(drive_mt_fp, mt_fp_valid, mt_fp_ready, mt_fp)
`TB_ELEM_DRIVER(drive_mt_fz, mt_fz_valid, mt_fz_ready, mt_fz)
`TB_ELEM_DRIVER(drive_mt_s, mt_s_valid, mt_s_ready, mt_s)
`TB_ELEM_DRIVER(drive_mt_v, mt_v_valid, mt_v_ready, mt_v)

task automatic ar_command(arith_op_e op, int set, int round, int path = 0);
  @(negedge clk);
  ar_cmd = '0;
  ar_cmd.op = op;
  ar_cmd.set = SET_W'(set);
  ar_cmd.path = path[0];
  ar_cmd.round = ROUND_W'(round);
  ar_cmd_valid = 1'b1;
  do @(posedge clk); while (!ar_cmd_ready);
  @(negedge clk);
  ar_cmd_valid = 1'b0;
endtask

// issue a cel_mat command, return once it is done
task automatic mat_command(mat_op_e op, logic [VBUF_W-1:0] buffer = '0,
                          logic [DIGEST_W-1:0] seed = '0);
  int target;
  @(negedge clk);
  mat_cmd = '0;
  mat_cmd.op = op;
  mat_cmd.buffer = buffer;
  mat_cmd.seed_pk = seed;
  mat_cmd_valid = 1'b1;
  do @(posedge clk); while (!mat_cmd_ready);
  target = mat_done_count + 1;
  @(negedge clk);
  mat_cmd_valid = 1'b0;
  while (mat_done_count < target) @(posedge clk);
endtask

task automatic load_set_desc(int set, tset_t s, output bit ok);
  @(negedge clk);
  load_desc = '0;
  load_desc.p = ELEM_W'(s.p);
  load_desc.z = ELEM_W'(s.z);
  load_desc.g = ELEM_W'(s.g);
  load_desc.n = N_W'(s.n);
  load_set = SET_W'(set);
  load_valid = 1'b1;
  do @(posedge clk); while (!load_ready);
  @(negedge clk);
  load_valid = 1'b0;
  do @(posedge clk); while (!load_done);
  ok = load_ok;
endtask

// RESULT MONITORS
vec_t  exp_s_q  [$];
vec_t  exp_y_q  [$];
string exp_s_tag[$];
string exp_y_tag[$];
vec_t got_s, got_y;
bit check_results = 1'b1;
bit check_v = 1'b1;
// v buffer that cel_pack would read with the vector, and the KeyGen flag of s (empty: no check)
vec_t exp_s_v_q[$];
vec_t exp_y_v_q[$];
bit exp_s_keygen_q[$];
vec_t v_check_pending;
string v_check_tag;
bit v_check_due = 1'b0;

vec_t no_vector;

function automatic void push_s(vec_t expected, string tag, vec_t v = no_vector, bit keygen = 1'b0);
  exp_s_q.push_back(expected);
  exp_s_tag.push_back(tag);
  exp_s_v_q.push_back(v);
  exp_s_keygen_q.push_back(keygen);
endfunction

function automatic void push_y(vec_t expected, string tag, vec_t v = no_vector);
  exp_y_q.push_back(expected);
  exp_y_tag.push_back(tag);
  exp_y_v_q.push_back(v);
endfunction

function automatic void drop_expected();
  exp_s_q.delete();
  exp_y_q.delete();
  exp_s_tag.delete();
  exp_y_tag.delete();
  exp_s_v_q.delete();
  exp_y_v_q.delete();
  exp_s_keygen_q.delete();
  got_s.delete();
  got_y.delete();
  v_check_due = 1'b0;
endfunction

always @(negedge clk) begin
  s_ready <= ($urandom % 100) < ready_pct;
  y_ready <= (($urandom % 100) < ready_pct) && ((y_hold_from < 0) || (y_vectors < y_hold_from));
end

function automatic void compare(string what, string tag, vec_t expected, vec_t got);
  if (expected.size() != got.size()) begin
    $error("%s %s: %0d elements, expected %0d", what, tag, got.size(), expected.size());
    errors++;
    return;
  end
  begin
    int wrong = 0;
    for (int i = 0; i < expected.size(); i++) begin
      if (expected[i] != got[i]) begin
        if (wrong == 0) begin
          $error("%s %s: element %0d is %0d, expected %0d", what, tag, i, got[i], expected[i]);
        end
        wrong++;
      end
    end
    if (wrong != 0) begin
      $display("%s %s: %0d of %0d elements wrong", what, tag, wrong, expected.size());
      errors++;
    end
  end
endfunction

always @(posedge clk) begin
  // the v buffer shown to cel_pack, one cycle after the vector that carries it
  if (v_check_due) begin
    automatic vec_t shown;
    for (int i = 0; i < v_check_pending.size(); i++) begin
      shown.push_back(int'(u_mat.v_o[i]));
    end
    if (check_results && check_v) compare("v", v_check_tag, v_check_pending, shown);
    v_check_due = 1'b0;
  end
  if (rst_n && s_valid && s_ready) begin
    for (int i = 0; i < s_out.count; i++) got_s.push_back(int'(s_out.elem[i]));
    if (check_results && (exp_s_keygen_q.size() != 0) && (s_keygen !== exp_s_keygen_q[0])) begin
      $error("s' beat with KeyGen flag %b, expected %b", s_keygen, exp_s_keygen_q[0]);
      errors++;
    end
    if (s_out.last) begin
      if (exp_s_q.size() == 0) begin
        $error("unexpected s' vector");
        errors++;
      end else begin
        automatic vec_t  expected = exp_s_q.pop_front();
        automatic string tag = exp_s_tag.pop_front();
        automatic vec_t  v = exp_s_v_q.pop_front();
        void'(exp_s_keygen_q.pop_front());
        s_vectors++;
        if (check_results) compare("s'", tag, expected, got_s);
        if (v.size() != 0) begin
          v_check_pending = v;
          v_check_tag = tag;
          v_check_due = 1'b1;
        end
      end
      got_s.delete();
    end
  end
  if (rst_n && y_valid && y_ready) begin
    for (int i = 0; i < y_out.count; i++) got_y.push_back(int'(y_out.elem[i]));
    if (y_out.last) begin
      y_vectors++;
      if (exp_y_q.size() == 0) begin
        $error("unexpected y vector");
        errors++;
      end else begin
        automatic vec_t  expected = exp_y_q.pop_front();
        automatic string tag = exp_y_tag.pop_front();
        automatic vec_t  v = exp_y_v_q.pop_front();
        if (check_results) compare("y", tag, expected, got_y);
        if (v.size() != 0) begin
          v_check_pending = v;
          v_check_tag = tag;
          v_check_due = 1'b1;
        end
      end
      got_y.delete();
    end
  end
  if (rst_n && ar_fp_valid && ar_fp_ready) fp_elements += int'(ar_fp.count);
  if (ar_done) ar_done_count++;
  if (mat_done) mat_done_count++;
  if (ar_sec || mat_sec) sec_count++;
  if (ar_fault || mat_fault) fault_count++;
end
