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
     - load results and derived sizes, the register map, job-start checks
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
   * - ``top_r1`` to ``top_r13`` rows
     - the design-review cases named in ``design_review.rst``
   * - ``top_sign``, ``top_r10_presign_parked``
     - SIGN from test seeds and from the TRNG, with verify after sign, from a
       parked PRESIGN, a short buffer, NO_PRESIGN, against the model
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
     - in each parameter build, KEYGEN, SIGN with verify after sign and
       VERIFY against the model, a ring of every job kind, the last slot and
       slot KEY_SLOTS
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
and raise SEC_COUNT.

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
       SEC_COUNT of one or more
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
       is set, every slot is zeroized and the parked presign is discarded and
       scrubbed
   * - ``fault_result_status_sign``
     - the decided status flipped in that cycle ends the SIGN in FAULT with
       ILLEGAL_STATE, zero output bytes and the signature overwritten
   * - ``fault_stale_read_sign``, ``fault_stale_write_verify``, ``fault_count_start_verify``
     - single upsets the campaign or its slices found mishandled, run again by
       name, bit and cycle; each must end OK with the model's result or in
       FAULT, with the jobs after it ending normally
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
       cycles, PARITY, every slot zeroized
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
   * - ``fault_pattern_sign``
     - a SIGN over a buffer filled with a pattern and a signature with a zero
       tail: OK writes the model's bytes and nothing past sig_bytes; FAULT
       before the first write, after the first write and at the verify after
       sign (after the zero tail) leaves every byte the engine wrote zero,
       every other byte as it was, and zero output bytes
   * - ``fault_slice_sign``, ``fault_slice_keygen``, ``fault_slice_verify``
     - the first 40 upsets of the campaign's fixed draw for each job
       (``doc/fault_campaign.rst``), passing only with no escape

In SIGN the message read leaves the DMA read buffer memory unchanged, so the
DMA tests of SIGN hit the signature read back for verify after sign.

Unit tests
----------

``shake_*``, ``sample_*``, ``arith_*``, ``tree_*``, ``dma_*``, ``jobq_*``,
``csr_*`` and ``prim_*`` exercise each unit with random stalls on every
stream, aborts and resets in mid-command, and planted errors (shadow-state
flips, SECDED single and double errors, unwritten and misaddressed memory
words, reference-tree upsets). Each unit also runs in a Verilator build,
which the coverage target reuses. ``formal_twin_*`` run the SVA twins of the
proofs in ``formal/``.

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

Exclusions and holes are listed in ``dv/coverage_waivers.txt``, one line each
with its reason. A line exclusion names ``rtl/FILE.sv:LINE`` (or a range). A
hole names a covergroup bin, or a pattern of bins. The target fails when a
unit is below 90% in either figure, when a run leaves no data, when a bin is
neither hit nor listed, and when a listed line matches no bin that is still a
hole, so the list cannot go stale.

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

Measured with ``make coverage JOBS=3``, after the exclusions below. The run
of the 111 top-level and fault runs took 19 minutes with three jobs, with the
unit testbenches already built. The cel_seq figure counts few of the case
items of the instruction decode in ``cel_seq_issue.sv`` (16 of 48 lines),
because Verilator counts no case item that returns from inside a function.
Those items run in every job, and no exclusion covers them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - cel_shake
     - 100.0% (104 of 104)
     - 98.1% (151 of 154)
   * - cel_sample
     - 100.0% (42 of 42)
     - 99.1% (113 of 114)
   * - cel_arith
     - 97.5% (154 of 158)
     - 97.3% (393 of 404)
   * - cel_mat
     - 100.0% (75 of 75)
     - 95.6% (130 of 136)
   * - cel_tree
     - 96.6% (225 of 233)
     - 97.6% (322 of 330)
   * - cel_pack
     - 96.7% (87 of 90)
     - 94.0% (126 of 134)
   * - cel_seq
     - 93.8% (514 of 548)
     - 98.1% (159 of 162)
   * - cel_jobq
     - 93.0% (40 of 43)
     - 95.7% (90 of 94)
   * - cel_dma
     - 100.0% (63 of 63)
     - 97.3% (146 of 150)
   * - cel_keys
     - 96.2% (50 of 52)
     - 100.0% (82 of 82)
   * - cel_csr
     - 100.0% (160 of 160)
     - 98.3% (177 of 180)
   * - total, with primitives, top and packages
     - 95.8% (1550 of 1618)
     - 97.0% (1924 of 1984)

Exclusions and holes
~~~~~~~~~~~~~~~~~~~~

``dv/coverage_waivers.txt`` holds 25 lines: 8 line exclusions and 17 covergroup holes.

