Test plan
=========

We check the engine at two levels. The top-level harness in ``dv/top`` drives
``cel_top`` through its ports, with a host-memory model on AXI, a TRNG model
and a firmware driver built on ``sw/cel_regs.h``. Every verdict, key and
output byte is compared with the C++ model in ``dv/model``, which follows the
specification and uses OpenSSL for SHAKE. The hardest units also have
testbenches of their own, each with a reference written from the
specification. Tests use fixed seeds and start from a random state. The
test parameter sets and the fixed seeds, salts and messages are plain text
files in ``tests/cases/``, which the model and the harness both read.

Every top-level test also scans each byte written on the AXI write channel
for the secrets the model made during the test: seed_sk and seed_e of every
key, every 8-byte run of its packed error vectors (e-bar, e and e_G-bar), and
every seed-tree node of a model signature that the signature's path does not
reveal. A match, even one split over two bursts, fails the test. A node
becomes public once any signature the test made from the same tree reveals
it, since tests reuse test seeds.

The harness also checks byte 0x06 of every completion record it sees against
the complement of the status byte. Until the RTL writes the complement, the
check also accepts zero there (``kRecordComplementDefault`` in
``dv/top/tb_env.h``, or ``+record_complement=0|1`` for one run); the tests
that need the complement turn the strict check on themselves.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_verify_<set>`` (six small sets)
     - IMPORT_PK and VERIFY of valid, mutated, truncated and over-long
       signatures, a malformed key, policy and unloaded-set errors
   * - ``top_verify_random`` (three seeds), ``top_malformed``
     - random VERIFY traffic with unaligned buffers and bus stalls; every
       malformed-input class ends INVALID after reading to the end
   * - ``top_keygen``, ``top_keygen_cleanup``
     - KEYGEN from test seeds and from the TRNG, the public key against the
       model, slot state, clean-up after a bus error or an abort
   * - ``top_ring``, ``top_handover``, ``top_irq``
     - a full ring and a full completion ring, the hand-over figure, interrupt
       coalescing
   * - ``top_abort``, ``top_slverr``, ``top_budget``
     - abort with bursts outstanding, SLVERR in a message read, DECERR on a
       descriptor, squeeze budgets at their exact end and one byte short
   * - ``top_reset``, ``top_reset_each``, ``top_lifecycle``
     - reset alone at every phase of a job, an access in the first cycle after
       reset, a load before the sweep ends, lifecycle changes
   * - ``top_desc_load``, ``top_regs``, ``top_slots``
     - load results and derived sizes, the register map (HWCFG with the
       build's PATHS), job-start checks
   * - ``top_bound_regs``, ``top_trng_stop``
     - BUS_BOUND and ENT_BOUND reset values and floor; a TRNG that offers
       nothing ends a KEYGEN with NO_ENTROPY after ENT_BOUND cycles, with no
       alarm, the slot empty and the ring going on, and a KEYGEN from the
       first words after the TRNG runs again matches the model; a SIGN that
       gets no TRNG word ends NO_ENTROPY with its slot kept, and the next
       SIGN on the slot, from the test seeds, matches the model
   * - ``top_bus_stall_read``, ``top_bus_stall_write``
     - the subordinate stops R (a VERIFY's message reads), or W and B (a
       SIGN's signature writes), mid-burst with data bursts outstanding:
       BUS_STALL, RING_ERROR and ABANDONED within BUS_BOUND and 200 cycles of
       the last handshake, quiesce reports idle with ABANDONED set, RING_RESET
       leaves the ring stopped, late responses clear ABANDONED and write no
       completion record, and after the joint reset the same jobs match the
       model
   * - ``top_secret_scan``
     - the scan flags a seed, a run of packed e and a hidden seed-tree node
       planted in the engine's write data, also when the node is learnt after
       the write, and flags neither near misses nor a revealed node
   * - ``top_sign_<set>`` (six small sets)
     - KEYGEN, then SIGN from test seeds and from the TRNG, with and without
       verify after sign, byte for byte against the model with sig_bytes
       reported, into unaligned buffers whose bytes past sig_bytes stay
       untouched; every signature passes VERIFY on the engine and in the model
   * - ``top_r3_sign_large_r``, ``top_sign_large_g``
     - the same with verify after sign on large-r and large-g (row R3 at
       n = 256 and t = 1024); their SIGN without it runs in the SHAKE-busy tests
   * - ``top_r4_shake_busy_large_r``, ``top_r5_shake_busy_large_g``
     - SHAKE busy in both round loops of one SIGN against the 85% target, from
       CYCLES and SHAKE_BUSY read every 500 cycles, with the signature checked
       (rows R4 and R5)
   * - ``top_sign_sequence``
     - back-to-back SIGNs under one key, alternating keys and sets, empty,
       one-byte and long messages, with bus stalls and a VERIFY in between
   * - ``top_sign_policy``
     - a short signature buffer ends BAD_JOB, a verify-only, an empty and a
       foreign-set slot end KEY_POLICY, and none of them writes the buffer
   * - ``top_sign_chall2_ends``
     - messages chosen through the model put chall2's ones in the first or
       last w - 2 rounds of t = 20 (fast tree) and t = 21 (truncated tree)
   * - ``top_sign_budget``
     - every Sign sampler at the last byte of its budget and one byte short,
       which ends FAULT with no output bytes, no signature bytes in memory, the
       BUDGET alarm and the slot erased
   * - ``top_sign_slverr``
     - SLVERR in the middle of a SIGN's message read ends BUS_ERROR with the
       buffer untouched, and the slot signs again
   * - ``top_sign_abort``
     - abort in expansion, seed tree, first loop, second loop and output
       writing with bursts outstanding: ABORTED, no signature bytes left, the
       slot erased, the ring going on
   * - ``top_r6_path_last``
     - on both tree shapes the seed nodes leave after every other signature
       byte, and with verify after sign only after the signature was read
       back (row R6)
   * - ``top_sign_reject``
     - a signature byte changed in host memory after the engine wrote it makes
       verify after sign reject: FAULT, no signature bytes left, the slot
       erased, ALARM_CAUSE.VERIFY_REJECT alone, and the next SIGN on another
       slot passes
   * - ``top_stress_w_backpressure``
     - nine rounds, each a ring of KEYGEN on two sets, SIGN with and
       without verify after sign, VERIFY of a good and a changed signature
       and a bad opcode, under one W and AW ready pattern: first or last beat
       of every burst held off for up to 250 cycles, WREADY low in stretches
       of up to 500 cycles, high in one cycle of six, toggling every one or
       two cycles, random, and AWREADY held off with W ready; every output
       byte against the model, no strobe outside an output buffer,
       completions in ring order, and at least one completion record waiting
       between its beats
   * - ``top_stress_bus_a``, ``_b``, ``_c``
     - a random ring on tiny-r-t128, tiny-g-f128 and small-r-f192 in four
       phases of 16 jobs, each phase with its own ring size, test seeds, read
       latency with a random part per burst, R and B gaps, R interleaved
       across IDs, and W and AW ready patterns; KEYGEN, IMPORT_PK, SIGN with
       and without verify after sign, PRESIGN with its SIGN, VERIFY, ZEROIZE_SLOT,
       bad opcodes and NO_PRESIGN against a model of the slots and the presign,
       byte for byte, with SLOT_INFO checked at the end (fixed seeds 11, 22
       and 33)
   * - ``top_stress_write_errors``
     - SLVERR and DECERR on the first, a middle and the last signature beat
       under W backpressure end BUS_ERROR with zero output bytes, every byte
       the SIGN wrote zeroed (the failing beat's own bytes are not checked)
       and the slot kept; SLVERR on a KEYGEN's public key leaves the slot
       empty; aborts with W stopped before the first signature beat and
       inside a burst end ABORTED with the bytes zeroed and the slot erased;
       SLVERR on the second beat of a completion record that waited between
       its beats stops the ring with CPL_PROD at the failed entry
   * - ``top_stress_abort_record_wait``
     - W stops after the first beat of a VERIFY's completion record, and the
       SIGN or KEYGEN behind it is aborted while the second beat waits (the
       KEYGEN once its public key address is out): the
       record arrives whole with OK, the aborted job ends ABORTED with its
       bytes zeroed and its slot erased, and the ring goes on
   * - ``top_stress_abort_sweep``
     - a SIGN with verify after sign or a VERIFY aborted at ten points from
       8% to 85% of its reference run, under changing W and AW patterns,
       each followed by a VERIFY, a SIGN on the other set and a VERIFY of a
       changed signature that must match the model exactly; ABORTED with
       zero bytes, the signing slot erased, the other slots kept, no alarm
   * - ``top_stress_reset_w_stopped``
     - reset of the engine and the memory model while W is stopped a few
       beats into a SIGN's signature, then load, KEYGEN and SIGN with verify
       after sign byte for byte
   * - ``top_stress_stray_record_wait``
     - a stray R beat and a stray B response of ID 1 while W holds the second
       beat of a SIGN's completion record, with no other job in the ring:
       RING_ERROR, the ring stopped, and the record as written (OK with
       sig_bytes, the signature in place)
   * - ``top_stress_stray_r_waiting``, ``top_stress_stray_b_waiting``
     - an R beat or B response of ID 1 while the job's first ID 1 address
       waits for its ready, with nothing of ID 1 outstanding on the bus, ends
       the VERIFY, KEYGEN or SIGN with BUS_ERROR (the KEYGEN's slot empty,
       the SIGN's bytes zeroed and its slot kept) and the ring goes on
   * - ``top_stall_pause``
     - R beats stopped inside a burst, B responses stopped and WREADY held
       inside a burst for 3,000 cycles each, and a TRNG that stops after two
       words of a SIGN for as long, all below the bounds' reset values: every
       job ends OK and byte-exact with no alarm
   * - ``top_stall_trng_sign``
     - with ENT_BOUND at 0x1000, a SIGN whose TRNG gives no word, and one
       whose TRNG gives three words and stops, ends NO_ENTROPY between
       ENT_BOUND and ENT_BOUND + 600 cycles after its last word, with zero
       output bytes, no data write and no alarm; a VERIFY follows on the
       ring, and a SIGN with the TRNG running again matches the model (with
       the three words either used again or dropped, as the specification
       allows both)
   * - ``top_stall_read``, ``top_stall_write_b``, ``top_stall_write_w``
     - with BUS_BOUND at 0x1000, a subordinate stops its R beats inside a
       burst with four or more read bursts outstanding, its B responses with
       two or more write bursts owed, or WREADY inside a burst:
       ALARM_CAUSE.BUS_STALL between BUS_BOUND and BUS_BOUND + 600 cycles
       after the last handshake, RING_STOPPED, IRQ_STATUS.RING_ERROR, no
       completion for the job and no further fetch; CTRL.QUIESCE gives
       STATUS.IDLE with ABANDONED; for R and B, a subordinate that answers
       again has its late responses taken with ABANDONED then clear and no
       completion; after a reset of the engine with the subordinate the same
       job is byte-exact
   * - ``top_stall_bounds_regs``
     - BUS_BOUND and ENT_BOUND reset to 0x100000, writes below 0x1000 read
       0x1000, bits 31:24 read zero, neither register moves the other, and a
       reset restores them
   * - ``top_record_complement``
     - records of a valid and a mutated VERIFY, a SIGN, a bad opcode and a
       KEY_POLICY job, read back from host memory: byte 0x06 is the complement
       of the status, byte 0x07 zero
   * - ``top_record_complement_rule``
     - the harness's rule for byte 0x06 on every status and byte value, in
       the lenient and the strict mode, against the model's complement, and
       the model's name of status 8
   * - ``top_stray_after_record``
     - a stray B response, then a stray R beat, of ID 1 while W holds the
       second beat of a VERIFY's completion record: the ring stops with
       RING_ERROR and no alarm, the record reads OK with zero output bytes,
       and a SIGN and a VERIFY after RING_RESET are byte-exact
   * - ``top_stray_rlast_pad``
     - a message burst cut short by RLAST on its third beat, followed by the
       next burst's own beat, then by a stray beat while the next address is
       taken on AR: each VERIFY ends BUS_ERROR, the ring goes on, no more than
       eight read bursts are outstanding, and a VERIFY and a SIGN after it
       are byte-exact
   * - ``top_stall_held_ar``, ``top_stall_held_aw``
     - on tiny-g-f128 with BUS_BOUND 0x1000, a VERIFY whose second ID 1 AR,
       and a SIGN whose first data AW, the subordinate holds through the
       stall: the stall and alarm on their documented cycles, the held
       request taken 200 cycles later and no other AR or AW, W beats of the
       taken bursts only, ABANDONED and IDLE against what the ports owe, no
       record, no job after a doorbell or RING_RESET, and the job byte-exact
       after a reset of the engine and its subordinate
   * - ``top_stray_rlast_first_beat``
     - a 4,096-byte VERIFY on tiny-g-f128 whose only owed burst ends with
       RLAST on its first beat, a stray ID 1 beat in the next cycle and the
       waiting AR taken in the cycle after: BUS_ERROR, at most eight reads
       outstanding at the ports in every cycle, no alarm, the ring goes on,
       and a VERIFY and a SIGN after it are byte-exact
   * - ``top_r1`` to ``top_r13`` rows
     - the design-review cases named in ``design_review.rst``
   * - ``top_sign``, ``top_r10_presign_parked``
     - SIGN from test seeds and from the TRNG, with verify after sign, from a
       parked PRESIGN, a short buffer, NO_PRESIGN, against the model
   * - ``top_vas_overlap_*``, ``top_vas_presign_overlap_small_r_f192``
     - SIGN with verify after sign whose signature buffer starts at its own
       message (200 to 700 bytes at odd starts, and one message longer than
       the signature) on small-r-f192, small-g-t192 and tiny-g-f128, and from
       a parked PRESIGN: OK, the model's signature, the bytes past it
       untouched, no alarm, and a VERIFY and a SIGN under the kept key
   * - ``top_vas_separate_*``, ``top_vas_changed_*``
     - the same sets with a 600-byte message apart from the signature: every
       message byte read exactly once, before the first signature write, and
       after that write only the signature, read back once every write has
       its response; a message that the host rewrites after its last read
       beat still gives the model's signature of the message as read
   * - ``top_presign``, ``top_presign_binding``
     - PRESIGN then SIGN with use presign byte for byte against a plain SIGN
       with the PRESIGN's seed and salt, the PRESIGN register, NO_PRESIGN
       with no output for every binding mismatch, and a presign kept across
       jobs of other slots and sets
   * - ``top_r9_presign_consumed``, ``top_r16_presign_discard``
     - a SIGN with use presign consumes it after BUS_ERROR and abort, and a
       FAULT or ABORTED job of another slot, KEYGEN, PRESIGN and a plain SIGN
       discard it while the slot still signs
   * - ``top_key_policy``, ``top_check_order``
     - every job kind on every slot state (empty, from KEYGEN, from
       IMPORT_PK, another set, an old set generation), and jobs that break
       several start checks end with the first of BAD_JOB, KEY_POLICY and
       NO_PRESIGN
   * - ``top_build_smoke``
     - in each parameter build, HWCFG against the build's parameters
       (PATHS included), KEYGEN, SIGN with verify after sign and VERIFY
       against the model, a ring of every job kind, the last slot and slot
       KEY_SLOTS
   * - ``top_lifecycle_slots``, ``top_seed_latch``
     - a lifecycle change while idle with every slot full and a presign
       parked, and the seed source latched at job start

Fault tests
-----------

The fault tests run on a second build of the same harness in which the
simulator gives VPI access to every variable, so a test flips a flop or a
macro word by its hierarchical name at a chosen cycle. The design has no
injection port. ``fault_list`` prints the memories and flops below a scope.
Every test that expects FAULT checks the completion (FAULT, zero output
bytes), that the signature buffer holds no signature byte, the ALARM_CAUSE
bit with ``alarm_o`` and IRQ_STATUS.ALARM, SLOT_VALID (a signing or KEYGEN
job's slot erased, every slot after a lifecycle change), that no presign
stays parked, that e, both v buffers, the e' store and both tree memories are
back to their swept state, and that a KEYGEN and a VERIFY after it match the
model. A corrected error must leave the output byte-identical to the model's
and raise CORR_COUNT.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``fault_keccak_keygen``, ``fault_keccak_main_keygen``, ``fault_keccak_sign``, ``fault_keccak_presign_sign``
     - a shadow or main Keccak state bit flipped while the two run in lockstep
       ends in FAULT with KECCAK
   * - ``fault_ded_<memory>_<job>``
     - two bits flipped in one word of the matrix bank, e' store, seed tree,
       Merkle tree, key slot seeds and syndromes, g^x table or DMA read
       buffer, between its write and its read, end in FAULT with SRAM_DED
   * - ``fault_sec_<memory>_<job>``
     - one bit flipped in the same places gives the model's output and a
       CORR_COUNT of one or more
   * - ``fault_state_*``, ``fault_pc_*``, ``fault_loop_verify``
     - one bit of the job state, the PC or the loop state ends in FAULT with
       ILLEGAL_STATE
   * - ``fault_parity_round_*``, ``fault_parity_job_sign``, ``fault_parity_board_*``
     - one bit of the round counter, the job register or a scoreboard count
       ends in FAULT with PARITY
   * - ``fault_watchdog_*``, ``fault_slow_bus_verify``
     - a scoreboard count raised together with its parity bit, so a wait never
       ends, ends in FAULT with WATCHDOG, also in Verify's round loop with the
       signature read open; a read latency of 70,000 cycles alone does not
   * - ``fault_bound_toward_zero``
     - the one set bit of a copy of BUS_BOUND (at its floor) and of ENT_BOUND
       (at reset) cleared during a KEYGEN: both registers read as written,
       two corrected upsets counted, no alarm, and the KEYGEN and a SIGN match
       the model
   * - ``fault_bus_wait_count_verify``
     - the top bit of a running bus wait count set, then one copy of the stall
       flag: no stall, no alarm, and the VERIFY ends OK
   * - ``fault_entropy_dst_beat_keygen``, ``fault_entropy_dst_request_sign``
     - the destination of the offered random beat (KEYGEN's seed) or of the
       request (SIGN's seed) flipped: FAULT with PARITY and the slot empty,
       then a KEYGEN and a SIGN that match the model
   * - ``fault_trng_valid_keygen``
     - the TRNG staging valid raised with the TRNG silent: a KEYGEN from the
       TRNG once it runs uses exactly the words the TRNG gave
   * - ``fault_dma_count_verify``
     - a data read's count of bursts on the bus raised during a VERIFY should
       end it with FAULT and PARITY and leave the ring running; it fails
       today and is a known issue, since the count has no check
   * - ``fault_budget_keygen``, ``fault_budget_sign``
     - an e or e' budget one byte below what the model needs ends in FAULT
       with BUDGET
   * - ``fault_lifecycle_sign``, ``fault_lifecycle_presign_idle``
     - TEST to PROD in Sign's round loop, and while idle with a presign parked
   * - ``fault_presign_discard_verify``
     - a VERIFY of another slot that ends in FAULT discards the parked
       presign, so SIGN with use presign ends NO_PRESIGN (row R16)
   * - ``fault_result_wait_presign``, ``fault_result_wait_sign``
     - a command register's valid pair broken in the one cycle in which a
       decided result waits for the job queue is a fault outside a job: the
       PRESIGN or SIGN keeps OK (the SIGN with the model's signature), PARITY
       is set, both keys are kept and the parked presign is discarded and
       scrubbed, so a SIGN with use presign ends NO_PRESIGN
   * - ``fault_result_status_sign``
     - the decided status flipped in that cycle ends the SIGN in FAULT with
       ILLEGAL_STATE, zero output bytes and the signature overwritten
   * - ``fault_stale_read_sign``, ``fault_stale_write_verify``
     - single upsets the campaign or its slices found mishandled, run again by
       name, bit and cycle; each must end OK with the model's result or in
       FAULT, with the jobs after it ending normally
   * - ``fault_count_start_verify``
     - the campaign's scoreboard count upset 8 cycles after a VERIFY's
       doorbell, which lands before the sequencer takes the VERIFY: the count
       is restored and CORR_COUNT reads one, no alarm, the slot is kept, the
       VERIFY of a mutated signature ends INVALID as the model says and the
       jobs after it end normally
   * - ``fault_count_taken_verify``
     - the same count bit flipped 8 cycles after the sequencer takes the
       VERIFY ends it in FAULT with PARITY and zero output bytes, the key slot
       kept and working memory cleared
   * - ``fault_admit_take_sign``, ``fault_admit_start_sign``
     - the complement bit of an idle command register's valid pair flipped in
       the cycle the sequencer takes a SIGN, or in its last start cycle, ends
       that SIGN in FAULT with PARITY, zeroizing its slot alone
   * - ``fault_admit_before_sign``
     - the arithmetic command register's parity bit flipped 13 cycles after
       the doorbell, before the take (the tiny-g-f128 campaign upset), while
       the register holds no command: no alarm, both slots kept, and the SIGN
       ends OK with the model's signature
   * - ``fault_start_count_sign``, ``fault_watchdog_count_sign``, ``fault_cursor_moved_sign``, ``fault_cursor_clear_sign``
     - the start count raised by two in the first start cycle, a watchdog
       count bit, and the cursor-moved flag while set and while clear, each
       ends in FAULT with PARITY
   * - ``fault_abort_count_sign``
     - an ABORT in round 2 with the abort count flipped in the first abort
       cycle ends in FAULT with PARITY, and the unit abort stays high for four
       cycles or more after the flip
   * - ``fault_uaddr_sign``, ``fault_uaddr_parity_sign``, ``fault_uword_sign``, ``fault_uword_parity_sign``
     - a bit of the micro-address, of the registered micro-instruction or of
       either one's parity, flipped in round 3, ends in FAULT with
       ILLEGAL_STATE, and no command register's valid bit rises in the two
       cycles after the flip
   * - ``fault_idle_valid``
     - every command register's valid bit, and the complementary bit of the
       read register, flipped while idle: no AXI request in the next 400
       cycles, no alarm, the key kept, and CORR_COUNT one higher after each
       flip
   * - ``fault_empty_squeeze_sign``, ``fault_empty_squeeze_run_sign``, ``fault_empty_absorb_sign``, ``fault_empty_shake_cmd_sign``, ``fault_empty_seq_cmd_sign``, ``fault_empty_seq_cursor_sign``, ``fault_empty_sample_fifo_sign``
     - an upset of storage that holds nothing ends the SIGN with verify after
       sign OK with the model's signature byte for byte, no alarm and both
       slots kept: squeeze buffer word 18 bit 25 nine cycles after the
       doorbell (the campaign's escape), a squeeze word already taken, an
       absorb buffer word and the SHAKE command register between commands,
       the sequencer's SHAKE command register while it holds no command, a
       cursor address step before the take, and an F_p sampler FIFO word
       behind its write pointer while the FIFO is empty
   * - ``fault_empty_guard_squeeze_full_sign``, ``fault_empty_guard_shake_phase_sign``, ``fault_empty_guard_seq_cmd_sign``
     - the flag that guards empty storage is still checked: the squeeze full
       flag set before the take is a corrected upset (the abort with no job
       clears it, CORR_COUNT one, no alarm, both slots kept and the SIGN ends
       OK with the model's signature), and the SHAKE phase moved
       out of idle or an empty command register's valid bit set between
       commands ends the SIGN in FAULT with PARITY and no signature byte
   * - ``fault_sample_fifo_word_sign``, ``fault_sample_fifo_flag_sign``, ``fault_sample_cmd_queue_sign``, ``fault_sample_fifo_level_sign``
     - in a SIGN without verify after sign, so that no later check can catch
       it, a data bit of the newest F_p squeeze FIFO word, the last flag of
       the newest F_z word and a bit of the head of the F_z command FIFO,
       each still to be read, and the level of the empty F_p FIFO, each end
       in FAULT with PARITY, no signature byte and the signing slot
       zeroized, and a VERIFY under the other slot then passes
   * - ``fault_sample_buffer_sign``, ``fault_sample_chall2_buffer_sign``
     - the same for a bit below the level of the F_p sampler's bit buffer
       and of the chall2 sampler's bit buffer while they run a command
   * - ``fault_arith_take_state_sign``
     - the same for cel_arith's take stage state flipped out of TakeIdle
       after its third command, ending in FAULT with SRAM_DED
   * - ``fault_arith_x_source_sign``, ``fault_arith_x_source_verify``
     - one bit of the first copy of the issue stage's x source flipped while
       that stage holds a round's command, in a SIGN with verify after sign
       (tiny-g-f128) and a VERIFY of a valid signature (tiny-r-t128): FAULT
       with SRAM_DED alone, no output byte, the slot rules of a unit fault,
       then jobs byte-exact to the model
   * - ``fault_arith_v_source_sign``, ``fault_arith_v_source_verify``
     - the same for the first copy of pass A's v source, flipped in the
       first cycle of the AR_COMMIT or AR_VERIFY_ZERO pass that loaded it
       (tiny-g-f128)
   * - ``fault_arith_x_source_idle``, ``fault_arith_v_source_idle``
     - a bit of the first and of the sixth copy of each source flipped
       between jobs: no alarm, CORR_COUNT stays 0, and the next SIGN and
       VERIFY match the model, because the copies are loaded again before
       they are read
   * - ``fault_arith_x_vector_commit_sign``
     - bit 0 of the first and of the last element of cel_arith's x vector,
       flipped in the cycle in which the issue stage picks it for the first
       product it starts in round 2 of the first loop, in one SIGN with
       verify after sign each (tiny-r-t128). Each SIGN ends with FAULT as
       above, or OK with the model's signature and the upset counted in
       CORR_COUNT. OK with any other signature is an escape. The test fails
       in the shipped build and is listed as a known issue
   * - ``fault_arith_x_vector_response_sign``
     - the same for element 0 in round 2 of the second loop (tiny-g-f128),
       whose changed y enters dig_chall2, so verify after sign rejects and
       the SIGN must end with FAULT
   * - ``fault_arith_x_vector_verify``
     - the same flip in round 2 of a VERIFY of a valid signature
       (tiny-g-f128). The specification leaves open whether the upset is
       caught, so INVALID with no alarm and FAULT with an alarm cause both
       pass, and OK passes only with the upset counted in CORR_COUNT. No data
       write, both slots kept, and the same VERIFY again ends OK
   * - ``fault_arith_x_vector_idle``
     - bit 0 of x element 0 and the top bit of element 255 flipped between
       jobs: no alarm, CORR_COUNT stays 0, and the next SIGN and VERIFY
       match the model
   * - ``fault_import_status_lost``
     - the held status flipped while the result of an IMPORT_PK that has
       stored its key waits: FAULT with ILLEGAL_STATE, the import's slot
       empty and the other slots kept, and the same key imported again
       verifies
   * - ``fault_coal_count_idle``, ``fault_coal_timer_idle``
     - with COAL_COUNT at 8 and two completions counted, a bit of the
       coalescing count, or of the timer while it runs, flipped between
       jobs: IRQ_STATUS.CPL set within 200 cycles, PARITY, the count
       cleared, every slot zeroized as for a fault outside a job, and then
       seven completions raise no interrupt and the eighth does
   * - ``fault_shake_queue_phantom_sign``, ``fault_shake_queue_lost_sign``
     - the SHAKE output queue's level flipped from empty to one beat and from
       one beat to empty ends OK with the model's signature or in FAULT
   * - ``fault_estore_round_read_sign``, ``fault_estore_round_read_plain_sign``, ``fault_estore_round_write_sign``, ``fault_estore_round_parity_sign``
     - the e' store's round register flipped to another written round in a
       read (with and without verify after sign), in a write, or its parity
       bit alone, ends in FAULT with SRAM_DED
   * - ``fault_estore_word_read_plain_sign``, ``fault_arith_round_commit_plain_sign``, ``fault_arith_round_body_plain_sign``
     - without verify after sign, the e' store's read word index flipped in
       a read, and the arithmetic command's round flipped to an earlier round
       just after cel_arith takes a command in the loop that writes e' and in
       the body loop, each end in FAULT or with the model's signature
   * - ``fault_r14_seed_write_truncated``, ``fault_r14_seed_write_fast``
     - design-review row R14 at the top level: in SIGN with verify after sign
       the write of one seed-tree node is undone before the next clock edge,
       for the root, a revealed and a hidden internal node, and a leaf on and
       off the path (the nodes the model's trace gives); each SIGN ends in
       FAULT with nothing of the signature left, or with the model's
       signature, never with another one
   * - ``fault_tree_flag_idle``, ``fault_tree_ded_flag_idle``
     - the Sign-side tree's command fault flag or memory fault flag flipped
       between jobs: exactly one abort with no job, which clears the flag, and
       the key kept. The command fault flag is a corrected upset (CORR_COUNT
       one, no alarm), the memory fault flag a fault outside a job (SRAM_DED
       with ``alarm_o``). The next SIGN then matches the model byte for byte
       with no alarm
   * - ``fault_tree_header_seed_sign``
     - the register select of the Sign-side tree's header emit of dig_chall2
       to the packer turned to the root seed (one bit) in the first cycle of
       the emit, before its first beat, in a SIGN with verify after sign.
       The test checks that the packer was offered a beat under the turned
       select and that the write-channel scan holds the root seed, which the
       model reports as seed-tree node 0. The SIGN ends in FAULT with PARITY,
       zero output bytes and no secret on the write channel
   * - ``fault_pattern_sign``
     - a SIGN over a buffer filled with a pattern and a signature with a zero
       tail: OK writes the model's bytes and nothing past sig_bytes; FAULT
       before the first write, after the first write and at the verify after
       sign (after the zero tail) leaves every byte the engine wrote zero,
       every other byte as it was, and zero output bytes
   * - ``fault_phase_state_expand_sign``, ``fault_phase_state_challenges_sign``, ``fault_phase_state_verify_sign``
     - a job state bit flipped in the expansion, the challenges or verify after
       sign of a SIGN with verify after sign ends in FAULT with ILLEGAL_STATE
   * - ``fault_phase_keccak_challenges_sign``, ``fault_phase_keccak_output_sign``, ``fault_phase_keccak_verify_sign``
     - a shadow Keccak bit flipped in lockstep in the challenges, the output
       writes or verify after sign ends in FAULT with KECCAK
   * - ``fault_phase_parity_challenges_sign``
     - a scoreboard count bit flipped in the challenges ends in FAULT with
       PARITY
   * - ``fault_phase_watchdog_challenges_sign``, ``fault_phase_watchdog_output_sign``, ``fault_phase_watchdog_verify_sign``
     - a unit's count raised with its parity bit in the challenges, the output
       writes or verify after sign ends in FAULT with WATCHDOG
   * - ``fault_idle_state``
     - the job state flipped in two bits between jobs, with a presign parked,
       is a fault outside a job: ILLEGAL_STATE, no bus request and no
       completion, every key kept, the presign discarded and scrubbed
   * - ``fault_idle_lockstep``
     - the sponge's lockstep flag flipped between jobs, after a VERIFY left the
       main and shadow states apart, is a corrected upset: the abort with no
       job clears it, CORR_COUNT one, no alarm, no bus request, every key and
       the presign kept, and the next jobs end as the model says
   * - ``fault_idle_scrub_watchdog``
     - a count raised with its parity bit in the scrub that a load of the
       bound set starts ends that scrub with WATCHDOG as a fault outside a job
       handled as in ``fault_idle_state``
   * - ``fault_idle_lifecycle_invalid``
     - TEST to an invalid lifecycle value between jobs sets LC_CHANGE and
       LC_INVALID, zeroizes every slot and discards the presign
   * - ``corr_idle_seq_state``, ``corr_idle_cmd_valid``, ``corr_idle_cmd_valid_n``, ``corr_idle_board_count``, ``corr_idle_seq_held_copy``, ``corr_idle_jobq_state``, ``corr_idle_jobq_cpl_count``, ``corr_idle_jobq_fetch_count``, ``corr_idle_presign_valid``, ``corr_idle_presign_binding``, ``corr_idle_shake_ctx_valid``, ``corr_idle_slot_policy``, ``corr_idle_param_set``
     - with a KEYGEN key in slot 0, an imported key in slot 3 and a presign
       parked for slot 0, one bit flipped between jobs: the sequencer's job
       state (bit 3), a SHAKE command valid bit and the read register's
       complement bit, a scoreboard count, a copy of the sequencer's held
       flag, the job queue's state (bit 4),
       a completion count copy and a prefetch count, a copy of the presign
       valid bit, the presign binding, a clear SHAKE context valid bit, slot
       0's policy and set 0's sig_bytes. No bus request and no completion
       follows, no alarm, both keys and the presign are kept, CORR_COUNT reads
       exactly one, and the SIGN on the presign, a VERIFY of its message and a
       VERIFY under slot 3 end as the model says, with CORR_COUNT still one
       (design-review row Q2)
   * - ``fault_jobq_held_status_sign``
     - a bit of the status the job queue holds for a SIGN's record, flipped
       in the first cycle after the decision in which the queue holds the
       record, gives FAULT with zero output bytes in the SIGN's own entry,
       PARITY, the keys kept, the model's signature left in the buffer, and
       the KEYGEN behind it ends OK
   * - ``fault_jobq_held_status_n_sign``
     - the same with a bit of the held status complement
   * - ``fault_jobq_held_out_bytes_sign``
     - the same with a bit of the held output byte count
   * - ``fault_jobq_held_tag_sign``
     - the same with a bit of the held tag, and the record's tag reads zero
   * - ``fault_jobq_held_index_sign``
     - the same with a bit of the held ring index, and the record still goes
       to the SIGN's entry with its own index byte
   * - ``fault_w_slice_status_verify``
     - a VERIFY of a signature the model rejects; WREADY is held low while
       its record's first beat waits in the W slice, and bit 0 of the status
       byte there is flipped (INVALID to OK). The beat and the rest of the
       record leave with zero strobes, the entry never reads OK, the record
       is written again with FAULT and CPL_PROD counts it once, PARITY is
       set, every slot is zeroized, and a KEYGEN and a VERIFY behind it match
       the model
   * - ``fault_w_slice_strobe_verify``
     - the same with the strobe of the status byte flipped
   * - ``fault_verdict_tree_equal_verify``, ``fault_verdict_tree_equal_n_verify``
     - a VERIFY of a signature with one seed-node bit flipped, which the model
       rejects; in the cycle after the tree's digest compare, while the
       sequencer takes the answer, one flop of the tree's answer pair is
       flipped. The VERIFY ends INVALID or FAULT, never OK, and a KEYGEN and a
       VERIFY behind it match the model
   * - ``fault_verdict_seq_equal_verify``, ``fault_verdict_seq_equal_n_verify``
     - the same with either flop of the sequencer's copy of the compare, one
       cycle after it took it
   * - ``fault_verdict_parse_invalid_malformed``,
       ``fault_verdict_parse_invalid_n_malformed``,
       ``fault_verdict_seq_invalid_malformed``,
       ``fault_verdict_seq_invalid_n_malformed``
     - the same for a signature whose first v entry equals z: either flop of
       the parser's malformed pair in the first cycle it is set, or either
       flop of the sequencer's copy in the cycle after it took the report
   * - ``fault_verdict_admit_status_truncated``,
       ``fault_verdict_seq_status_truncated``
     - the same for a signature one byte short: a bit of the admission status
       (INVALID) or of the coded job status
   * - ``fault_verdict_tree_equal_vas``, ``fault_verdict_tree_equal_n_vas``
     - a SIGN with verify after sign, with either flop of the tree's answer
       pair flipped after the check's digest compare; the SIGN ends FAULT with
       no signature bytes left, and the jobs behind it match the model
   * - ``fault_w_slice_data_strobe_sign``
     - a SIGN into a buffer at byte 3 of a beat with guard bytes around it;
       WREADY is held low once the signature's first burst address is taken,
       and strobe 0 of its first beat is set in the W slice. The SIGN ends
       with FAULT and PARITY, no byte outside the buffer is written, its
       signature bytes are zero or untouched, its slot is zeroized, and the
       jobs behind it match the model
   * - ``fault_jobq_state_keygen``
     - a bit of the job queue's coded state flipped in the first cycle a
       KEYGEN's completion waits, and again for the next KEYGEN between its
       record's two beats: each ends FAULT with zero output bytes in its own
       entry, PARITY, the KEYGEN's own slot revoked and every other key kept;
       the second record's first write
       reads OK and it is written again with FAULT; then a KEYGEN and a VERIFY
       end OK with no alarm
   * - ``fault_jobq_send_keygen``, ``fault_jobq_flags_keygen``,
       ``fault_jobq_cpl_count_keygen``, ``fault_jobq_fetch_count_keygen``,
       ``fault_jobq_ring_base_keygen``, ``fault_jobq_sum_wait_keygen``
     - the same with a bit of the record write progress, the flags, the
       completion write counts, the prefetch positions, the ring base pair and
       the address step count
   * - ``fault_jobq_sum_copy_keygen``
     - the same with a bit of the second completion address sum: FAULT while
       the completion waits, and between the beats, where the sum holds
       nothing, a record that is the model's and no alarm
   * - ``fault_jobq_cpl_addr_keygen``
     - the same with a bit of the record address pair: while the completion
       waits, where it is still being loaded, no alarm and the model's record;
       between the beats FAULT and a second write
   * - ``fault_jobq_job_parity_keygen``
     - the offered job's parity flipped at both moments, where it holds
       nothing: no alarm and the model's records
   * - ``fault_jobq_job_parity_offered_keygen``
     - the offered job's parity flipped while the job is offered ends the
       KEYGEN FAULT with zero output bytes and PARITY, its slot not written,
       and the ring goes on
   * - ``fault_jobq_desc_pk_addr_keygen``, ``fault_jobq_desc_pk_addr_high_keygen``
     - bit 12 (or 33) of a KEYGEN's public key address flipped in the prefetch
       buffer while the KEYGEN ahead runs: FAULT with zero output bytes and
       its own tag, PARITY, the key of the KEYGEN ahead kept, neither that
       buffer nor the one at the flipped address written, and the ring goes
       on
   * - ``fault_jobq_desc_read_addr_keygen``
     - bit 20 of a KEYGEN's descriptor read address flipped while the read
       request waits and no job is held: the read still goes to the ring
       entry, PARITY is set as a fault outside a job (slot 0 kept), the
       KEYGEN ends OK with the model's public key, and the ring goes on
   * - ``fault_shake_level_lost_sign``
     - the SHAKE output queue's level flipped from one beat to none in round
       2 raises ``alarm_o`` within three cycles and ends the SIGN in FAULT
       with PARITY, zero output bytes and no signature bytes, with its
       completion written within 4,000 cycles of the flip, the slot erased,
       working memory cleared and the ring going on
   * - ``fault_shake_level_phantom_sign``
     - the same with the level flipped from none to one beat
   * - ``fault_shake_queue_full_sign``
     - on an RSDP set with n = 256 and t = 8, whose u' budget is more than
       FIFO P holds, cel_arith backs the squeeze up until the SHAKE output
       queue reads full (its level read through the simulator); a data bit of
       the beat behind the head, flipped the second time the queue is full,
       ends the SIGN as in ``fault_shake_level_lost_sign``
   * - ``fault_presign_bus_error_wait``
     - a stray R beat one cycle after a PRESIGN's status is decided, while its
       completion waits, ends it with BUS_ERROR: nothing parked, no alarm, the
       slot kept, working memory back to its swept state when the SIGN with
       use presign behind it starts, and that SIGN ends NO_PRESIGN; a new
       PRESIGN then signs as the model does
   * - ``fault_presign_bus_error_held``
     - the same with the stray beat 20 cycles into a longer wait, while the
       completions of the jobs before the PRESIGN fill the engine and the
       testbench takes no completion address
   * - ``fault_late_bus_keygen_b``, ``fault_late_bus_keygen_r``
     - a stray B response (or R beat) of ID 1 at three points of a KEYGEN:
       at the job queue with the first beat of its record, 1,000 cycles into
       its program while no data transfer runs, and in the cycle after its
       status is decided with a KEYGEN into the same slot and a SIGN behind
       it. Each KEYGEN ends BUS_ERROR with zero bytes and no alarm, its slot
       is empty in SLOT_INFO and before CPL_PROD counts the record (write
       responses one cycle after the last beat), and the jobs behind it match
       the model
   * - ``fault_late_bus_import_b``, ``fault_late_bus_import_r``
     - the same for IMPORT_PK, with the stray while the program runs sent
       once its key read is done, and an IMPORT_PK into the same slot and a
       valid and a changed signature's VERIFY behind it
   * - ``fault_late_bus_other``
     - late strays on a SIGN (its signature stays as the model's), a VERIFY,
       a KEYGEN into a full slot, an IMPORT_PK of a malformed key and a
       ZEROIZE_SLOT: BUS_ERROR with zero bytes, no alarm and the slots as the
       jobs left them, and the full slot then signs as the model does
   * - ``fault_late_bus_scrub``
     - a load of set 1 during an IMPORT_PK into set 0 discards a presign
       parked on set 1, and a stray B response with the IMPORT_PK's first
       record beat makes the revoke due while that scrub runs: the record
       reads BUS_ERROR, the slot clears after the scrub, the IMPORT_PK into the
       same slot behind it ends OK and its VERIFY passes, with no alarm
   * - ``fault_late_bus_lifecycle``
     - TEST to PROD while the KEY_ZEROIZE of a revoked IMPORT_PK slot runs:
       the engine is idle within 3,000 cycles with LC_CHANGE as the only
       alarm cause, every slot is empty, and an IMPORT_PK and a VERIFY then
       end OK
   * - ``fault_late_bus_keygen_after``, ``fault_late_bus_import_after``
     - a stray one cycle after the window (at the job queue one cycle after
       the record's first beat): RING_ERROR, the record OK as written, the
       slot valid with its policy and no alarm; after RING_RESET the same job
       ends KEY_POLICY and the kept key signs or verifies
   * - ``fault_slice_sign``, ``fault_slice_keygen``, ``fault_slice_verify``
     - the first 40 upsets of the campaign's fixed draw for each job
       (``doc/fault_campaign.rst``), passing only with no escape

In SIGN the message read leaves the DMA read buffer memory unchanged, so the
DMA tests of SIGN hit the signature read back for verify after sign.

cel_arith loads its x vector from the x sources in every cycle, so a flipped
bit of it reaches a product only in the cycle in which the issue stage picks
that element. The ``fault_arith_x_vector_*`` tests in a job find that cycle
from the first cycle of the aimed product by bisection over forked copies of
the run. Each copy holds the flip over part of the product and hashes every
output of cel_arith until 600 cycles after the product ends, and a part
whose hash differs from that of a copy without a flip holds the pick. The
run itself then flips the bit in that one cycle. The copies only place the
upset, and the expected outcome comes from the rules above and the model. A
flip that reaches the product changes the signature or the VERIFY's
recomputed digests, so a SIGN that ends OK with the model's signature, or a
VERIFY that ends OK, fails the test unless CORR_COUNT counts the upset.

The ``fault_phase_*`` tests aim their upset at the job phases of the cover
points (see Covergroups below) from landmarks that the harness sees: the
sequencer's job handshake, the exits of its loops (first, second, body,
verify and path loop in that order), and the first signature write and the
first read of the signature buffer on the bus. The expansion is aimed at 30
cycles after the take, the challenges at 40 cycles after the second loop
ends (the wait for every unit after SMP_CHALL2), the output writes at 60
cycles after the first signature write burst completes and verify after
sign at 60 cycles after the first read of the signature buffer. Each of
these SIGNs runs over a buffer filled with a pattern with no zero byte, and
must leave every byte the engine wrote zero and every other byte as it was. After each fault a KEYGEN, a SIGN with verify
after sign (left out after a watchdog, whose 65,536 cycles already make the
run long) and a VERIFY must match the model. In the coverage build the tests
also read the phase that the cover module gave the alarm and fail when it is
not the one aimed at, so a change in the job's timing cannot move an upset
into another bin unnoticed. The watchdog tests raise the harness's
wall-clock limit to 400 seconds, because the instrumented build needs more
than the usual limit for the watchdog's cycles.

Two CROSS-ID paths
------------------

The PATHS = 2 build is the parameter build ``paths2``, with a simulator
harness and a fault harness of its own. It runs every top-level test of the
shipped build, both seeded runs of ``top_verify_random`` and every fault
test, against the same model and under the names ``param_paths2.<test>``
(``make test-param_paths2.<test>`` runs one, ``make test-param_paths2`` all
of them). ``make ci`` and ``make test`` run the subset ``PATHS2_CI`` below,
and ``make test-paths2`` runs the other tests of the tiny and small sets
outside CI. The four tests on the large sets (``top_r3_sign_large_r``,
``top_sign_large_g``, ``top_r4_shake_busy_large_r`` and
``top_r5_shake_busy_large_g``) take from minutes to a quarter of an hour each
and run in ``make test-paths2-large``. The build ``paths2_lanes4`` passes
lint and the elaboration checks in CI, and its harness is built only on
demand (``make param-build_paths2_lanes4``).

Both LANES = 16 builds, ``lanes16`` with one path and ``paths2_lanes16``
with two, run the same list in CI: ``top_build_smoke``, ``top_keygen``,
``top_ring`` (the mixed ring), and ``top_sign_<set>`` and
``top_verify_<set>`` on each tiny and small set. ``top_sign_<set>`` runs
KEYGEN, SIGN with and without verify after sign from the test seeds and from
the TRNG, and a VERIFY of every signature the engine made.
``top_verify_<set>`` verifies valid signatures, every mutant of the model
(the truncated and extended signatures among them) and a wrong length. Each
job must end as the model says, byte for byte.
The testbench shell passes PATHS to ``cel_top``, and the harness reads core
1's busy flag beside core 0's, so a hand-over ends at the first absorb of
either core.

The fault tests below aim their upset from the state of the build that runs
them, because a cycle count of the one-path schedule misses their target with
two paths:

.. list-table::
   :header-rows: 1

   * - Test
     - Aim
   * - ``fault_parity_round_verify``, ``fault_loop_verify``
     - the second and fourth pass of VERIFY's loop, read from the round
       register: rounds 1 and 3 with one path, and with two paths rounds 2
       and 6, since the loop over round pairs reads only even rounds
   * - ``fault_stale_write_verify``
     - the campaign's flip came 2,051 cycles into a one-path VERIFY, in round
       14 of its loop. Both builds flip the bit once the round register reads
       14, the one-path build from cycle 2,051 on and the paths2 build from
       the doorbell
   * - ``fault_phase_keccak_challenges_sign``, ``fault_phase_keccak_output_sign``, ``fault_phase_keccak_verify_sign``
     - core 0's shadow state is flipped in the third cycle of a permutation
       that runs in lockstep, read from the sponge's permutation counter.
       A count of lockstep cycles fell before a new command's first
       permutation with two paths, where the flipped state was never used

A directed run aimed at a state fails if that state never comes.

The subset in CI reaches every job kind on an RSDP and an RSDP(G) set and
odd t on both tree shapes:

.. list-table::
   :header-rows: 1

   * - Test
     - What it reaches in the paths2 build
   * - ``top_build_smoke``
     - KEYGEN, SIGN with and without verify after sign, PRESIGN then SIGN,
       VERIFY of valid and mutated signatures, IMPORT_PK and ZEROIZE_SLOT on
       tiny-g-f128, and IMPORT_PK, VERIFY and ZEROIZE_SLOT on tiny-r-t128
   * - ``top_verify_tiny_r_t128``, ``top_verify_tiny_g_f128``
     - VERIFY of valid, mutated and wrong-length signatures, IMPORT_PK of
       malformed keys
   * - ``top_p1_odd_t``
     - KEYGEN, SIGN with and without verify after sign, IMPORT_PK and VERIFY
       of valid and changed signatures on four odd-t sets, RSDP and RSDP(G)
       on the truncated and the fast tree
   * - ``top_end_presign_tiny_r_t128``
     - the job-end sweep: PRESIGN then SIGN on RSDP with a VERIFY between
       them that ends INVALID, BUS_ERROR or ABORTED
   * - ``top_sign_slverr``, ``top_keygen_cleanup``
     - BUS_ERROR of a SIGN, BUS_ERROR and ABORTED of a KEYGEN on RSDP(G)
   * - ``top_p1_unrevealed_pair``, ``top_p2_path1_ahead``,
       ``top_p4_malformed_back_to_back``, ``top_p6_late_tree_leaf``
     - review rows P1, P2, P4 and P6 (table below)
   * - every ``fault_path1_*`` test
     - the upsets of core 1, sampler 1 and the storage the second path
       adds, and row P7
   * - every ``fault_arith_x_vector_*`` test
     - an upset of cel_arith's x vector in the pick cycle of its element in
       a commitment and a response product of a SIGN and a product of a
       VERIFY, found from the state of this build, and between jobs

The tests below cover the review rows of the second path. The top-level ones
run in both builds, and the shipped build runs them in its coverage harness.
The upsets of path 1 run in the paths2 fault harness only. Rows P3 and P5 are
cycle figures, which these tests do not measure.

.. list-table::
   :header-rows: 1

   * - Test
     - Row
     - What it shows
   * - ``top_p1_unrevealed_pair``
     - P1
     - on tiny-r-t128, tiny-g-f128 and small-g-t192, messages chosen through
       the model leave both rounds of the first pair, or of the last whole
       pair, unrevealed: SIGN with verify after sign gives the model's
       signature, VERIFY accepts it and rejects it with y of the pair's second
       round changed
   * - ``top_p1_odd_t``
     - P1
     - sets with t = 3, 7, 5 and 9 (both variants, both tree shapes), whose
       last round runs alone, with that round revealed and unrevealed:
       KEYGEN, SIGN with and without verify after sign, IMPORT_PK and VERIFY
       of the signature, of a changed last response and of the model's
       mutants, all against the model. The legal range has no t = 1, so a
       load with t = 1, and one of a fast tree with t = 3, end RANGE as in
       the model and leave set 3 as it was
   * - ``top_p2_path1_ahead``
     - P2
     - SIGN with and without verify after sign on tiny-r-t128 and
       small-g-t192, with the handshake of core 0's squeeze stream into the
       tree held idle in windows of 150 to 400 cycles through the first loop:
       the model's signature, more cycles than the same SIGN unheld, and in
       the paths2 build core 1 busy while core 0 is held
   * - ``top_p4_malformed_back_to_back``
     - P4
     - on tiny-r-t128 and small-g-t192, VERIFYs with a y entry equal to p in
       round 0 (round 1 unrevealed, then revealed), a v entry equal to z in
       round 1 and a set padding bit in round 0 or 1 where the set has one,
       each followed in the same ring by a valid VERIFY under the same key:
       INVALID, then OK, no alarm, the slot kept, and at most 300 cycles from
       the malformed job's completion write to the next first absorb
   * - ``top_p6_late_tree_leaf``
     - P6
     - on the fast-tree sets with t = 5 and t = 9, VERIFYs with the last round
       revealed and unrevealed, under the default memory, slow reads with
       jitter, and fast reads with slow writes. In the paths2 build the
       testbench shell holds the handshake of the tree's own sponge commands
       with core 0 idle for 1,500 cycles from the start of the last pair:
       every VERIFY ends as the model says with no alarm, and with a revealed
       last round the held leaf waits on a core 0 that has no command
   * - ``top_end_malformed_<set>``
     - P4
     - on tiny-r-t128, tiny-g-f128, small-r-f192 and small-g-t192 (odd t),
       fourteen VERIFYs that the model rejects: an entry out of range or a set
       padding bit in rounds 0 to 3, in a middle pair and in the last two
       rounds, a changed cmt_1 of an odd round, seed node of an odd round,
       Merkle node of an even round, tail byte (the salt on the fast tree) and
       dig_chall2, and a sig_len one short. Each is followed back to back by a
       valid VERIFY and a SIGN (every other one with verify after sign) under
       the same key: the model's statuses and bytes, at most 300 cycles from
       the rejected VERIFY's completion write to the next first absorb, no
       alarm and every slot kept
   * - ``top_end_abort_<set>``
     - P4
     - on the same sets, a SIGN with verify after sign aborted at 16 points:
       two in the setup, five in the first loop and three in each of the
       second loop, the tree output and verify after sign, each at a share
       of its phase in a reference run, counted from the round loop probe or
       the job's own bursts. ABORTED with zero output bytes and every written
       byte zeroed, a SIGN on the slot right behind it ends KEY_POLICY and
       writes nothing, the other slots are kept and no alarm is raised. A
       KEYGEN, a SIGN and a VERIFY behind it match the model
   * - ``top_end_bus_error_<set>``
     - P4
     - SLVERR or DECERR on one beat of a SIGN's message (first, middle and
       last beat), of its read-back for verify after sign (header, a body
       round and last beat), of its signature writes (first beat, an odd and
       an even round, last beat) and of its path write, and of a VERIFY's
       header, message, body rounds of both parities and last beat. The job
       ends BUS_ERROR with zero output bytes, a SIGN has its written bytes
       zeroed (none written when the message read failed) and keeps its slot,
       and no alarm is raised. The SIGN and the VERIFY behind it match the
       model, and a VERIFY behind a failed VERIFY starts within 300 cycles
   * - ``top_end_random_<set>``
     - P4
     - twelve ends drawn from the seed, two of each kind: an abort of a SIGN
       with verify after sign at a random share of a random phase, an abort
       of a VERIFY, a VERIFY with a random entry out of range, SLVERR on a
       random read or write beat, and a verify after sign that rejects
       because an entry or a cmt_1 changes in host memory once the read-back
       starts (FAULT, VERIFY_REJECT alone, the slot zeroized). Each runs under
       one of four bus timings (slow and interleaved reads, slow writes and
       responses, sparse ready signals, the default) and is followed by a SIGN
       and a VERIFY against the model
   * - ``top_end_presign_<set>``
     - P4
     - a PRESIGN, then a VERIFY of another slot that stops early (an entry
       out of range in round 0 or in the last round), fails its compare, has
       the wrong sig_len, meets SLVERR in the middle or on the last beat of
       its signature, or is aborted, then a valid VERIFY and a SIGN with use
       presign, all back to back. The SIGN gives the model's signature, except
       after the abort, which discards the presign, so it ends NO_PRESIGN and
       writes nothing
   * - ``top_end_late_verify_<set>``, ``top_end_late_sign_<set>``
     - P4
     - on tiny-r-t128 and tiny-g-f128, an ABORT written in every cycle from
       20 cycles before to 2 after the completion write of a reference VERIFY
       (valid, or with cmt_1 changed), and in every third cycle from 31 before
       for a SIGN with verify after sign. Either outcome is legal, but the
       record, the bytes and the slot must agree with the one that came out,
       and the sweep must see both
   * - ``fault_path1_keccak_main_sign``, ``fault_path1_keccak_shadow_sign``
     - none
     - a bit of core 1's main or shadow state flipped while core 1 runs in
       lockstep, in a SIGN with verify after sign: FAULT with zero output
       bytes, KECCAK alone, the slot erased, working memory cleared, and a
       KEYGEN and a VERIFY after it match the model
   * - ``fault_path1_sample_fifo_sign``
     - none
     - bit 0 of the first word written into sampler 1's F_p FIFO, the start
       of u'[1], flipped before the sampler reads it: the word fails its
       parity at the head of the FIFO, sampler 1 never takes it, and the
       SIGN ends in FAULT with PARITY, as above
   * - ``fault_path1_sample_buffer_sign``
     - none
     - bit 3 of sampler 1's F_p bit buffer, flipped while the sampler runs
       with more than 16 bits in it: the buffer fails its parity and the
       SIGN ends in FAULT with PARITY alone, as above
   * - ``fault_path1_tree_cmt1_sign``, ``fault_path1_tree_hold_sign``
     - none
     - in cel_tree, a data bit of core 1's cmt_1 holding register while it
       holds core 1's cmt_1, or of the word at the read index of core 1's
       squeeze holding buffer while the buffer holds data: FAULT with PARITY
       alone, as above
   * - ``fault_path1_seq_shake_cmd_sign``,
       ``fault_path1_seq_shake_parity_sign``,
       ``fault_path1_seq_shake_valid_sign``,
       ``fault_path1_seq_sample_cmd_sign``,
       ``fault_path1_seq_sample_valid_sign``
     - none
     - in the sequencer's command register to core 1 or to sampler 1, while
       it holds a command, a payload bit, the payload parity bit or one bit
       of the valid pair: FAULT with PARITY alone, as above
   * - ``fault_path1_count_shake_sign``, ``fault_path1_count_sample_sign``
     - none
     - a clear bit of the scoreboard count of UNIT_SHAKE1 or UNIT_SAMPLE1
       set while that unit has commands outstanding: FAULT with PARITY
       alone, as above
   * - ``fault_path1_tree_hold_pointer_sign``,
       ``fault_path1_tree_cmt1_valid_sign``, ``fault_path1_tree_cores_sign``
     - none
     - in cel_tree, bit 0 of the read pointer of core 1's squeeze holding
       buffer while the buffer holds words, the complement bit of core 1's
       cmt_1 valid pair while the register holds a value, or the core of the
       running command while it names core 1 and core 1's buffer holds
       words: FAULT with PARITY alone, as above
   * - ``fault_path1_arith_slot_v_sign``
     - none
     - in cel_arith, the v buffer copy of result slot 2 or 3 while the slot
       holds a result of AR_COMMIT or AR_RESPONSE_STORED: FAULT with
       SRAM_DED alone, as above
   * - ``fault_path1_tree_capture_sign``,
       ``fault_path1_tree_capture_core0_sign``
     - none
     - in cel_tree's SeedLeaves, bit 0 of core 1's capture address or of
       core 0's capture word count in the 40th cycle in which that core
       captures: FAULT with PARITY alone, as above
   * - ``fault_path1_tree_cores_idle``
     - P7
     - each register of cel_tree's cores of the running command flipped
       between jobs: the abort with no job restores it, CORR_COUNT reads one,
       no alarm and the key kept. A SIGN with verify after sign and a VERIFY
       after it then match the model and raise no alarm

After each ring the ``top_end_*`` tests also check that neither SHAKE core
was busy in the cycle of a completion's AW handshake or the cycle before
(under the default bus timing), that STATUS.IDLE returns with RUNNING clear,
and that no burst is outstanding. A job's status is decided and both paths
are stopped before its record is written, and the next job's first absorb
comes about 70 cycles after that write, so a path left running at the end of
a job shows there. The phases of the abort sweeps are counted from the
harness's round loop probe, as in ``top_p2_path1_ahead``, and from the job's
own bursts. In the simulator's build, with two jobs on a machine shared with
other runs, the 24 tests took 46 to 153 seconds each and 2,317 seconds in all
in the shipped build (``make test-top_end_<...> TEST_BUILD=fast``), and 54 to
145 seconds each and 2,403 seconds in all in ``paths2`` (``make
test-param_paths2.top_end_<...>``).
CI runs five of them in the shipped build (the malformed, abort, bus-error
and presign sweeps on tiny-r-t128, and the malformed sweep on small-g-t192,
whose t is odd) and the presign sweep on tiny-r-t128 in ``paths2``. ``make
test-job-end`` runs the other nineteen in both builds, and ``make
test-paths2`` the other four of ``paths2``.

On revision da0d674, with two jobs on a machine shared with other runs, the
two harnesses of ``paths2`` built in 23 and 40 seconds and its 216 tests
passed in 33 minutes, 3,926 seconds of test time. The longest test,
``top_stress_w_backpressure``, took 154 seconds. In ``make
test-paths2-large`` on revision 97413ef ``top_r3_sign_large_r`` and
``top_sign_large_g`` pass. ``top_r5_shake_busy_large_g`` misses core 0's 85%
target and is a listed known issue.

The hold in ``top_p2_path1_ahead`` is a force in the testbench shell on the
tree's ports, not an input of the engine. Nothing at the ports can slow path
0 in the first loop, because the loop moves no byte over AXI. A hold starts
only after a cycle in which core 0 offered no beat, so neither side sees a
beat withdrawn.

The hold in ``top_p6_late_tree_leaf`` is a force of the same kind on the
sponge command handshake between the tree and core 0. It starts only in a
cycle in which the tree offers core 0 no command, once per round loop, and
does nothing in the shipped build.

Unit tests
----------

``shake_*``, ``sample_*``, ``arith_*``, ``tree_*``, ``dma_*``, ``jobq_*``,
``csr_*`` and ``prim_*`` exercise each unit with random stalls on every
stream, aborts and resets in mid-command, and planted errors (shadow-state
flips, SECDED single and double errors, unwritten and misaddressed memory
words, reference-tree upsets, job queue register upsets). ``shake_empty``
and ``sample_empty`` flip buffers, FIFO words and command registers that hold
nothing, expect no flag and reference-exact output from the next commands,
and in cel_shake flip the flags and levels that guard them, which must be
flagged. ``tree_parity`` also flips a reference-tree node while its side is
idle, which must raise no fault until the next cover query uses the tree.
The tree's testbench, which every ``tree_*`` test but ``tree_shake`` runs,
counts the sponge commands that the tree has issued to each core and not yet
seen done, and fails when the tree's done comes while any is owed.
``tree_sign_faults``, ``tree_paths2_sign_faults`` and the shorter list of
``tree_verilator`` also upset the Sign side in the middle of an emit, after a
random number of its beats, with the side's own assertions off until the
abort:

* the register select of the header emit of dig_chall2 to the packer,
  turned to TREG_SEED and to TREG_SEED_E;
* the destination of an emit of seed_e or of the root seed to the sponge,
  turned to the packer;
* the complement destination bit of the header emit;
* the emit kind of a released seed node, turned to a register emit, so the
  root seed would be read.

The testbench loads both secrets with bytes from 0x80 to 0xFF and every
public register with bytes from 0x01 to 0x7F, so a packer byte after the
upset with the value of any secret byte counts as a leak. Each upset must
raise ``fault_o`` and put no secret byte on the packer stream, and after the
abort the flag must be low and the next header emit must leave whole. Two
controls run first: the header emit without an upset leaves whole with no
fault, and a public register holding a copy of the root seed, emitted to the
packer, shows the scan finding exactly its bytes.

``jobq_*_upset`` flips every checked register of the job queue at three
moments of a waiting completion (its first waiting cycle, the offered command
and between the record's beats), flips the empty storage while no job is held
and expects no fault, flips each field, parity bit and flag copy of the
prefetched descriptor at the head, and flips either copy of an offered or
waiting descriptor read address. Each unit also runs in a Verilator build,
which the coverage target reuses.
``formal_twin_*`` run the SVA twins of the proofs in ``formal/``.

The ``arith_basic_*``, ``arith_large_*``, ``arith_edge_*``, ``arith_r1_*`` and
``arith_row_pairs_*`` rounds carry no planted error, and each of these tests
fails when the unit's fault output rises while its rounds run.

``arith_row_pairs_l16`` runs the W products two rows a cycle against the
testbench's reference on small-g-t192 and on two sets with an odd m (m = 7
with 17 columns, m = 127 with 128 columns), so the last pair holds one row.
It fails when a set issues no pair at LANES = 16 or any pair at LANES 4 and
8 (``_l4``, ``_l8``). It then aborts pass A among its rows on both odd sets
and in its drain on the m = 7 set, and the rounds after each abort must be
exact. Every other
``arith_*_l16`` and ``arith2_*_l16`` test runs the RSDP(G) W products in
pairs too, ``arith2_pairs_l16`` with both paths' elements back to back.

The DMA tests run against an AXI subordinate model that checks the burst
rules, WLAST and the hold of every presented payload.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``dma_random``, ``dma_outstanding``, ``dma_isolation``
     - random reads and writes at any alignment with random stalls, eight
       read bursts outstanding, a stalled descriptor consumer that does not
       hold up data reads
   * - ``dma_errors``, ``dma_protocol``
     - SLVERR and DECERR on reads and writes, stray R and B responses with a
       transfer running and with none, early and missing RLAST
   * - ``dma_abort``, ``dma_reset``, ``dma_buffer``, ``dma_slice``
     - aborts and resets with bursts outstanding, SECDED upsets in the read
       buffer, the R slice at full rate and under early RLAST
   * - ``dma_wready``
     - 4 KiB writes at full rate (a run of 16 or more W beats back to back),
       random and long WREADY stalls that hold the first and the last beat of
       bursts, no cycle without a beat inside a burst, and aborts with a data
       beat in the W slice's skid entry, which leaves with zero strobes
   * - ``dma_stray_slice``
     - a stray R and a stray B with the ID of a burst still offered on AR or
       AW: reported on ``bus_error_o`` with no data transfer running, or
       failing the data transfer that runs, while the held burst completes
       cleanly once the bus takes it
   * - ``dma_stall``
     - R, then W and B, stop mid-burst with bursts outstanding: the stall
       comes BUS_BOUND cycles after the last handshake, the DMA reads idle
       with transfers abandoned, no new burst is offered, late responses
       reach no client and report no stray, and after a reset of the DMA and
       the memory together random traffic completes exactly
   * - ``dma_stall_request``
     - AR, then AW, taken once and then held until after the stall, with a
       request offered and more waiting behind it: only the offered request
       goes out once the address channel takes again, W carries exactly the
       beats of the bursts AW took, ``abandoned_o`` falls once they are
       answered, and no late beat reaches a client
   * - ``dma_stall_edge``
     - a descriptor read and a completion write requested around the cycle
       before a stall, one cycle later in each round: no request is first
       offered on AR or AW once the bus is stalled
   * - ``dma_stray_pad``
     - a data burst cut by RLAST on its first beat as the only one owed, a
       stray R beat while the DMA pads it, and AR taking the next burst while
       that beat waits in the R slice: the beat counts as one stray, the read
       fails, and at most eight reads are outstanding

Cover points
------------

The top-level harness and the fault harness are built with Verilator's line,
branch and covergroup points, and ``make test`` runs each top-level and fault
test once in them, so a passing run leaves its data. ``make coverage`` runs
the unit testbenches and any of those tests that left no data, and merges the
results. Every unit (the files
``rtl/<unit>*.sv`` of cel_shake, cel_sample, cel_arith, cel_mat, cel_tree,
cel_pack, cel_seq, cel_jobq, cel_dma, cel_keys and cel_csr) needs 90% of its
line points and 90% of its branch points on its own. The primitives, the top
and the packages count in the total only. The target prints a table per unit
and per file, and writes annotated sources for closure.

The runs are every top-level test except the four on the large sets (ten
minutes or more each, and the small sets run the same programs), every fault
test except ``fault_slow_bus_verify`` (its 70,000-cycle read latencies do not
finish inside the test's wall-clock limit in the instrumented build), and the
unit testbenches' coverage runs. Tests listed in ``dv/known_issues.txt`` are
left out.

Exclusions and holes are listed in ``dv/coverage_waivers.txt``, each with its
reason. A line exclusion names ``rtl/FILE.sv:FIRST-LAST`` (or one line) and its
reason, and the lines below it hold the text of the range's first line after
``first:`` and of its last line after ``last:``. A point is excluded when every
line it stands for lies in the range. An if arm and its else arm are both
reported on the line of the if, and each stands for its own lines.
``make coverage-waivers`` checks every exclusion against the RTL without
coverage data, and ``make lint`` runs it. ``make coverage`` makes the same check
before it merges the runs. Either fails on an exclusion whose first or last
line no longer holds the recorded text, and names the lines where that text now
lies. A hole names a covergroup bin, or a pattern of bins. The target fails
when a unit is below 90% in either figure, when a run leaves no data, when a
bin is neither hit nor listed, and when a listed line matches no bin that is
still a hole, so the list cannot go stale.

Covergroups
~~~~~~~~~~~

``dv/top/cel_cover.sv`` binds itself into ``cel_top_tb`` in the coverage
builds only. It decodes the APB writes (ring, parameter-set and ABORT
registers), the descriptors as the engine reads them on AR and R with ID 0,
the completions as it writes them on AW and W with ID 0, and the reads of
ALARM_CAUSE. The job phase is the one internal state it reads, from the job
and command ports of ``cel_seq`` (``u_dut.u_seq``).

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled
   * - ``cg_job``
     - job kind (six opcodes, any other opcode, a failed descriptor read) x
       completion status
     - every completion write
   * - ``cg_set``
     - variant x tree shape x lambda
     - SIGN and VERIFY completions with OK, from the set's PS_MODE at its load
   * - ``cg_message``, ``cg_signature``
     - buffer address mod 8 x length mod 8 (message length; sig_bytes written
       by SIGN, sig_len read by VERIFY)
     - SIGN and VERIFY completions with OK
   * - ``cg_fault``
     - ALARM_CAUSE bit x job phase (idle, start checks, expansion, round
       loops, challenges, output, verify after sign)
     - the first read of each ALARM_CAUSE bit while ``alarm_o`` is high
   * - ``cg_abort``
     - job phase at the abort
     - completions with ABORTED
   * - ``cg_ring``
     - a completion past the last entry, a completion with the phase bit set,
       a doorbell that leaves RING_SIZE jobs uncompleted, RING_SIZE
       completions not consumed
     - doorbells and completion writes
   * - ``cg_presign``
     - discard by KEYGEN, PRESIGN, plain SIGN, FAULT, ABORTED, ZEROIZE_SLOT
       of the bound slot, a load of the bound set, a lifecycle change, and
       consumption by SIGN with use presign
     - the fall of ``presign_valid_o``

The phase starts at the job handshake and moves on the sequencer's command
handshakes, and it stops at the first ``unit_abort_o`` of the job:

* start checks: from the job handshake to the first phase command;
* expansion: KEY_SELECT, KEY_READ_SK, KEY_STORE_SK, MAT_TAG_CHECK,
  MAT_EXPAND_V, MAT_EXPAND_W, AR_KEYGEN_SYN;
* round loops: TR_SEED_LEAVES, TR_ROUND_SEED, TR_LEAF, AR_COMMIT,
  AR_RESPONSE, AR_RESPONSE_STORED, AR_VERIFY_ZERO;
* challenges: the message read, TR_EMIT_CHALL1_IN, AR_CHALL1_LOAD,
  SMP_FP_STAR, SMP_CHALL2, TR_REF_BUILD;
* output: the first DMA write that is not a zero fill, after which only
  MAT_TAG_CLEAR of a SIGN with verify after sign moves on;
* verify after sign: from that MAT_TAG_CLEAR to the next data write (the path
  seeds).

An alarm that rises within 64 cycles after a job's result, with no lifecycle
change in that time, is given the phase the job ended in.

Tests for the cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_cover_sets``
     - the six variant, tree and lambda combinations that only the large
       sets or no test set have, on small descriptors: KEYGEN, SIGN (with
       verify after sign on every other set) and VERIFY of a valid and a
       flipped signature against the model
   * - ``top_cover_buffers``
     - eight RSDP sets whose sig_bytes take every value mod 8, with the
       message and the signature of VERIFY jobs at every offset mod 8 and
       every message length mod 8, on a ring of eight that wraps past index 64
   * - ``top_cover_abort_phases``
     - SIGN aborted in its read-back for verify after sign, PRESIGN aborted in
       its round loop and IMPORT_PK aborted in its key read: ABORTED, no
       signature bytes, the signing slot zeroized, no alarm
   * - ``top_cover_lifecycle_phases``
     - TEST to PROD in the signature writes and in verify after sign, TEST to
       an invalid value in the first loop, the message read, the signature
       writes and verify after sign, and TEST to PROD in a PRESIGN and an
       IMPORT_PK: FAULT, no signature bytes, LC_CHANGE (and LC_INVALID), every
       slot zeroized
   * - ``top_cover_presign_rules``
     - ZEROIZE_SLOT and set loads of another slot or set keep a parked
       presign and those of the bound slot or set discard it, and a PRESIGN parked
       afterwards gives the model's signature
   * - ``top_cover_presign_bus_error``
     - a stray R beat ends a PRESIGN with BUS_ERROR, which keeps its slot and
       parks nothing, so SIGN with use presign ends NO_PRESIGN. A new PRESIGN
       then signs as the model does

Results
~~~~~~~

Measured by ``make coverage`` within ``make ci`` on revision e9c9397, after the exclusions of ``dv/coverage_waivers.txt``
(10 line exclusions, each checked against the text of its lines, and 13
covergroup holes). 319 of the 357 cover-point bins were hit, and each of the
other 38 is a listed hole.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - cel_shake
     - 100.0% (107 of 107)
     - 98.8% (164 of 166)
   * - cel_sample
     - 100.0% (48 of 48)
     - 98.4% (126 of 128)
   * - cel_arith
     - 94.2% (195 of 207)
     - 95.5% (443 of 464)
   * - cel_mat
     - 100.0% (102 of 102)
     - 96.6% (170 of 176)
   * - cel_tree
     - 96.8% (240 of 248)
     - 96.5% (355 of 368)
   * - cel_pack
     - 96.7% (89 of 92)
     - 95.1% (135 of 142)
   * - cel_seq
     - 99.7% (600 of 602)
     - 94.1% (175 of 186)
   * - cel_jobq
     - 94.9% (56 of 59)
     - 97.3% (144 of 148)
   * - cel_dma
     - 100.0% (76 of 76)
     - 98.9% (176 of 178)
   * - cel_keys
     - 96.2% (51 of 53)
     - 100.0% (92 of 92)
   * - cel_csr
     - 100.0% (176 of 176)
     - 98.6% (207 of 210)
   * - total, with primitives, top and packages
     - 97.6% (1779 of 1823)
     - 96.5% (2234 of 2314)

The functional points we track by test, outside the covergroups, are: a
revealed round that starts a cover node and one inside it; each malformed
class; a budget consumed to its last byte (``top_budget``, ``top_sign_budget``);
chall2 ones clustered at either end of a non-power-of-two t
(``sample_chall2``, ``top_sign_chall2_ends``); eight read bursts outstanding
(``dma_outstanding``); an abort with bursts outstanding (``top_abort``,
``top_sign_abort``); SLVERR in mid-message (``top_slverr``,
``top_sign_slverr``); W held off on the first and the last beat of a burst
and between the two beats of a completion record, which the test counts
(``top_stress_w_backpressure``).

Planned
-------

* The campaign's tree group flips bits of written words only. Dropped
  seed-tree writes are run by name in ``fault_r14_seed_write_*``.
* Only a set with n = 256 fills the SHAKE output queue in a SIGN
  (``fault_shake_queue_full_sign``). No squeezed byte goes to the bus, so a
  slower AXI channel does not fill it on the small sets.
