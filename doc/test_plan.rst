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
     - a command register's parity bit flipped in the one cycle in which a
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

The coverage target reads Verilator's line and branch points of every RTL file
and needs 90% of each. The functional points we track by test are: both
variants, both tree shapes and all three lambda values in VERIFY; a
revealed round that starts a cover node and one inside it; each malformed
class; a budget consumed to its last byte (``top_budget``, ``top_sign_budget``);
chall2 ones clustered at either end of a non-power-of-two t
(``sample_chall2``, ``top_sign_chall2_ends``); eight read bursts outstanding
(``dma_outstanding``); an abort with bursts outstanding (``top_abort``,
``top_sign_abort``); SLVERR in mid-message (``top_slverr``,
``top_sign_slverr``).

Planned
-------

* A lost seed-tree write in SIGN with verify after sign (row R14) is shown at
  unit level by ``tree_sign_faults``. No top-level test drops a write, and
  the campaign's tree group flips bits of written words only.