.. list-table::
   :header-rows: 1

   * - Points or bins
     - Reason
   * - ``rtl/cel_tree_pkg.sv:30-32``
     - Verilator counts no case item that returns from inside a function, and each item here runs in every job of its lambda
   * - ``rtl/cel_tree_pkg.sv:38-40``
     - Verilator counts no case item that returns from inside a function, and each item here runs in every job of its lambda
   * - ``rtl/cel_tree_pkg.sv:48-50``
     - Verilator counts no case item that returns from inside a function, and each item here runs in every job of its lambda
   * - ``rtl/cel_tree_pkg.sv:58-60``
     - Verilator counts no case item that returns from inside a function, and each item here runs in every job of its lambda
   * - ``rtl/cel_tree_pkg.sv:68-70``
     - Verilator counts no case item that returns from inside a function, and each item here runs in every job of its lambda
   * - ``rtl/cel_tree_build.sv:73-75``
     - Verilator counts no case item that returns from inside a function, and each item here runs in every job of its lambda
   * - ``rtl/cel_pack_parse.sv:332``
     - PK_PARSE_ZERO is issued by no sequencer program, and cel_pack has no testbench of its own
   * - ``rtl/cel_pack_parse.sv:350-354``
     - PK_PARSE_ZERO is issued by no sequencer program, and cel_pack has no testbench of its own
   * - ``cg_job.kind_x_status.bad_opcode_x_[!b]*``
     - An unknown opcode fails the first start check, so it ends BAD_JOB and with no other status
   * - ``cg_job.kind_x_status.bad_opcode_x_bus_error``
     - An unknown opcode fails the first start check, so it ends BAD_JOB and with no other status
   * - ``cg_job.kind_x_status.unreadable_x_*``
     - A descriptor read that fails ends BUS_ERROR with a zero tag, and with no other status
   * - ``cg_job.kind_x_status.*_x_invalid``
     - INVALID is a result of VERIFY and IMPORT_PK only
   * - ``cg_job.kind_x_status.*_x_no_presign``
     - NO_PRESIGN is a result of SIGN with use presign only, and the specification gives the flag no meaning for other opcodes
   * - ``cg_job.kind_x_status.zeroize_slot_x_[afb]*``
     - ZEROIZE_SLOT decides its status within a few cycles of its start, too soon for an ABORT write, a stray beat or a lifecycle change aimed from the harness
   * - ``cg_job.kind_x_status.zeroize_slot_x_key_policy``
     - ZEROIZE_SLOT has no slot-state check, so it does not end KEY_POLICY
   * - ``cg_*.*start_checks``
     - The start checks last a few cycles before the first command, and no ABORT write, lifecycle change or upset is aimed into them
   * - ``cg_fault.cause_x_phase.*_x_idle``
     - Not reached with no job running: budget, Keccak, watchdog and verify-after-sign faults need a running job, and no test plants a state or memory upset between jobs
   * - ``cg_fault.cause_x_phase.budget_x_output_writes``
     - The body loop resamples exactly the streams of the second loop, which already passed their budgets
   * - ``cg_fault.cause_x_phase.budget_x_verify_after_sign``
     - Verify after sign resamples the expansion and challenge streams that the SIGN already sampled within budget
   * - ``cg_fault.cause_x_phase.verify_reject_x_[!v]*``
     - VERIFY_REJECT is raised by verify after sign only
   * - ``cg_fault.cause_x_phase.illegal_state_x_[cev]*``
     - Not reached: the state and PC upset tests flip their bit in the round loops and the output writes only
   * - ``cg_fault.cause_x_phase.keccak_x_[cov]*``
     - Not reached: the Keccak upset tests flip the state during expansion and the round loops only
   * - ``cg_fault.cause_x_phase.parity_x_challenges``
     - Not reached: the parity upset tests flip their counter in expansion, the round loops, output and verify after sign only
   * - ``cg_fault.cause_x_phase.watchdog_x_[cov]*``
     - Not reached: the watchdog tests raise a count in expansion and the round loops only

The functional points we track by test, outside the covergroups, are: a
revealed round that starts a cover node and one inside it; each malformed
class; a budget consumed to its last byte (``top_budget``, ``top_sign_budget``);
chall2 ones clustered at either end of a non-power-of-two t
(``sample_chall2``, ``top_sign_chall2_ends``); eight read bursts outstanding
(``dma_outstanding``); an abort with bursts outstanding (``top_abort``,
``top_sign_abort``); SLVERR in mid-message (``top_slverr``,
``top_sign_slverr``).

Planned
-------

* The campaign's tree group flips bits of written words only. Dropped
  seed-tree writes are run by name in ``fault_r14_seed_write_*``.
* No SIGN in this harness leaves two beats in the SHAKE output queue, so a
  flipped beat behind the head is run only in the SHAKE unit tests.
