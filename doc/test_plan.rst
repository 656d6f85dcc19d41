Test plan
=========

We check the engine at two levels. The top-level harness in ``dv/top`` drives
``cel_top`` through its ports, with a host-memory model on AXI, a TRNG model
and a firmware driver built on ``sw/cel_regs.h``. Every verdict, key and
output byte is compared with the C++ model in ``dv/model``, which follows the
specification and uses OpenSSL for SHAKE. The hardest units also have
testbenches of their own, each with a reference written from the
specification. Tests use fixed seeds and start from a random state.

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
   * - ``top_r1`` to ``top_r13`` rows
     - the design-review cases named in ``design_review.rst``
   * - ``top_sign``, ``top_r10_presign_parked``
     - SIGN and PRESIGN against the model; listed known issues until their
       programs exist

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
   * - ``fault_slice_sign``, ``fault_slice_keygen``, ``fault_slice_verify``
     - the first 40 upsets of the campaign's fixed draw for each job
       (``doc/fault_campaign.rst``), passing only with no escape

The DMA read buffer has no SIGN test. SIGN's message read leaves every word of
the buffer memory unchanged, so no word there can carry an error into a SIGN.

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
class; a budget consumed to its last byte; chall2 ones clustered at either end
of a non-power-of-two t (``sample_chall2``); eight read bursts outstanding
(``dma_outstanding``); an abort with bursts outstanding; SLVERR in mid-message.

Planned
-------

These wait for the Sign program and presign:

* Sign against the model for every set, with and without verify after sign,
  and the signature bytes zeroed after a fault (rows R3, R4, R6, R9);
* the SHAKE-busy figure in Sign's round loop on large-r;
* a lost seed-tree write in SIGN with verify after sign ends in FAULT, not OK
  (row R14, shown today at unit level by ``tree_sign_faults``);
* a parked presign survives VERIFY and an ABORTED job of another slot
  discards it, so SIGN with use presign ends NO_PRESIGN (rows R10 and R16).
