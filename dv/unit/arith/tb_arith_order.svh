// ---------------------------------------------------------------------------
// E' BEFORE U': the shake squeezes every e' byte of a round before its first u' byte
// ---------------------------------------------------------------------------
int ep_vectors = 0;  // e' vectors fully taken by cel_arith, from the stream or the store
int ar_cmds_taken = 0;
int ep_vector_first, ep_vector_last;
int ep_vector_cycles[$];  // cycles from first to last beat of each e' vector
bit ep_in_vector = 1'b0;

always @(posedge clk) begin
  bit beat, last;
  beat = (ar_fz_valid && ar_fz_ready) || (ep_rd_valid && ep_rd_ready);
  last = (ar_fz_valid && ar_fz_ready && ar_fz.last) || (ep_rd_valid && ep_rd_ready && ep_rd.last);
  if (ar_cmd_valid && ar_cmd_ready) ar_cmds_taken++;
  if (!rst_n || abort) begin
    ep_in_vector = 1'b0;
  end else if (beat) begin
    if (!ep_in_vector) ep_vector_first = cycle;
    ep_in_vector = 1'b1;
    if (last) begin
      ep_vector_last = cycle;
      ep_in_vector   = 1'b0;
      ep_vector_cycles.push_back(ep_vector_last - ep_vector_first + 1);
      ep_vectors++;
    end
  end
end

// Rounds of one command with e' delivered whole before u'. u' of a round is withheld until
// cel_arith has taken the last e' element of that round, or until a time-out that counts as
// an error. With full_rate, e' of a round starts once its command is taken and must then go
// in at one beat a cycle; otherwise it follows the previous u' at once, as the shake squeezes
// them. A stored e' may be read ahead of the previous round's u', so vectors are counted
// from the start of the rounds.
task automatic ordered_rounds(tset_t s, int set, arith_op_e op, int rounds[$], bit full_rate);
  vec_t eprime[$];
  vec_t uprime[$];
  int target;
  int nv;
  int commands_before;
  int vectors_base;
  string name;
  nv   = nv_of(s);
  name = $sformatf("%s %s e' first", s.name, op.name());
  foreach (rounds[i]) begin
    string tag = $sformatf("%s round %0d", name, rounds[i]);
    eprime.push_back((op == AR_RESPONSE_STORED) ? ref_estore[rounds[i]] : random_vec(nv, s.z));
    uprime.push_back(random_vec(s.n, s.p));
    unique case (op)
      AR_COMMIT: begin
        ref_estore[rounds[i]] = eprime[i];
        push_s(ref_commit(s, eprime[i], uprime[i]), tag, ref_v(s, eprime[i]));
      end
      AR_RESPONSE: push_y(ref_response(s, ref_chall1[rounds[i]], eprime[i], uprime[i]), tag);
      default: begin
        push_y(ref_response(s, ref_chall1[rounds[i]], eprime[i], uprime[i]), tag, ref_v(s, eprime[i]
               ));
      end
    endcase
  end
  target = ar_done_count + rounds.size();
  commands_before = ar_cmds_taken;
  vectors_base = ep_vectors;
  fork
    foreach (rounds[i]) ar_command(op, set, rounds[i]);
    foreach (rounds[i]) begin
      if (full_rate) while (ar_cmds_taken <= commands_before + i) @(posedge clk);
      fork
        if (op != AR_RESPONSE_STORED) drive_ar_fz(eprime[i]);
        begin
          int waited = 0;
          while ((ep_vectors <= vectors_base + i) && (waited < 4000)) begin
            @(posedge clk);
            waited++;
          end
          if (ep_vectors <= vectors_base + i) begin
            $error("%s round %0d: e' not taken while u' is withheld", name, rounds[i]);
            errors++;
          end else if (full_rate && (ep_vector_cycles[vectors_base+i] > (nv + ELEMS_PER_BEAT - 1) /
                                     ELEMS_PER_BEAT + 4)) begin
            $error("%s round %0d: %0d elements of e' took %0d cycles", name, rounds[i], nv,
                   ep_vector_cycles[vectors_base+i]);
            errors++;
          end
          drive_ar_fp(uprime[i]);
        end
      join
    end
  join
  wait_outputs(name, target);
  $display("%s: %0d rounds checked, last e' vector taken in %0d cycles", name, rounds.size(),
           ep_vector_last - ep_vector_first + 1);
endtask

// KeyGen, then commits, responses and stored responses, each with e' ahead of u'
task automatic ordered_flow(tset_t s, int set, int count, bit full_rate);
  arith_op_e ops[3] = '{AR_COMMIT, AR_RESPONSE, AR_RESPONSE_STORED};
  int rounds[$];
  int saved_gap = gap_pct;
  int saved_ready = ready_pct;
  if (full_rate) begin
    gap_pct = 0;
    ready_pct = 100;
    full_beats = 1'b1;
  end
  mat_command(MAT_CLEAR);
  ref_estore.delete();
  keygen_syn(s, set);
  load_chall1(s, set);
  pick_rounds(s, count, rounds);
  foreach (ops[i]) begin
    if (ops[i] == AR_RESPONSE_STORED) rounds.shuffle();
    ordered_rounds(s, set, ops[i], rounds, full_rate);
  end
  gap_pct = saved_gap;
  ready_pct = saved_ready;
  full_beats = 1'b0;
endtask

// tiny sets with random gaps as the shake orders them, then n = 256 sets at full rate
task automatic test_ep_first();
  tset_t sets[5] = '{TINY_R, TINY_G, LARGE_R, LARGE_G, EDGE_G};
  int slots[5] = '{0, 1, 2, 2, 2};
  int counts[5] = '{4, 4, 3, 3, 2};
  load_and_check(0, TINY_R);
  load_and_check(1, TINY_G);
  load_and_check(2, LARGE_R);
  foreach (sets[i]) begin
    if (short_run && (sets[i].n > 32)) break;
    expand_bank(sets[i], slots[i]);
    ordered_flow(sets[i], slots[i], counts[i], sets[i].n > 32);
  end
endtask
