Celandine-PQC microarchitecture
===============================

The engine is one clock domain with eleven units under ``cel_top``. cel_seq
runs one job at a time and drives every other unit through a command port.
Data moves between units on valid/ready streams that ``cel_top`` wires point
to point. The port lists in ``rtl/cel_*.sv`` and the types in ``cel_pkg`` are
the contract between units.

.. code-block:: text

            APB4                 TRNG 32b        lc_state_i
              |                     |                |
          +---v---------------------v----------------v--+
          |                 cel_csr                      |---> irq_o, alarm_o
          +--+-------------------+-----------------------+
             | sets, ring regs   | cfg, random bytes
   +---------v--+   jobs   +-----v-----+   commands    +-----------+
   |  cel_jobq  |<-------->|  cel_seq  |-------------->| all units |
   +-----+------+ results  +-----------+               +-----------+
         | descriptors, completions
   +-----v------+  sig, pk bytes +----------+  packed    +-----------+
   |  cel_dma   |<-------------->| cel_pack |----------->| cel_shake |<-- cel_keys
   +-----+------+  msg bytes ------------------------->  +-----+-----+
         | AXI4 64b                  ^ elements              | squeeze
                              +------+-----+  e', u'   +-----v------+
                              | cel_arith  |<----------| cel_sample |
                              +------+-----+           +------------+
                                     | rows, v
                              +------v-----+           +------------+
                              |  cel_mat   |           |  cel_tree  |<--> cel_shake, cel_pack
                              +------------+           +------------+

Conventions
-----------

* Every stream is valid/ready. A beat moves when both are high. Valid never
  drops and the payload never changes until the beat moves.
* A byte stream beat (``bs_beat_t``) carries 1 to 8 bytes in its low bytes,
  byte 0 first. Only the final beat of a transfer may carry fewer than 8
  bytes, and it carries ``last``.
* An element stream beat (``es_beat_t``) carries 1 to 4 elements,
  ``elem[0]`` first. The final beat of a vector carries ``last``.
* A command port accepts a command when valid and ready are high. A unit
  executes its commands in order and pulses ``done_o`` for one cycle per
  command. A result (``equal_o``, ``tag_hit_o``, ``invalid_o``) is valid in
  the cycle of the matching ``done_o``. Units with independent engines
  (cel_sample's three samplers, cel_pack's parser and packer) may complete
  out of order and report at most one ``done_o`` per cycle.
* ``abort_i`` is held by cel_seq for at least four cycles. While it is high a
  unit drops its queued and running commands without a ``done_o``, holds its
  output valids low and its input readies high, and returns to idle. Memory
  contents stay unless a clear command follows.
* ``cfg_i`` is the running job's parameter set with its derived values. It is
  stable while a job runs.
* Producers and consumers of a transfer get their commands from cel_seq. The
  sequencer issues the consumer's command no later than the producer's, so a
  stream never waits on a command that is not yet issued.
* A RAM wrapper (``cel_ram_1p``, ``cel_ram_2p``) takes addresses below its
  depth only. The two-port wrapper must not read the word it writes in the
  same cycle, because the SG13G2 two-port macros have no conflict handling
  and return undefined data there. Assertions in the wrappers check both.

cel_seq
-------

cel_seq takes a job from cel_jobq, validates it (the order of checks is in
the interface specification), runs its microcode program and returns one
result. A microcode word issues one command to one unit, or waits, or
branches, or moves the signature write cursor. The scoreboard counts the
commands issued to each unit and not yet done; a wait names the units that
must reach zero. A word whose ``prev`` bit is set issues its command for round
``round - 1``, which is how both Sign loops finish one round while the next
one starts.

The program counter is three base-15 digits, each held as a ``D3_CODE`` word,
so the ROM has room for 3,375 words (about 320 are used, 480 with two
paths). A linear copy of the address is kept beside the digits, and branch
targets and program entry points are given in both forms, so the digit decode
is off the fetch path.
The current word is held in a register. Two copies of the ROM read the next
word and the branch target word from registers while the current word is
decoded, and the decode only selects one of them, so the ROM is off the paths
into the address and the word. A program load leaves one cycle without a
word, in which the target copy reads the entry point, so every program (a
job, a clean-up or a scrub) starts one cycle after its load. The load parks a
trap word in the register, so a flipped fetch flag cannot run the word of the
previous program.

A digit with an illegal code is an illegal state at once. The linear address
and the word carry a parity bit each, taken before the select and checked
every cycle, so a flipped bit stops the job before the word fetched with it
runs. A mismatch of the two address copies is an illegal state too. That
compare is registered, but the word fetched from the compared address runs a
cycle later, so the compare still comes first.

Three more registers keep wide adders off the fetch and command paths. The
cursor's next values (plus 3 LB, plus the response size) are added a cycle
ahead, so a cursor step only selects one, and it waits a cycle after a cursor
move. The cursor addresses of reads and writes and the tail length are built
in two registered steps behind the cursor, so a read or write waits two cycles
after a cursor move. The microcode never places these words that close, so no
cycle is lost. The job checks are registered and taken on the last start
cycle. Each of these registers has a parity or complement copy checked every
cycle. The job state and
the loop state are encoded at distance three as well. The round counter, the
write cursor, the scoreboard counts, the command holding registers, the job
descriptor and its derived constants, and the presign binding carry parity
checked on use. The parity of a scoreboard count is carried from its old value
rather than recomputed, and it is checked in every cycle of a job from its
start. The valid bit of a command holding register is held as a complementary
pair, and the unit sees the command only while the two agree, so a flipped bit
can withhold a command but never offer one. The pair is checked in every
cycle, and a pair that disagrees counts as a parity error. The payload parity
is checked only while the pair reads valid, which includes the cycle in which
the unit takes the command. An idle register's payload is stale and never
offered, so an upset in it raises nothing, and the next load overwrites it.
The registers are cleared in an abort and while the sequencer is idle, so a
flipped valid pair between jobs is back to its idle value at the next edge.
It is counted as a corrected upset rather than raised (see the idle
corrections below).

The start and abort counts, the watchdog count and the cursor-moved flags
carry a parity bit as well. The start count is checked in the start cycles,
where an error ends the job with FAULT before the checks are taken. The abort
count is checked in the abort cycles, and an error sets FAULT and starts the
four abort cycles again, so an upset never shortens the abort. The watchdog
count is checked while a program runs, and the moved flags with the cursor
during the job's program.

The query results (tag hit, equal, invalid) are kept with a complement copy.
The job descriptor is held twice, each copy with its own parity. A parity
error of either ends the job with FAULT, and the clean-up then takes slot,
set and buffer from the copy that passes its check. With both copies bad it
clears only the working memories. The round counter and the cursor restart
for the clean-up, so an upset in them cannot stop it.

Synthesis joins registers that always hold equal or complementary values,
which would take the second copy and its check out of the netlist. The job
copies, the triple flags, the complement pairs and the command valid pairs
are therefore marked to be kept.

A fault ends the job with FAULT from the cycle in which cel_seq takes it.
The fault alarm is registered, so a fault raised in that cycle reaches
cel_csr in the first start cycle, when the job already shows as running. The
sequencer stops the job on that report as well. A fault raised before that
cycle is one outside a job. When it comes from the key store, its zeroize of
every slot can fall into the start checks of the job that follows, which
then finds its slot empty.

The job ends its running time when its status is decided, in the step into
JOB_RESULT, but RUNNING (``job_active_o``) still shows it until the job queue
takes the result. cel_seq therefore decides for itself whether a fault is
outside a job. A job counts as running in the cycle that takes it, in the
start, run, abort and clean-up states, in an illegal job state while a job is
held, and in JOB_RESULT while the held status fails its check. A fault raised
in any other cycle sets the fault-outside flag, registered beside the alarm.
The flag discards the presign, which also schedules the scrub of its working
memory. Only a key store fault (``key_fault_i``) registered in the same way
reaches cel_csr as ``slot_fault_i`` and zeroizes every slot, so a fault
outside a job from any other check keeps the keys.

Idle corrections. Between jobs (JOB_IDLE and not the cycle that takes a job)
the command registers and the scoreboard are held clear, so a failed pair or
count parity there is counted on ``corrected_o`` instead of raised. A job
state one bit from JOB_IDLE with no job held is illegal, returns to JOB_IDLE
as before, and is counted rather than raised; the codes are three bits apart,
so such a value is one bit from no other code. The sponge's parity flags and
the trees' command fault flag come in on ``unit_repair_i`` rather than as
PARITY. In JOB_IDLE they start the same abort with no job as a fault outside
a job, counted once as the abort starts, and they are masked from the alarm
until that abort has cleared them. In a scrub or a job they are PARITY
faults as before. The presign binding is held twice, each copy with its own
parity. One copy that fails is rewritten from the other and counted, and a
binding that cannot be resolved discards the presign with no alarm.

Several units hold their fault flags until ``abort_i`` (the sponge's mismatch
and parity flags, a sampler's fault state, the reference-tree parity flag),
so a flag raised between jobs would be raised again in every cycle and stop
the next job in its start checks. cel_seq therefore answers a fault outside a job
with an abort of every unit. From JOB_IDLE it steps into JOB_ABORT with no
job held, runs the four counted abort cycles and returns to JOB_IDLE, ahead
of a scrub or a waiting job. The abort with no job held is outside a job
and does not show on RUNNING. The first idle cycle after it does not abort
again, because the job queue's flag on the job that it offers is cleared
only when the job is taken, and that job then ends with FAULT in its first
start cycle. A fault that persists past the abort is raised again and
starts another one.

The Sign-side tree's own fault flags (an illegal or refused command, a bad
release and the memory fault) are cleared by a Sign-side TR_CLEAR and by
every abort, the abort with no job included. An upset of one of these flags
between jobs therefore causes exactly one abort with no job, and the next job
runs normally (``make test-fault_tree_flag_idle`` and ``make
test-fault_tree_ded_flag_idle``).

A held status that fails its check in JOB_RESULT has lost the decided status.
cel_seq then withholds ``result_valid_o`` and sends the job through the abort
and clean-up with FAULT, so the signature bytes are overwritten before the
result is offered.

Every wait, and every command that its unit does not take, has a watchdog of
65,536 cycles. The count pauses only while the DMA waits on the bus
(``bus_wait_o`` of cel_dma: a data read with no beat held for its consumer, or
a data write burst waiting for its address, data or response) or while random
bytes are due, so a slow bus or a slow TRNG never ends a job with FAULT, while
a unit that stops consuming a read is caught. Those two waits have bounds of
their own instead. A TRNG that offers no word for ENT_BOUND cycles ends the
job with NO_ENTROPY through the same stop as a firmware abort, and a stalled
bus ends it with BUS_ERROR (see cel_dma). Any of these faults, or a unit
fault, ends the job with FAULT.

On a fault, a firmware abort or a bus error, cel_seq raises ``unit_abort_o``
for four cycles, waits for ``wr_idle_i`` and the DMA to drain, clears working
memory where the job held secrets, and returns the status. For KEYGEN, SIGN
and PRESIGN the clean-up runs after a bus error too. For SIGN and PRESIGN it
also zeroes the chall1 memory and result buffers (AR_CLEAR), zeroizes the
job's slot unless the job ends with BUS_ERROR, and, if the job issued any
signature write, writes ``sig_bytes`` zero bytes over the signature buffer
with a zero-fill DMA write.

VERIFY program
~~~~~~~~~~~~~~

LB is ``cfg.lambda_bytes``, ``nv`` is ``cfg.v_count``, ``H(i)`` is
``DS_HASH_BASE + i`` and ``C(i)`` is ``i``. Shake commands use
``shake256 = (lambda != 128)`` and ``secret = 0``.

#. Validate. If ``sig_len != cfg.sig_bytes`` the result is INVALID.
#. KEY_SELECT(slot), then MAT_TAG_CHECK with ``seed_pk_i``. On a miss:
   sample V^T (and W first for RSDP(G)) into cel_mat from
   ``CSPRNG C(3t+2)`` of seed_pk (KEY_READ_SEEDPK, ``src = ABS_KEY_PUBLIC``,
   ``dst0``/``dst1`` FIFO Z then P with the W and V budgets), MAT_EXPAND_W and
   MAT_EXPAND_V, then MAT_TAG_SET.
#. KEY_READ_S and MAT_LOAD_S.
#. Header: DMA read of 6 LB bytes to cel_pack; three PK_PARSE_BYTES of 2 LB to
   the tree with TR_LOAD of SALT, DIG_CMT and DIG_CHALL2.
#. dig_msg: DMA read of the message to the shake (none when empty), shake
   ``src = ABS_DMA`` (or ``ABS_NONE``), ``ds = H(0)``, 2 LB to the tree,
   TR_CAPTURE(DIG_MSG).
#. dig_chall1: TR_EMIT_CHALL1_IN, shake ``src = ABS_TREE``, ``ds = H(0)``,
   TR_CAPTURE(DIG_CHALL1).
#. chall2: TR_EMIT(DIG_CHALL2), shake ``ds = C(3t)`` to FIFO C with the C2
   budget, SMP_CHALL2.
#. chall1: TR_EMIT(DIG_CHALL1), shake ``ds = C(3t-1)`` to FIFO P with the C1
   budget, SMP_FP_STAR(t) to the arithmetic, AR_CHALL1_LOAD.
#. After SMP_CHALL2: TR_REF_BUILD, and a DMA read of the rest of the signature
   to cel_pack.
#. Round loop for i from 0 to t - 1:

   * revealed round (``chall2_i[i]``): TR_COVER_QUERY(i); if it starts a
     cover node, PK_PARSE_BYTES(3 LB) to the tree. TR_ROUND_SEED(i), wait.
     cmt_1: TR_EMIT_SEED_SALT, shake ``src = ABS_TREE_FF``,
     ``ds = H(2t-1+i)``, to the tree, TR_CAPTURE(CMT1). y: TR_EMIT_SEED_SALT,
     shake ``ds = C(2t-1+i)``, FIFO Z (EROUND) then FIFO P (UROUND),
     SMP_FZ(nv) and SMP_FP(n) to the arithmetic, AR_RESPONSE(i).
   * unrevealed round: PK_PARSE_ELEMS(n, F_p) to the arithmetic,
     PK_PARSE_ELEMS(nv, F_z) to cel_mat with MAT_LOAD_V,
     PK_PARSE_BYTES(2 LB) to the tree with TR_LOAD(CMT1), AR_VERIFY_ZERO(i).
     cmt_0: PK_EMIT of ``ARITH_S (n-k), MAT_V (nv), SALT (2 LB)``, shake
     ``src = ABS_PACK``, ``ds = H(2t-1+i)``, 2 LB to the tree.
   * every round: TR_LEAF(i) and wait for it. cmt_1 into context 0:
     TR_EMIT(CMT1), shake ``resume`` (not in round 0), ``suspend``, ctx 0.
     y into context 1: PK_EMIT of ``ARITH_Y (n)``, shake ``resume`` (not in
     round 0), ``suspend``, ctx 1.

#. dig_cmt1: shake ``resume`` ctx 0, ``ds = H(0)``, TR_CAPTURE(DIG_CMT1).
   TR_ROOT. TR_EMIT_CMT_IN, shake ``src = ABS_TREE_FF``, ``ds = H(0)``,
   TR_CAPTURE(CALC_CMT). TR_EMIT(DIG_CHALL1), shake ``resume`` ctx 1,
   ``ds = H(0)``, TR_CAPTURE(CALC_CHALL2).
#. PK_PARSE_END, TR_COMPARE. The result is OK when the parser saw nothing
   malformed and the digests are equal, otherwise INVALID.

cel_tree issues its own sponge commands while it runs TR_ROUND_SEED, TR_LEAF
and TR_ROOT (and on the Sign side TR_SEED_LEAVES and TR_TREE_ROOT). To avoid a deadlock at the sponge, cel_seq issues no sponge
command while one of these is queued or running in cel_tree.

SIGN program
~~~~~~~~~~~~

Shake commands use ``secret = 1``, the message digest included. The DMA
writes of the signature are issued at ``sig_addr`` plus the write cursor.

#. Validate. The slot must hold a key with policy sign and verify for the
   job's set and generation (KEY_POLICY), and ``sig_len`` must be at least
   ``sig_bytes`` (BAD_JOB).
#. KEY_SELECT and the matrix cache as in VERIFY.
#. seed_e: TR_CAPTURE(SEED_E), KEY_READ_SK, shake ``src = ABS_KEY_SECRET``,
   ``ds = C(3t+1)``, 2 LB bytes to the tree. e: AR_KEYGEN_SYN with SMP_FZ(nv)
   from ``CSPRNG C(3t+3)`` of seed_e. The syndrome it produces is dropped
   (``drop_syndrome_o``), so the slot is not written.
#. Root seed and salt: TR_LOAD(SEED) and TR_LOAD(SALT) with random-byte
   requests of LB and 2 LB bytes to the tree. TR_SEED_LEAVES.
#. First loop for i from 0 to t - 1: AR_COMMIT(i), SMP_FZ(nv, EROUND) and
   SMP_FP(n, UROUND) to the arithmetic, TR_ROUND_SEED(i), shake
   ``ds = C(2t-1+i)`` to FIFO Z then FIFO P from TR_EMIT_SEED_SALT, cmt_1
   (shake ``ds = H(2t-1+i)`` from TR_EMIT_SEED_SALT into TR_CAPTURE(CMT1)),
   and cmt_1 into context 0 (TR_EMIT(CMT1)). From round 1 on the same
   iteration then finishes round i - 1: TR_LEAF(i-1), shake ``src = ABS_PACK``,
   ``ds = H(2t-2+i)``, and PK_EMIT of ``ARITH_S (n-k), MAT_V (nv), SALT (2 LB)``.
   After the loop the same three words finish round t - 1.
#. TR_TREE_ROOT; dig_cmt1 from context 0 into TR_CAPTURE(DIG_CMT1);
   TR_EMIT_CMT_IN, shake ``ds = H(0)`` into TR_CAPTURE(DIG_CMT). A PRESIGN
   ends here with OK.
#. dig_msg as in VERIFY into the Sign side, dig_chall1 from
   TR_EMIT_CHALL1_IN, then AR_CHALL1_LOAD with SMP_FP_STAR(t) from
   ``CSPRNG C(3t-1)`` of dig_chall1.
#. Second loop: AR_RESPONSE_STORED(i), SMP_FP(n, UROUND), TR_ROUND_SEED(i),
   shake ``ds = C(2t-1+i)`` squeezing the EROUND bytes to ``SQZ_DISCARD`` and
   the UROUND bytes to FIFO P. From round 1 on, y of round i - 1 goes into
   context 1 (PK_EMIT of ``ARITH_Y (n)``), and after the loop y of round t - 1.
#. dig_chall2: resume context 1, absorb TR_EMIT(DIG_CHALL1), ``ds = H(0)``,
   TR_CAPTURE(DIG_CHALL2). chall2: SMP_CHALL2 from ``CSPRNG C(3t)``. Wait for
   every unit, then TR_REF_BUILD on the Sign side.
#. Header: DMA write of 6 LB bytes at ``sig_addr``, PK_EMIT to the DMA of
   ``SALT, TREE, TREE`` with TR_EMIT(DIG_CMT) and TR_EMIT(DIG_CHALL2) to the
   packer. The cursor restarts at 6 LB.
#. Body loop. A hidden round first waits for the tree and runs TR_COVER_QUERY
   with ``hidden`` set, which faults if the Sign-side reference tree (with its
   parity) marks the round revealed, so an upset chall2 bit cannot put y and v
   of a revealed round into the output. It then regenerates y and v (AR_RESPONSE_STORED, the
   round's sponge as in the second loop) and cmt_1 (as in the first loop),
   writes ``resp_bytes`` at the cursor from PK_EMIT of
   ``ARITH_Y (n), MAT_V (nv), TREE (2 LB)`` with TR_EMIT(CMT1) to the packer,
   and advances the cursor by ``resp_bytes``. A revealed round runs
   TR_COVER_QUERY; if it starts a cover node, the node's Merkle value is
   written at cursor + LB (TR_EMIT_BODY to the packer) and the cursor
   advances by 3 LB. The seed half of the pair is left unwritten.
#. If the cursor is below ``sig_bytes``, a zero-fill write covers the rest.
#. With verify after sign: wait for every unit (so every write has its
   response), MAT_TAG_CLEAR and KEY_SELECT, expand V^T (and W) as VERIFY does
   on a miss, MAT_TAG_SET, then KEY_READ_S, MAT_LOAD_S and the header read
   back from host memory as in VERIFY. The message is not read again.
   dig_chall1 is hashed from a Verify-side TR_EMIT_CHALL1_IN with
   ``to_path``, which takes dig_msg from the Sign side's register, where the
   SIGN captured it under its check, and dig_cmt and salt from the header read
   back. The VERIFY program then goes on at TR_CAPTURE(DIG_CHALL1), on the
   signature in host memory. In a revealed round that starts a cover node,
   the Sign side's TR_EMIT_BODY(i) with ``to_path`` puts the node's seed into
   cel_tree's path buffer, the parser drops the LB seed bytes from memory and
   forwards the 2 LB Merkle bytes, and the Verify side's TR_ROUND_SEED reads
   both in that order. If the Verify program would end with INVALID, the job
   runs the clean-up above and ends with FAULT.
#. Path loop: the cursor restarts at 6 LB and the rounds are walked again.
   A revealed round that starts a cover node gets a write of LB bytes at the
   cursor from TR_EMIT_BODY(i) with ``reg_sel = SEED``.
#. MAT_CLEAR, Sign-side TR_CLEAR and AR_CLEAR, then OK with ``sig_bytes``
   output bytes.

In both loops the sequencer issues round i + 1's sampler, arithmetic and
sponge commands as soon as the units take them, so SHAKE squeezes round
i + 1 while cel_arith computes round i. No wait stands in either loop.

A round loop is measured from its loop start until SHAKE reports done on the
first SHAKE command that the sequencer issues after the loop, which is the
last SHAKE work of round t - 1 (its cmt_0 hash after the first loop, the
absorb of y[t - 1] after the second). Busy counts permutations, absorbs,
fast-forwards, squeezes and context moves. The permutation share is given
for the record.

.. list-table::
   :header-rows: 1

   * - Set
     - SIGN cycles
     - Loop
     - Cycles (after the loop state)
     - SHAKE busy
     - Permutation
     - make target
   * - large-r
     - 733,235
     - first
     - 364,516 (239)
     - 90.7%
     - 55.5%
     - ``make test-top_r4_shake_busy_large_r``
   * - large-r
     - 733,235
     - second
     - 246,688 (312)
     - 93.2%
     - 61.6%
     - ``make test-top_r4_shake_busy_large_r``
   * - large-g
     - 642,341
     - first
     - 305,219 (284)
     - 89.6%
     - 54.2%
     - ``make test-top_r5_shake_busy_large_g``
   * - large-g
     - 642,341
     - second
     - 209,838 (276)
     - 92.0%
     - 60.7%
     - ``make test-top_r5_shake_busy_large_g``

The target is 85% in both loops, and both sets meet it. With verify after
sign a SIGN takes 1,140,331 cycles on large-r
(``make test-top_r3_sign_large_r``) and 1,144,156 on large-g
(``make test-top_sign_large_g``).

PRESIGN and the binding
~~~~~~~~~~~~~~~~~~~~~~~

PRESIGN runs the SIGN program up to dig_cmt and ends with OK, which binds
the parked state to (slot, set, generation) in ``cel_seq_presign``. The
parked state is the Sign side of cel_tree (registers and both tree
memories), the e' store and e in cel_mat. A SIGN with use presign whose
binding matches runs KEY_SELECT and the matrix cache check first, because a
VERIFY in between may have left another key's V^T and W in the bank (RSDP(G)
needs W for e'), and then goes on at the message digest step. The binding is
discarded:

* when a KEYGEN, PRESIGN or SIGN starts, whatever its checks find (a SIGN
  with use presign compares the binding in the same cycle);
* when a ZEROIZE_SLOT of the bound slot starts;
* when a job ends with FAULT or ABORTED, before its clean-up;
* when cel_jobq ends a PRESIGN with BUS_ERROR (``job_bus_error_o``), which
  can happen after the program has ended and bound it, so the binding is
  blocked or dropped and a scrub is queued for the working memory;
* on a lifecycle change;
* when the bound set leaves the loaded sets, which every reload does;
* when both copies of the binding fail their check, or both pass and differ.

The binding is valid in three copies voted two of three, and slot, set and
generation are held twice with a parity bit on each copy. A copy that fails
its parity is rewritten from the other and counted as corrected. A discard
that no job follows with a clean-up (a set load, a lifecycle change, an
unresolved binding, ZEROIZE_SLOT of the bound slot) marks a scrub as due. cel_seq then runs a short program in the
JOB_SCRUB state before it takes the next job: MAT_CLEAR and a Sign-side
TR_CLEAR, with ``idle_o`` low and no result.

IMPORT_PK program
~~~~~~~~~~~~~~~~~

DMA read of pk_bytes to cel_pack; PK_PARSE_BYTES(2 LB) and
PK_PARSE_ELEMS(n - k, F_p) to the keys with KEY_IMPORT; PK_PARSE_END. A clean
parse ends with KEY_COMMIT and OK, a malformed key with KEY_ZEROIZE and
INVALID.

KEYGEN program
~~~~~~~~~~~~~~

Shake commands that absorb seed_sk or seed_e use ``secret = 1``.

#. Validate. The slot must be empty (KEY_POLICY) and ``pk_len`` at least
   ``pk_bytes`` (BAD_JOB).
#. KEY_STORE_SK with a random-byte request of 2 LB bytes (``RNG_SEED_SK`` to
   the keys). The slot stays invalid.
#. KEY_READ_SK, shake ``src = ABS_KEY_SECRET``, ``ds = C(3t+1)``, 2 LB bytes to
   the tree (TR_CAPTURE of TREG_SEED_E on the Sign side) and 2 LB bytes to the
   keys (KEY_STORE_SEEDPK). KEY_SELECT then loads seed_pk for the cache tag.
#. V^T (and W for RSDP(G)) are expanded as in VERIFY on a cache miss, followed
   by MAT_TAG_SET. KEYGEN never skips the expansion.
#. TR_EMIT(TREG_SEED_E), shake ``src = ABS_TREE``, ``ds = C(3t+3)``, FIFO Z
   with the E budget, SMP_FZ(nv) to the arithmetic, AR_KEYGEN_SYN, and
   KEY_STORE_S takes the n - k syndrome elements.
#. DMA write of ``pk_bytes`` to ``pk_addr``, PK_EMIT to the DMA of
   ``KEY_SEEDPK (2 LB), KEY_S (n - k)`` and KEY_EMIT_PK. The program waits
   for the write's done, which comes after the last B response.
#. KEY_COMMIT_SIGN, MAT_CLEAR and a Sign-side TR_CLEAR, so e and seed_e do not
   outlive the job. The result is OK with ``pk_bytes`` output bytes.

For KEYGEN, the clean-up after a fault, an abort or a bus error also runs
KEY_ZEROIZE on the job's slot, and for IMPORT_PK the clean-up after a fault
or an abort does the same, so an import whose held status is lost after its
key is stored leaves no key. A bus error ends every other job without
clean-up.

Late bus error of a slot write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

cel_jobq can end a job with BUS_ERROR (``job_bus_error_o``) until the first
beat of its record is handed over. A stray response outside a data transfer
does not stop the program, so a KEYGEN or IMPORT_PK may have run KEY_COMMIT
or KEY_COMMIT_SIGN by then. cel_seq handles this with a revoke:

* A committed flag is set in the cycle in which a KEYGEN or IMPORT_PK program
  ends with OK, and cleared when the next job starts or the job enters
  JOB_ABORT (its record then reads FAULT or ABORTED, which a stray does not
  change).
* ``job_bus_error_i`` with the flag set makes a revoke due and clears the
  flag. From JOB_IDLE a due revoke goes ahead of a scrub and of the next job:
  cel_seq loads ENTRY_REVOKE in JOB_SCRUB, a KEY_ZEROIZE of the job's slot and
  an END that waits for it. cel_keys clears the slot's flags when it takes the
  command.
* The slot comes from the job copies, so the job register does not load
  while a revoke is due, and a parity error of either copy while the
  KEY_ZEROIZE waits to issue stops the program. That is a fault outside a
  job, which raises its alarm.
* Both flags are held in three copies voted two of three, like the held and
  scrub flags, so an upset is corrected and raises no alarm. The scrub flag
  clears when its own program is loaded, so a scrub that falls due during a
  revoke is kept.

The job queue raises its flag one cycle after the first beat at the latest
and can offer the next job two cycles later. The revoke flag is registered in
between, so cel_seq is already in JOB_SCRUB when that job is offered. The
slot's valid flag clears six cycles after the first beat, two cycles before
CPL_PROD counts the record when the write response comes one cycle after the
last beat (``make test-fault_late_bus_keygen_b``). A scrub that has started
before the revoke falls due runs to its end first, so the slot then clears
about 2,000 cycles after CPL_PROD counts the record on tiny-r-t128 (``make
test-fault_late_bus_scrub``). Only an IMPORT_PK can meet this, because a
KEYGEN discards the presign when it starts.

Round pairs
~~~~~~~~~~~

With ``PATHS = 2`` cel_seq drives a second SHAKE core and sampler (path 1)
through index 1 of ``shake_cmd_*`` and ``sample_cmd_*``. On the scoreboard
they are UNIT_SHAKE1 and UNIT_SAMPLE1. Their command registers and counts are
built and checked as path 0's, and the one watchdog covers a wait on them as
on any unit. Sign's two round loops and the VERIFY loop (so also verify after
sign) run over round pairs: round 2j on path 0 (core 0, sampler 0) and round
2j + 1 on path 1. With odd t the last round runs on path 0 alone. The Sign
body loop and the path loop stay on path 0, one round at a time, and the rest
of every program is unchanged.

The one-path table keeps its words and addresses. In the two-path build the
three loop starts (``L_S_SECRET + 15``, ``L_S_CHALL + 7`` and
``L_V_CHALL + 13``) become jumps to paired loops at addresses 420 to 576,
which jump back to the word after the one-path loop. Two word bits select the
path, and the ``restart`` bit, which only a cursor word uses otherwise, lets a
``prev`` word reach one step further back:

.. list-table::
   :header-rows: 1

   * - Bits
     - Meaning
   * - ``path`` and ``core``
     - A path-1 word. It issues for round ``round + 1``: cel_arith gets
       ``path = 1``, cel_tree and cel_pack get ``core = 1``, cel_mat gets v
       buffer ``round[1:0]``, the domain values are the round's, and
       COND_REVEALED reads its chall2 bit. Its sponge and sampler commands go
       to UNIT_SHAKE1 and UNIT_SAMPLE1.
   * - ``path`` alone
     - A hand-over of round 2j + 1 to core 0: its cmt_1 into context 0 (the
       TR_EMIT names core 1) or its y into context 1.
   * - ``path`` on a loop start
     - The loop runs over pairs.
   * - ``prev`` and ``restart``
     - The command belongs to the pair two before ``round`` in a loop over
       pairs, or to round ``round - 2`` after the loop. COND_FIRST_ROUND of
       such a jump holds while that pair does not exist: in the first two
       pairs of the loop, and after a loop of one pair.

A word with the path bit whose round is t or more does nothing: an issue is
not made, a wait does not wait and a jump is not taken. In the Verify loop the
last pair of an odd t therefore falls through the words of round 2j + 1 to
y[2j], except for the wait for the tree at the head of round 2j + 1's
revealed branch, which is a path-0 word. In a loop over pairs the loop
state takes the pair codes (LOOP_PAIR_FIRST, _MID, _LAST, and _ONLY when
t = 2), the round steps by two, and ``prev`` names the previous pair.
COND_LAST_PAIR holds in LOOP_PAIR_LAST, the last pair of a loop of two pairs
or more.

cel_tree runs one command at a time and every unit holds one command ahead,
so the order of the words fixes every hand-over between the paths. With
a = 2j and b = 2j + 1 the loops issue:

* First loop: seed and salt of a to core 0, AR_COMMIT(a), its samples and
  CSPRNG squeeze, the seed of a again for cmt_1, TR_LEAF(a - 4), cmt_0 of
  b - 4 on core 1, TR_CAPTURE of cmt_1[b - 2] and TR_LEAF(b - 4), then seed
  and salt of b to core 1, AR_COMMIT(b), its samples, CSPRNG squeeze and the
  seed of b again. Core 0 then hashes cmt_1 of a, the tree captures it, and
  cmt_1[b - 2] and cmt_1[a] go into context 0. Last come cmt_0 of a - 2 on
  core 0 and cmt_1 of b on core 1, and in the last pair also cmt_0 of b - 2 on
  core 1 (COND_LAST_PAIR). After the loop come TR_CAPTURE of cmt_1[b], the
  leaves of the pair before the last, cmt_0 and the leaves of the last pair,
  and cmt_1[b] into context 0.
* Second loop: the CSPRNG squeezes of a and b, AR_RESPONSE_STORED(a) and
  AR_RESPONSE_STORED(b), then y[a - 2] and y[b - 2] into context 1. After the
  loop come y[a] and y[b] of the last pair.
* VERIFY loop: round a, round b, y[a] into context 1, cmt_1[a] and cmt_1[b]
  into context 0, y[b] into context 1, and the leaves not yet taken. A
  revealed round a takes its leaf at once, because TR_ROUND_SEED of round b
  may load another cover node. An unrevealed round b takes y[a] into context 1
  before its own s' leaves cel_arith, and an unrevealed round a's leaf before
  cmt_0 of round b is squeezed, so the tree's own hashes on core 1 never queue
  behind that digest.

cel_arith runs the products in issue order, so core 1 trails core 0 by about
one product in both Sign loops. In the first loop each core squeezes e' and
u' of its round before it hashes cmt_0 of an older round, whose s' is then
long complete, as in the one-path loop. A product therefore never waits for
a cmt_0 hash, and core 0 never waits for cel_pack. The lag makes a round live
for about two pairs, which is why the loop reaches two pairs back. The tree
reads core 0's cmt_0 after the next seeds of core 0 are out, and core 1's
cmt_0 just before the seeds of core 1, so no seed waits behind a hash. In the
second loop both products are issued before the y absorbs, which wait for
core 0 to finish its squeeze, so the product of round b never waits behind
them. In VERIFY the results leave cel_arith one
product at a time (s' and y of round a before s' of round b), and y[a] waits
until the parser has handed over round b's node pair, so the seeds of round b
do not wait for the product of round a.

cel_seq tags a Verify-side TR_ROUND_SEED, TR_LEAF or TR_ROOT as sponge work of
core 1. While one of them is queued or running, cel_seq holds back commands to
core 1 only, and a Sign-side TR_SEED_LEAVES or TR_TREE_ROOT holds back core 0. The tag is right for the seed expansions and for the
truncated tree's Merkle hashing. With the fast tree, though, the Verify side's
leaf absorbs into context 2 and its TR_ROOT run on core 0, where the tree's
byte stream goes, and core 0 is not held back for them. A core takes a
command only once its output queue is empty, so the squeezed bytes of a
sequencer command that core 0 takes first wait in the tree's holding buffer,
and the tree's own output passes them. A sequencer absorb from the tree
(cmt_1 into context 0) taken first would instead wait for the tree until the
watchdog ends the job. The program's order keeps every such absorb behind the
tree's commands on core 0, whatever the timing. In every pair a wait for the
tree or a held-back path-1 sponge word comes between a leaf and the absorb of
cmt_1[2j]. In the last pair of an odd t this is the path-0 wait described
above, which the pair does not skip. After the loop the program waits for the
tree behind TR_ROOT. The assertion ``TreeSpongeToWaitingCore`` in cel_top
checks the rule at the cores: the tree never offers its own sponge command to
a core that waits for the tree's byte stream or fast-forward beat.
``make test-param_paths2.top_p6_late_tree_leaf`` holds the tree's sponge
commands away from core 0 at the start of the last pair on fast-tree sets
with t = 5 and t = 9, so core 0 runs out of sequencer work before the leaf
reaches it, and every VERIFY must still end as the model says.

A program's END in JOB_RUN moves the job to JOB_QUIET. It raises
``unit_abort_o`` for four cycles, counted by the abort count with its parity,
and then offers the result from JOB_RESULT. Both paths' cores, FIFOs,
samplers and buffers are cleared whatever the status (OK, INVALID, or the
FAULT of a rejected verify after sign), with no alarm, no slot zeroize and the
presign binding kept. A job that ends through JOB_ABORT is cleared by that
abort. The status is decided in JOB_QUIET, so a fault there is a fault
outside a job, as in JOB_RESULT. With one path END goes to JOB_RESULT as
before.

cel_shake
---------

cel_shake holds the main Keccak-f[1600] state, a shadow state, and three
suspended contexts. It runs one ``shake_cmd_t`` at a time, taken from cel_seq
or cel_tree (cel_tree first when both wait).

#. Start from the zero state, or from context ``ctx`` when ``resume`` is set.
#. Absorb ``src`` until its ``last`` beat (nothing for ``ABS_NONE``). For
   ``ABS_TREE_FF`` one ``ff_beat_t`` carries 3 LB or 4 LB bytes.
#. With ``suspend`` set, save the state, including a partly filled block,
   into context ``ctx`` and finish.
#. Otherwise absorb the two ``ds`` bytes when ``append_ds`` is set, apply the
   SHAKE padding, and squeeze ``len0`` bytes to ``dst0`` and then ``len1``
   bytes to ``dst1`` from one output stream. Each part ends with ``last``.

Contexts: 0 holds dig_cmt1, 1 holds dig_chall2, 2 holds the open middle
Merkle node of the fast tree. A fast-forward input is padded and loaded in
one cycle. ``busy_o`` is high in every cycle in which the core permutes or
moves a word into or out of the state. With ``secret`` set, the shadow
state runs in lockstep and the two next states are compared every cycle; a
mismatch raises ``fault_o``. cel_seq sets ``secret`` on every sponge command of
KEYGEN, SIGN (verify after sign included) and PRESIGN, the message hash too,
because verify after sign checks the signature against the digest that this
hash gave. The top level does the same for the sponge commands of cel_tree. VERIFY
jobs set it only where the microcode word asks for it.

Everything else that both cores share carries parity, so an upset there
raises ``parity_fault_o`` (ALARM_CAUSE.PARITY) instead of a wrong digest:

* each suspended context keeps one parity bit per lane and one over its
  absorb position and rate, written at the suspend and compared when the
  context is resumed, before its first permutation ends;
* the context valid bits, the phase and handshake flags, the round counter,
  the squeeze counters and the squeeze flags, read index and residue count
  carry parity compared in every cycle, whatever the command, so an upset of
  them while idle is flagged too;
* every byte of the absorb buffer, the absorb position and the command
  register carry parity compared in every cycle in which the phase holds a
  command. The buffer is not compared in the first cycle of a command, in
  which it reads as zero, so an upset while idle is dropped and can never
  reach a block;
* every byte of the squeeze buffer carries parity, compared for a word from
  the block's load until the word is taken, and the part lengths, sinks and
  residue bytes are compared while the part is active. Every load writes the
  whole buffer, and every start clears the residue;
* each beat in the two-entry output queue carries a parity bit, and both
  entries are checked in every cycle while they are below the level, the one
  behind the head included;
* the output queue's level carries a parity bit of its own, compared in every
  cycle.

The output queue keeps its head in entry 0 and moves entry 1 up when the head
leaves. A head that fails its parity is not offered, and no sink sees a valid
beat while ``fault_o`` or ``parity_fault_o`` is high. A beat flipped behind the
head therefore raises the flag at the edge where it could move up, and it is
never taken. A flipped level would offer a stale entry whose own parity is
good, or drop a queued beat, and the entry parity sees neither. The level's
parity is therefore compared on its own, and a mismatch withholds the head in
the same cycle and raises the flag at the next edge. The abort follows the flag by a cycle or more, so the sticky
flags also hold back beats formed from a flipped buffer word or state bit,
whose own parity is good. Both flags stay high until ``abort_i``, which
cel_seq also raises after a fault outside a job.
The parity registers sit in separate instances (``cel_par_check``) kept apart
in synthesis, as the shadow core is. ``make test-shake_upsets`` plants one
upset of each kind and sees the flag, and ``make test-shake_fault`` flips a
beat behind the head with the sink stalled and with the sink taking the head
in the same cycle, and checks that only clean beats leave. It then flips each
bit of the level at levels 0, 1 and 2, and the level's parity bit, and expects
the flag within two edges with no beat offered after the flip.

cel_sample
----------

Three 64-word FIFOs take squeezed bytes (P, Z and C). The F_p sampler serves
SMP_FP and SMP_FP_STAR from FIFO P, the F_z sampler serves SMP_FZ from
FIFO Z, and the chall2 sampler serves SMP_CHALL2 from FIFO C. The three run
in parallel, each at two or more accepted elements per cycle for F_p and
F_z. A command consumes exactly ``budget`` bytes from its FIFO, emits
``count`` elements to ``dst`` and then drops the rest of its budget. A budget
overrun raises ``fault_o``. ``chall2_o`` holds the last chall2 until the next
SMP_CHALL2 starts.

The squeeze FIFOs and the two-entry command FIFOs are built by
``cel_sample_queue``, which stores a parity bit per byte (per 16 bits for a
command) beside each word and checks the head word while the level is not
zero. A head that fails the check is not offered, so the sampler stalls
until the abort. The pointers and the level are compared in every cycle with
a complement copy in ``cel_cpl_check``, which is written with the inverted
next value. Each sampler checks its bit buffer against such a copy while it
is in its run state, and its state and buffer level in every cycle. A parity
bit of these next values put an XOR tree behind the sampler's whole
next-state logic and missed the clock, and the copy adds only an inverter.
Every
failed check sets ``parity_fault_o``, which is held until the abort and
ORed into the PARITY cause in cel_top, while ``fault_o`` stays the budget
and framing fault. The checks sit beside the datapath and change no cycle
count.

cel_arith and cel_mat
---------------------

cel_arith has LANES lanes. Each lane has two groups (A and B) of 16
multiply-accumulate columns, so one row chunk of ``2 x LANES x 16`` columns
is multiplied by one broadcast element per cycle. Multiply, accumulate and
Barrett reduction are separate pipeline stages, and the reducer itself takes
five (products of 11-bit parts of x and 7-bit parts of mu, x mu, quotient,
remainder, correction). Each parameter set has its own g^x table pair and
reduction constants, built through the load port (``load_ok_o`` low when g
does not have order z).

* AR_CHALL1_LOAD: t elements from ``fp_i`` into the chall1 memory.
* AR_VERIFY_ZERO(i): n elements y from ``y_i``; v from ``v_i`` (RSDP(G):
  ``v_G`` of m elements, expanded by W); ``s' = (g^v * y) H^T - chall1[i] s``
  to ``s_o`` (n - k elements) and y unchanged to ``y_o`` (n elements).
* AR_RESPONSE(i): e' (nv elements) from ``fz_i`` and u' (n elements) from
  ``fp_i``; ``y = u' + chall1[i] g^e'`` to ``y_o``.
* AR_KEYGEN_SYN: e-bar (or e_G-bar) from ``fz_i`` into cel_mat's e flops;
  ``s = g^e H^T`` on ``s_o`` with ``s_keygen_o`` high, which steers it to
  cel_keys.
* AR_COMMIT(i): e' and u' of Sign round i; e' into the e' store,
  ``v = e - e'`` into the free v buffer, ``s' = (g^v * u') H^T`` to ``s_o``.
* AR_RESPONSE_STORED(i): as AR_RESPONSE with e' read back from the e' store.
* AR_CLEAR: zero the chall1 memory and the result buffers.

Two pass controllers share the lanes. Pass A runs the F_z products on
group A alone (e'_G W, v_G W and e_G W for RSDP(G)). Pass B runs the F_p
product with H^T, on group B alone for RSDP(G) and on both groups for RSDP.
The accumulators of a group rotate by one slot per row chunk, so the chunk
being accumulated always sits in slot 0 and the add reads no slot select.

The front end has two stages. The take stage accepts a command, claims its
result slot, reads chall1[i], takes y or e' and runs pass A. It then hands
the command to the issue stage, which sends the elements through the g^x
pipeline into pass B or into the y sums. For RSDP(G) the take stage accepts
the next command while the issue stage and pass B still work on the current
one, so round i+1's W product runs beside round i's H^T product. Each slot
has its own zvec (e or e' expanded by W) for this. RSDP commands have no
W product and run one at a time. Pass B starts once the previous pass B is
done, and the rows of the next command may already wait in the u FIFO. A
command is accepted only when its result slot is free, except an RSDP(G)
response (AR_RESPONSE or AR_RESPONSE_STORED). A response writes its slot only
from the issue stage, so it claims the slot at the hand, and its W product
runs while y of the command two back still drains to cel_pack. cel_arith and
cel_mat register ``cfg_i`` (cel_mat also ``cfg_set_i``), so the set of a job
must be on ``cfg_i`` a cycle before the job's first command.

Pass A picks its row elements with one-hot copies of the row index, one into
v and one into zvec, and holds its v source (v or a v buffer) one-hot in a
register for each group of 32 elements. Both are loaded at the start of the
pass, and the source copies are compared with the command while the pass
runs. The selected v vector is registered in every cycle and the pass picks
from that register, so a v port reaches only the source select. In the start
cycle the select follows the command, because the copies load at that edge.
The count of v elements written is registered too, so every element that the
count admits is already in the register. Pass A of an RSDP(G) AR_VERIFY_ZERO or AR_COMMIT writes each x_G element
it takes from v into zvec one cycle after the take, from registers, so the
pick of v and its select never reach the zvec flops. The issue stage reads
those positions only after the pass has ended. The issue stage takes x from v, a v
buffer or zvec by a one-hot source held in a register for each group of 32
elements. The copies are loaded at the hand, so no decode of the issue
registers reaches the sources, and they are compared with that decode while the
stage holds a command. A mismatch raises ``fault_o`` (SRAM_DED) at the next
edge. The selected x vector is registered in every cycle, and the issue cycle
picks its x pair from that register with one-hot copies of the index
registers. The v elements come from ports, so they reach only the source
select within a cycle. The b pairs are picked a cycle ahead from the y bank
and registered. Either way an element written in one cycle can be issued two
cycles later.

.. list-table::
   :header-rows: 1

   * - Back-to-back rounds, LANES = 8
     - e' and u' per cycle
     - cycles per round
     - make target
   * - AR_COMMIT, large-r
     - 4 / 2
     - 165 / 181
     - ``make test-arith_large_sign_l8``
   * - AR_COMMIT, large-g
     - 4 / 2
     - 180 / 180 (322 without the overlap)
     - ``make test-arith_large_sign_l8``
   * - AR_RESPONSE_STORED, large-r
     - u' at 4
     - 148
     - ``make test-arith_large_sign_l8``
   * - AR_RESPONSE_STORED, large-g
     - u' at 4
     - 181 (300 without the overlap)
     - ``make test-arith_large_sign_l8``
   * - AR_RESPONSE_STORED, large-r, second loop order
     - u' at 4
     - 176
     - ``make test-arith_large_sign_l8``
   * - AR_RESPONSE_STORED, large-g, second loop order
     - u' at 4
     - 176 (285 with the claim before the W product)
     - ``make test-arith_large_sign_l8``

The test fails at eight lanes or more when a round takes more than the
190 SHAKE cycles of a round of the largest sets (throughput budget). At
LANES = 4 each row has two chunks per group and a large-g AR_COMMIT round
takes 324 cycles (``make test-arith_large_sign_l4``), so the loop is
arithmetic-bound there.

In the second loop the shake absorbs y of round i - 1 only after it has
squeezed round i, and FIFO P holds 512 bytes of the 656-byte u' budget of
n = 256, so that squeeze ends only once cel_arith has taken about 115
elements of u'[i]. The rows for the second loop order model this, with u'[i + 1] offered
50 cycles after y of round i - 1 has drained, for the e'_G bytes that come
first. A response that claimed its slot before its W product started the
product of round i + 1 only after that drain, which made a large-g round take
285 cycles.

Every command that takes e' (or e'_G, e or e_G) takes the whole vector at up
to one beat per cycle, whatever the state of ``fp_i``, because the shake
squeezes all e' bytes of a round before the first u' byte and FIFO Z cannot
hold all of them at n = 256. The response commands buffer e' and its W
expansion and then pair u'[j] with it, so u' element j is taken only once
e'[j] has arrived. The e' of the next command is taken once its command is
accepted. For RSDP that is after the last u' element of the current command.
For RSDP(G) it may be earlier, and AR_RESPONSE_STORED may read the next e'
from the store before the current u' has arrived. The u' of AR_COMMIT is
taken by the take stage right after its e' once the issue stage has all of
its own u'.

Each element input of cel_arith and cel_mat holds up to two beats and is
ready while it holds at most one, so its ready does not wait on what the unit
takes in the same cycle. cel_mat takes beats only on the input of its running
write command. In cel_mat each beat first enters a port register, which opens
when it is empty or when its buffer has room for one more beat. The buffer's
room depends on its held count alone, so the port's ready comes from flops,
the data register loads whenever the port is open, and the streams keep one
beat per cycle with one cycle more of latency.

Results are double-buffered, so ``done_o`` pulses when a result is complete
in its buffer and the next command may start while cel_pack drains it.
cel_arith learns that a v buffer is complete from cel_mat's ``v_loaded_o``
pulse, because cel_pack delivers y before v. A v buffer must have been packed
by cel_pack before the second command after the one that wrote it starts to
write again, which the sequencer's order of commands ensures. For RSDP(G) that
write starts as soon as the command is accepted, which may be while the
previous command's product still runs and, for a response, while y of the
command two back still drains. The second loop packs no v. Each hidden round
of the body loop waits for cel_tree, whose TR_EMIT of the previous round's
cmt_1 ends only after cel_pack has taken that round's v.

With two CROSS-ID paths (``PATHS = 2``) each path's sampler has its own
F_p and F_z input (``fp_i[p]``, ``fz_i[p]``). A round product takes e' and
u' from the path named in its command, and AR_CHALL1_LOAD and AR_KEYGEN_SYN
take path 0 whatever the command names. Products still run one at a time in
issue order, and the RSDP(G) take stage overlaps the issue stage whether or
not the two commands share a path. An RSDP command is also taken while the
issue stage runs, once the command there has all of its e' and cel_mat has
written all of its v, so the next round's e' comes in while this round's
product runs. An RSDP AR_VERIFY_ZERO then counts its v buffer as read at the
hand. A product never waits for an element of the other path. It waits only
for the product issued before it, while the other path's beats wait in their
element input. The two stages may take F_p elements from different paths in
one cycle. We keep four result slots in a ring, claimed, completed and
drained in issue order on the one ``s_o`` and ``y_o``. zvec keeps two
entries, picked by bit 0 of the slot, because only the take and issue stages
use it.

A product reads v from buffer round[1:0], AR_VERIFY_ZERO too, so the v of up
to four rounds may be loaded ahead of their products. The start of an e'
vector carries round[0] in ``ep_start_t.buffer``, and cel_mat writes the v of
that vector into buffer round[1:0]. Each slot keeps its round's buffer for
``v_show_buffer_o``, and a v buffer must have been packed before the fourth
command after the one that wrote it starts to write again. The path of each
stage is held with its complement, and the issue stage's v buffer and each
slot's v buffer carry a parity bit. The path pairs are checked in every cycle,
the issue stage's buffer while that stage runs and a slot's buffer while the
slot holds a Sign result (AR_COMMIT or AR_RESPONSE_STORED). A mismatch raises
``fault_o`` (SRAM_DED) at the next edge, or one edge later for a slot's
buffer, whose check is registered first. Result slots 2 and 3 and path 1's
element inputs carry no check, as slots 0 and 1 and path 0's inputs do not.
With one path the v buffer is the slot's, as before.

.. list-table::
   :header-rows: 1

   * - Back-to-back round pairs, PATHS = 2
     - cycles per pair, LANES = 8 / 16
     - make target
   * - AR_COMMIT, large-r, either order
     - 320 / 320
     - ``make test-arith2_large_pairs_l8``, ``_l16``
   * - AR_RESPONSE_STORED, large-r
     - 282 / 282
     - ``make test-arith2_large_pairs_l8``, ``_l16``
   * - AR_COMMIT, large-g, either order
     - 328 / 320
     - ``make test-arith2_large_pairs_l8``, ``_l16``
   * - AR_RESPONSE_STORED, large-g
     - 330 / 282
     - ``make test-arith2_large_pairs_l8``, ``_l16``

Both paths deliver four elements a cycle, with each round's e' and u' side
by side or with each e' whole before its u', as the shake squeezes them. From
eight lanes on a row takes one cycle. At LANES = 16 the W products run two
rows a cycle (Row pairs at LANES = 16 below), so large-g's pairs take
large-r's time. What binds both sets there is the H^T product, which still
takes one row a cycle and passes its n elements through the g^x tables at
two a cycle. The test fails at eight lanes or more when a pair takes more
than two SHAKE rounds (380 cycles).

The row interface addresses one word per half and chunk: ``row_addr_o[h]``
is the word address in half h and advances once per chunk of a row. With
``row_s_o`` high the address is the chunk index within the s row, which
cel_mat places after the k rows of V^T. Since that offset applies to both
halves, pass A waits while pass B reads the s row. The bank is 512 words deep
at LANES = 4 and 256 words deep otherwise.

cel_mat holds the matrix bank (V^T, W and the s row) behind RAM wrappers with
SECDED on every word, the e' store, e, and two v buffers in flops. A row read
returns data three cycles after the request (request registered, macro output
registered, then SECDED decoded). cel_arith's passes carry the metadata of
each issued row for three cycles to match and settle for five cycles before
the drain. MAT_EXPAND_V and MAT_EXPAND_W clear the cache tag when they start.
MAT_TAG_SET sets it to (seed_pk, set, generation). MAT_LOAD_V fills
the named v buffer, and ``v_o`` shows the buffer last loaded. The e' store
holds four exponents per word with a written flag and the address the word
was written at, all under one SECDED code in a 64-bit macro word. After
correction the stored address is compared with the read address, so a read
of an unwritten word, or of a word written at any other address, is a fault.
One round register gives both the macro address and the address stored with
each word, so a flip there would read or write another round's words with
matching addresses. The read word index does the same within a round. Both
carry a parity bit compared while a vector uses them, from its start until
its last word is written or its last read is issued, and a mismatch raises
the store's fault (SRAM_DED) at the next edge, before the first wrong word
leaves the read pipeline. Between vectors neither register holds data, and
the next start loads both, so an upset there is no fault. The flag that
enables the compare is held with its complement, and the pair is checked in
every cycle.

The round reaches the store from cel_arith's command register. cel_arith
takes the round's parity from the command as it is accepted, while the
sequencer's command register still checks its own parity, and sends it with
the round in ``ep_start_t``. The store compares the two when the vector
starts, so a round changed in cel_arith between the take and the start
raises the same fault in the cycle after the start. The chall1 read and its
capture also use the round, after the start and in AR_RESPONSE and
AR_VERIFY_ZERO, which start no e' vector. The take stage therefore compares
the round with its parity in every cycle in which it holds a command, and a
mismatch raises cel_arith's ``fault_o`` (SRAM_DED) at the next edge. The take
stage's own state carries one parity bit compared in every cycle, idle
included, because a state moved out of TakeIdle would take the previous
command again. Its mismatch leaves on the same round error. The read pipeline also
carries a copy of the word index beside each read, which sets the beat's
element count and last flag. When the word leaves the decoder that copy must
equal the word bits of the read address, which has just been compared with
the stored address, and a mismatch is the same fault.

A command runs in the cycle after cel_mat takes it, from a command register
that loads every cycle, so the command port reaches only flops. The abort is
registered as well, and the unit runs one cycle behind it. Only the command
take, the ready outputs and ``done_o`` see ``abort_i`` itself, so no data
register has the abort in its enable. The e-bar writes, the e' start and the
e' write beats are registered at their ports before any decode. The bank
takes every request, read, write or sweep, through one register stage. Each lane of each half has its own copy of the address, request and
write enable, so the placer can keep them near the lane's macros. The macros
make a large die on which the clock reaches them late, and an address built
by logic on its way to a macro needed hold buffers that then cost setup time.
The s-row base (k times the chunks of a V^T row) is held in a register, so the
read address of the s row adds two registers. The row writer loads its row
base in the first cycle of a write command, from the source register and the
s-row base, and takes no beat in that cycle. Its source cannot hold a beat
then, because it is switched on only at the command. No command port and no
state decode reach the row base.

The v port (``v_i``) takes a beat only into a port register, and the beat is
written to its v buffer in the next cycle from that register, at the position
that the written beats have reached, so the port reaches no part of the
buffer's write decode. The port opens from a flop and its data registers load
whenever it is open. The last flag of a beat closes the port at its
handshake, so it is closed while that beat is written and MAT_LOAD_V ends,
and no beat of a later command is taken.
``v_loaded_o`` and ``done_o`` pulse two cycles after the handshake of the
last beat. cel_arith waits for ``v_loaded_o`` before it reads the buffer, and
cel_pack packs a v buffer (section MAT_V) only after the round's s from
cel_arith, so the port register delays every reader of a loaded buffer with
its write. MAT_LOAD_V of a round writes only the buffer named by the round,
so the double buffering is kept.

``make test-arith_sign_l8`` flips the round register in a read and in a
write between two written rounds, the read word index in a read, the round
of cel_arith's command register between the take and the start of a read and
of a write, the same round just after the chall1 read of AR_RESPONSE_STORED
(once its e' read has started), AR_RESPONSE and AR_VERIFY_ZERO, and the
carried index at both stages of the read pipeline. Each flip must raise the
fault. MAT_CLEAR zeroes the store, e and every v buffer.

With PATHS = 2, cel_mat holds four v buffers, two for each path, and a buffer
index has VBUF_W = 2 bits. The buffer of round i is ``i[1:0]``: bit 0 is the
path and bit 1 the parity of the round pair. MAT_LOAD_V writes the buffer
named in its command, which the sequencer sets to the round's, and AR_COMMIT's
v goes to the buffer of the round in the e' start. That round carries a
parity bit that the store compares at the start, and ``ep_start_t.buffer``
must equal its bit 0 (assertion ``MatEpBufferRound``). ``v_o`` shows the
buffer last loaded, or the one named by ``v_show_buffer_i`` when cel_arith
starts to send a result, as with one path, and ``v_buf_o`` shows all four.
A buffer must have been packed before the fourth command after the one that
wrote it starts to write again. With one path only bit 0 of an index is used,
AR_COMMIT's v goes to the buffer of the result slot named in the e' start as
before, and assertions check that the upper bit of every other index is zero.

The e' store, e and the matrix bank stay single. The products of a pair run
one after the other, so the store keeps one write port and one read port, and
the row read rate is the one-path rate. MAT_CLEAR and the sweep after reset
clear all four buffers, so the clean-up that clears working memory after a job
covers both paths.

Row pairs at LANES = 16
~~~~~~~~~~~~~~~~~~~~~~~

At LANES = 16 a large-g row (n - k = n - m = 128 columns) fills only the
lower eight lanes of its half, so a product that issues one row a cycle
leaves half of the multipliers idle. The LANES = 16 build therefore issues two
rows a cycle wherever a row fits in the lower eight lanes of one half (128
columns). The lower eight lanes take row r with its element and the upper
eight lanes take row r + 1 with the next element. Both accumulate into the
same output columns, and the two partial sums of a column are added once, at
the drain. No matrix read port or macro is added. The mode exists at
LANES = 16 only (``pairs_built`` in ``cel_arith_pkg``), and the LANES 4 and 8
builds keep their cycles and results.

This revision runs the W products in pairs: e'_G W of AR_COMMIT and the
responses, v_G W of AR_VERIFY_ZERO and e_G W of AR_KEYGEN_SYN, all on pass A
and half A. A W pass pairs its rows when n - m <= 128, which every tiny,
small and large RSDP(G) set meets. The decision is taken from the set's
n - m, which is derived when the set is loaded, both by cel_mat at
MAT_EXPAND_W and by cel_arith when the pass starts. A set whose rows do not
fit keeps the one-row mode, its layout and its cycles.

Layout. At MAT_EXPAND_W cel_mat writes rows r and r + 1 (r even) at one bank
address, row r in lanes 0 to 7 and row r + 1 in lanes 8 to 15 of half A. A
pair row has one chunk, so the row base steps by one after every odd row.
Each lane of each half is its own macro with its own SECDED word, so the
writes of row r + 1 leave the word of row r intact. The cache tag names the
set and its generation, and a set reload bumps the generation, so a bank
written in one layout is never read in the other.

Issue. A pair pass takes the elements of rows r and r + 1 from zvec (or from
v) in one cycle, writes both into zvec as the one-row pass writes one, steps
its row count by two and issues one address per pair. The row metadata
carries both elements under one valid bit through the three cycles of the
bank read. The lower eight lanes multiply by the first element and the upper
eight by the second. The first pair of a pass overwrites every accumulator
of its half, upper lanes included. Pass A's element is ready once both
elements of the pair have arrived.

Drain. Lane l (l < 8) of a half adds the accumulator of lane l + 8 to its own
before the reducer. Lane l + 8's drained value is registered in its own lane,
as in the one-row mode, then carried to lane l in one more register, and the
sum is registered ahead of the reducer. The sum is formed like an accumulate
step: bits 19 to 0 of both values plus the fold of bits 21 and 20 of each.
That stays below 2^21 + 2^13, inside the reducer's 22-bit input. The two
registers add two cycles to the drain of a pair pass. A one-row pass
bypasses them, so its cycles at LANES = 16 are unchanged, and its pass
takes its write-back from the shorter delay line. The mode of a half holds
from the start of its pass until the last column is written back. In a pair
pass only lanes 0 to 7 hold result columns, at the positions of the one-row
layout.

Odd row counts. With an odd count of rows the last pair holds one row. Its
upper lanes take the element zero, so whatever their bank word holds (the
sweep's zero word or a word of an earlier set, each a valid codeword) adds
nothing.

Abort. ``kill`` clears a pass, its issued metadata and its write-back
pipeline, so both rows of a pair in flight are dropped together and nothing
that the drain registers still hold is written back. The next pass's first
pair overwrites every accumulator that it reads.

``make test-arith_row_pairs_l16`` checks the W products in pairs against
the testbench's reference on two sets with an odd m (m = 7 with 17 columns,
m = 127 with 128 columns) and on small-g-t192, checks that the passes issued
pairs (and none at LANES 4 and 8, ``_l4``, ``_l8``), and aborts pass A once
among its rows and once in its drain, each followed by exact rounds.

Not built yet. The H^T products (pass B) still issue one row a cycle. Their
pair mode needs the V^T layout above on half B (half A for RSDP), the s row
of VERIFY at address ceil(k / 2) issued alone with a zero upper element (it
is loaded per job and the matrix is cached, so it never shares the last
word of an odd k), and a u FIFO that pops two entries a cycle. Those
elements come from the g^x pipeline, whose two lookups a cycle already bind
an H^T product at n / 2 cycles. The plan is a second g^x table pair per set
at LANES = 16, written at descriptor load beside the first with the same
words, for four lookups and four y sums a cycle. A product then takes the
largest of its rows over two, n over four and n over the sampler's element
rate, plus its hand-over, about 110 cycles on large-g.

cel_tree
--------

cel_tree keeps a Verify side and a Sign side, each with the registers of
``tree_reg_e``. For Verify it holds the reference tree (one bit per node,
built from ``chall2_i``), a seed stack and a Merkle stack of D + 1 entries,
and the four middle digests of the fast tree.

* TR_LOAD, TR_CAPTURE: 2 LB bytes from the parser or the squeeze stream
  into a register. TR_EMIT: a register onto ``abs_o`` (or ``out_o`` with
  ``to_pack``). TR_EMIT_CHALL1_IN: ``dig_msg || dig_cmt || salt`` onto
  ``abs_o``. With ``to_path`` (verify after sign) dig_msg is the Sign side's.
  TR_EMIT_CMT_IN: ``dig_cmt0 || dig_cmt1`` onto ``ff_o``.
* TR_REF_BUILD: build the reference tree and cover and reset the stacks.
* TR_COVER_QUERY(i): ``equal_o`` high when revealed round i is the leftmost
  leaf of a cover node.
* TR_ROUND_SEED(i): for a revealed round, take the node pair from the parser
  if round i starts a cover node, expand seeds depth first (its own
  ``CSPRNG_j`` sponge commands with fast-forward inputs) and hold seed[i].
* TR_EMIT_SEED_SALT: ``seed[i] || salt`` on ``ff_o``.
* TR_LEAF(i): the Merkle leaf of round i. An unrevealed round's cmt_0 comes
  from the squeeze stream; a revealed round uses the cover node's Merkle value
  (truncated tree: once, at the cover's first leaf). Truncated: push onto the
  Merkle stack and hash siblings while the top two entries are siblings.
  Fast: absorb into context 2 and finish middle node g at the group's last
  round.
* TR_ROOT: dig_cmt0 from the Merkle stack (truncated) or from
  ``Hash_1(mid_0 || .. || mid_3)`` (fast).
* TR_COMPARE: ``equal_o`` when CALC_CMT equals DIG_CMT and CALC_CHALL2 equals
  DIG_CHALL2.

The two sides run one command at a time between them, so done pulses stay in
command order and each shared stream has one owner. The reference trees of
both sides keep one parity bit per 32 nodes, updated with every write, so an
upset during TR_REF_BUILD is seen as well as one after it. The parity is
compared while a command of the tree's side runs, and a mismatch holds
``fault_o`` until the next abort or clear. A tree keeps the last job's nodes
until its next build or clear, so an upset between jobs is wiped before the
tree is used again and is no fault. An upset between two commands of a job is
seen by the next one. The flag that says a tree holds a build is held with its
complement, and the pair is checked in every cycle.

cel_tree registers ``abort_i``, and both sides run one cycle behind it. The
ready, valid and done outputs are gated by ``abort_i`` itself, and the select
of each shared output comes from the sides' flops. ``cfg_i`` and
``shake_done_i`` are registered as well, so a command must reach cel_tree at
least three cycles after the set has changed (the sequencer's job start gives
many more), and the sponge's done pulse follows the last squeezed beat through
the port register. A command that issues sponge commands of its own pulses
``done_o`` only after the done of the last of them has passed that register,
on every core it used, so a late done is never taken for that of a later
command. The builder's two operand nodes stay in their registers,
and a pop moves only a head and a count. The squeeze, TRNG and
parser streams each enter a one-entry port register, which opens when it is
empty or when its consumer is ready, and every consumer's ready comes from
flops. The TRNG port opens only while the Sign side waits for bytes, because
its ready pauses the sequencer's watchdog. A stream therefore keeps one beat
per cycle, with one cycle more of latency, and its valid reaches only the
port's valid flop. A beat offered in the abort cycle is taken and dropped.

The Sign side holds its own registers, its own reference tree (built for the
fast tree too, with leaf i at node 5 + i), the seed-tree memory and the Merkle
memory. Both memories have 2t - 1 words (2047 at t = 1024) behind the RAM
wrapper. The fast tree uses nodes 0 to 4 for the root and the four middle
nodes and node 5 + i for round i. Every stored 256-bit half of a word is one
SECDED codeword over the data, a written flag, the word's address and the
half index. A read returns data two cycles after the request (macro output
registered, then decoded). ``fault_o`` rises one cycle later for a double
error, a clear written flag or a stored address other than the one read, and
stays high until the next Sign-side TR_CLEAR. ``sec_o`` pulses for a
corrected bit. After reset, and at every Sign-side TR_CLEAR, both memories are
swept to unwritten zero words (2047 cycles), and ``sweep_done_o`` rises when
the sweep after reset has finished. Sign-side commands wait for a sweep.

Sign-side commands:

* TR_LOAD: the bytes come from ``rng_i``, LB bytes for TREG_SEED and 2 LB
  bytes for every other register. TR_CAPTURE takes the same counts from the
  squeeze stream.
* TR_EMIT: a register onto ``abs_o`` or ``out_o``. TREG_SEED and TREG_SEED_E
  never go to ``out_o``; such a command emits nothing and raises ``fault_o``.
* TR_SEED_LEAVES: the seed tree from TREG_SEED and TREG_SALT. The root seed is
  written to node 0, then truncated: ``CSPRNG_j(seed[j] || salt)`` for
  j = 0 to t - 2 into nodes 2j + 1 and 2j + 2. Fast: ``CSPRNG_0`` into the
  four middle seeds, then ``CSPRNG_{1+g}(mid_g || salt)`` squeezing the seeds
  of group g in one output. TR_TREE_ROOT: truncated,
  ``Hash_{j+1}(node[2j+1] || node[2j+2])`` for j = t - 2 down to 0. Fast,
  ``Hash_{2+g}`` over the leaves of group g absorbed from memory, then
  ``Hash_1`` of the four middle nodes. The root also goes to TREG_DIG_CMT0.
  Both issue their own sponge commands with ``secret`` set. Operands are read
  into a two-node queue ahead of use, and the next command is presented as
  soon as the previous one's data has been absorbed, so it is taken as soon as
  the sponge has handed over the previous output. The last beat of that output
  reaches the capture through the squeeze port register in the cycle in which
  the next command's capture starts.
* TR_ROUND_SEED(i): seed[i] from the seed memory, then TR_EMIT_SEED_SALT
  gives ``seed[i] || salt`` on ``ff_o``. TR_LEAF(i): cmt_0[i] from the squeeze
  stream into the Merkle leaf of round i.
* TR_REF_BUILD and TR_COVER_QUERY as on the Verify side. A TR_COVER_QUERY
  with ``hidden`` set raises ``fault_o`` when the round is revealed.
* TR_EMIT_BODY(i): when revealed round i is the leftmost leaf of a cover node,
  the node's Merkle value (2 LB bytes), or with ``reg_sel`` = TREG_SEED its
  seed (LB bytes), as one transfer onto ``out_o`` (``to_pack``) or ``abs_o``,
  and ``equal_o`` high. Otherwise nothing is emitted and ``equal_o`` is low.
  The node is held for one cycle after its read. If the read failed its
  memory check, or a seed's node is not marked revealed in the reference
  tree, nothing is emitted and ``fault_o`` rises.
  With ``to_path`` the seed goes into cel_tree's path buffer (LB bytes)
  instead, which the Verify side reads ahead of its parser input, for verify
  after sign. The sequencer writes the Merkle values with the body and asks
  for the seeds only after verify after sign has accepted.
* TR_CLEAR: registers, reference tree, both memories and the fault flag.
* TR_ROOT and TR_COMPARE are Verify-side commands. On the Sign side they
  complete at once and raise ``fault_o``.

The Sign side's dig_msg is read a second time by the check of verify after
sign, long after the SIGN captured it. It is the only register of the side
with a check. Each 64-bit word keeps the parity bit taken when the word was
received, so an upset of the receive buffer before the last word is caught as
well. The register holds data from its last word until the next TR_LOAD or
TR_CAPTURE of dig_msg is taken, TR_CLEAR or abort, and in that time the words
of 2 LB bytes are checked in every cycle. Its valid bit is held with its
complement and the pair is checked in every cycle. A failed check raises the
side's ``fault_o`` until the next abort or TR_CLEAR (ALARM_CAUSE.PARITY). The
assertions ``SignChall1MsgHeld`` and ``OwnMsgHeld`` check that both
TR_EMIT_CHALL1_IN commands that read the register find a digest held.

In the tree testbench every Sign case also checks the Verify side's chall1
input with and without ``to_path`` against the reference bytes. The
``sign_faults`` suite (``make test-tree_sign_faults``, and
``make test-tree_paths2_sign_faults`` with two paths) flips a data bit, a
parity bit, each valid bit and a receive buffer word before the last word,
each of which must raise a fault, and bits that hold no data (after a clear,
past 2 LB bytes, once a new capture is taken), which must not.

Measured with the SHAKE core at two rounds per cycle (``tree_shake``): at
t = 1024 and lambda = 256, SeedLeaves takes 24,561 cycles and TreeRoot 24,565
for the truncated tree, and 4,201 and 8,364 for the fast tree. SHAKE is busy
in 22 of the 24 cycles of each truncated-tree call.

Two paths
~~~~~~~~~

With ``PATHS = 2`` the squeeze, fast-forward and sponge command ports come
once per core. The absorb stream still goes to core 0 only, because contexts 0
and 1 live there. With ``PATHS = 1`` the unit is the released one, cycle for
cycle.

* Each core's squeeze stream enters a holding buffer of 16 words, two digests
  at lambda 256. Every beat that a core squeezes for a sequencer command goes
  there, whatever command the tree is running, so a core hands over its cmt_1
  and cmt_0 without waiting for the other path. TR_CAPTURE and TR_LEAF read
  the buffer of core ``cmd.core`` in program order. The sequencer must
  therefore issue the tree commands that read one core's squeezed bytes in the
  order of that core's sponge commands, and name core 0 in every capture
  other than a round's cmt_1 and leaf.
* The tree's own sponge output passes the buffer. A core takes one of the
  tree's sponge commands only once every earlier output has left it, so the
  beats from that command up to the last beat of its output are the tree's
  own, and they reach the waiting side through a port register while the
  buffer keeps its digests for later commands.
* Each core's fast-forward input leaves a one-beat register. TR_EMIT_SEED_SALT
  and TR_EMIT_CMT_IN load the register of core ``cmd.core`` and end once the
  beat is in it. The tree's own hashing inputs use the register of the core
  that hashes. A sponge command of the tree waits while that core's register
  is full, because the beat there belongs to a sequencer command that the core
  has not taken yet, and the core would take the tree's command first.
* The Verify side hashes its fast-forward inputs on core 1 (seed expansion in
  TR_ROUND_SEED and Merkle siblings in TR_LEAF). Its sponge commands that
  absorb the byte stream, the fast tree's leaves into context 2 and the fast
  TR_ROOT, run on core 0 where that stream goes. The Sign side hashes on
  core 0, except for the steps of TR_SEED_LEAVES that run on core 1 (below).
* TR_LOAD, TR_CAPTURE and TR_EMIT of TREG_CMT1 use the cmt_1 register of core
  ``cmd.core``, which both sides share. A Sign-side TR_LOAD takes TRNG bytes,
  as for the side's other registers.
* The Sign side keeps one round seed per core. TR_ROUND_SEED loads the seed
  of core ``cmd.core`` and TR_EMIT_SEED_SALT sends that core's seed, because
  both rounds of a pair load their seeds before core 0 hashes its cmt_1.

Most of the new storage carries a check. A failed check sets a flag that
holds ``fault_o`` (ALARM_CAUSE.PARITY) until the next abort or TR_CLEAR of
either side. Both also empty the holding buffers and the fast-forward and
cmt_1 registers, and an abort clears the own-output flags and returns the
cores of the running command to core 0 with a matching parity. TR_CLEAR
reloads those cores as every tree command does. One upset of any of them
therefore raises one fault. The cmt_1 registers' control, the own-output port
registers, core 1's round seed and registered sponge done, and the fault flag
itself carry no check, as the sides' control state, the port registers and
core 0's round seed carry none.

.. list-table::
   :header-rows: 1

   * - Storage (per core)
     - Check
     - Checked
   * - holding buffer words
     - parity per word
     - while the word lies below the level
   * - holding buffer pointers and level
     - one parity bit
     - every cycle
   * - fast-forward register
     - parity over the beat
     - while it holds a beat
   * - fast-forward valid bit
     - complementary pair
     - every cycle
   * - cmt_1 register words
     - parity per word
     - while the register holds a value, for the words of 2 LB bytes
   * - cmt_1 valid bit
     - complementary pair
     - every cycle
   * - own-output flag
     - complementary pair
     - every cycle
   * - cores of the running command (one copy)
     - one parity bit
     - every cycle
   * - own-output port register
     - none
     - never
   * - cmt_1 control (state, source, core, word count, one copy)
     - none
     - never
   * - round seed (core 1 only, Sign side)
     - none
     - never
   * - registered sponge done (core 1 only)
     - none
     - never

With two paths TR_SEED_LEAVES spreads its steps over both cores. Truncated
step j runs on core j mod 2. In the fast tree the middle seeds are made on
core 0 and group g runs on core g mod 2. The root seed therefore stays on
core 0, and TR_TREE_ROOT runs on core 0 as before. We issue the steps in
order, each command and then its beat into the fast-forward register of the
step's core, so core 1 absorbs and permutes one step while core 0 squeezes the
one before. Core 0's output takes the side stream as usual. Core 1's own
output bypasses it and goes to a second capture with a write slot of its own,
so both cores squeeze at full rate at once and each beat goes to the oldest
step of the core that squeezed it. The two write slots share the memory port
and take turns when both hold a node. A slot fills at most every second cycle
(a seed has two words or more), so it is always written before it fills again.
A node is read only while neither capture nor slot owes it, and the node
memory ends with the same words as with one path. With the SHAKE core
(``make test-tree_shake_paths2``), at t = 1024 and lambda = 256 SeedLeaves
takes 12,815 cycles for the truncated tree and 2,130 for the fast tree.

With two paths each core's capture state carries one parity bit: the active
flag, node address, last node, word count and (core 0) chunk length of the
capture, the write slot's valid flag and address, the owed-command count and
(core 1) the slot turn flag. The bit is written from the next state in every
cycle, so an upset shows as a mismatch in the cycle after it, and the Sign
side's fault flag holds it until the abort or TR_CLEAR (ALARM_CAUSE.PARITY).
The check covers TreeRoot's captures on core 0 as well. The node data in the
assembly registers and write slots and the step's core register carry no
check. With one path core 0's capture state has no check, so the shipped
build is unchanged.

The sequencer holds back only core 0 while TR_SEED_LEAVES is queued or
running. This is enough, because the program waits for every unit before
TR_SEED_LEAVES and the next sponge command after it goes to core 0, so no
sequencer command reaches core 1 until the build has ended. Two assertions
of cel_seq check this: ``SeqExpansionCore1Empty`` (core 1 has no command
outstanding when TR_SEED_LEAVES issues) and ``SeqExpansionNoCore1Command``
(no sponge command is offered to core 1 while the expansion holds core 0
back).

Five suites of the unit testbench (small, fast, corrupt, sign_small and
sign_faults) also run with two paths (``make test-tree_paths2_small`` and the
other ``tree_paths2`` targets). There the rounds alternate between the cores,
core 1 hands over its digests of a pair before core 0, and the results still
match the testbench's reference. ``make test-tree_paths2_hold`` holds each
core's fast-forward beat, and upsets a holding buffer word and the level, the
fast-forward register and its valid pair, a cmt_1 register word and the
own-output flag of each core. It also flips each register of the cores of
the running command while the unit is idle, and after the abort or TR_CLEAR
that ends the fault, a capture and a fast-forward beat on each core must come
out right with no fault. It does not upset the buffer pointers or the cmt_1
valid pair. The same suite flips the capture address, word count, owed count,
write slot address, last node and parity bit of each core's capture while
SeedLeaves runs (truncated and fast tree), and one of them while the unit is
idle. Each must raise a fault, and after the abort a SeedLeaves must give the
reference's round seeds. At the top level
``make test-param_paths2.fault_path1_tree_hold_sign`` and
``make test-param_paths2.fault_path1_tree_cmt1_sign`` flip a live word of core
1's holding buffer and of its cmt_1 register during a SIGN with verify after
sign, which must end with FAULT and PARITY alone, as must
``make test-param_paths2.fault_path1_tree_capture_sign`` and
``make test-param_paths2.fault_path1_tree_capture_core0_sign``, which flip
core 1's capture address and core 0's capture word count while the SIGN's
SeedLeaves captures a step.
``make test-param_paths2.fault_path1_tree_cores_idle`` flips each register of
the cores of the running command between jobs. That is a fault outside a job,
so the SIGN behind it ends KEY_POLICY, and the KEYGEN, SIGN and VERIFY after
it must match the model with no alarm.

The testbench's sponge runs one command at a time on each core and checks the
core of every step. ``make test-tree_paths2_sign_split`` builds both tree
kinds at lambda 128, 192 and 256 with t from 2 to 127, even and odd, under
backpressure, and checks every round seed, the released seeds and the root
against the reference.

cel_pack
--------

The parser takes the DMA read stream as a byte queue, independent of beat
boundaries. PK_PARSE_BYTES forwards bytes, PK_PARSE_ELEMS unpacks elements
of width ``wp`` or ``wz``, checks each against p or z and checks the padding
bits, and forwards an out-of-range element as zero. PK_PARSE_END consumes the
rest of the current read, which must be zero, reports the sticky
``invalid_o`` and clears it. The parser has no other operation.

The byte queue holds 16 bytes and accepts a DMA beat of up to 8 bytes while
it holds 8 or fewer. A beat is written behind the registered fill, and the
bytes that a command takes in the same cycle are shifted out of the result.
The count of bytes taken therefore drives only that shifter and the new fill,
and never the write position of the arriving bytes. The fill, the ready and
the bytes offered in each cycle do not depend on this order. The write side
reads a second register copy of the fill (``queue_tail_q``), which synthesis
keeps, so that the copy read by the pop logic drives few loads. An assertion
checks that the two copies are equal.

The unpacker merges a fill into its accumulator at the held bit count and then
shifts out the elements of the beat it offers. The element decision then
drives a single shifter.

The packer runs PK_EMIT: up to three sections in order, each packed from
element 0 and padded to a byte, into one byte stream to the shake or to the
DMA, at 8 bytes per cycle. SEC_KEY_SEEDPK takes seed_pk bytes and SEC_KEY_S
takes s elements (F_p) from cel_keys.

The packer registers the element width of a section, its mask and the bit
offsets of elements 0 to 8 when the section starts. The packing shifters then
take their shift amounts from registers, and neither the section select nor a
multiply lies ahead of them. The width is taken from the parameter set, which must not
change while a command runs (assertion ``WidthHeld``). A v section starts at
element 0 and steps by eight, so the element index selects a whole group of
eight v elements with no adder ahead of the select (assertion
``MatGroupAligned``).

With PATHS = 2 the packer has one shake output per core (``shake_valid_o[c]``
and ``shake_ready_i[c]``) and one beat shared by both. A PK_EMIT towards the
shake offers its stream only to core ``cmd.core`` and takes that core's ready,
and the core is held with the command, so exactly one stream is offered at a
time. Emit commands run in the order they were issued. An emit to a core that
has no absorb running therefore holds back every later emit, and the program
must issue the absorb of each stream before any command that waits for a later
stream. The y of a path-1 round goes to core 0 (dig_chall2) and its cmt_0 input
to core 1, each named in its own command. The parser does not change, because
cel_arith, cel_mat and cel_tree take the round's path from their own commands.
Assertions check each core's handshake (``ShakeHold``), one stream at a time
(``OneShakeStream``) and that the named core is built (``CoreBuilt``).

cel_keys
--------

Slot valid, policy, set and generation are reset flops, held twice with a
parity bit on each copy. A copy that fails its parity is rewritten from the
other and pulses ``sec_o``, and copies that cannot be resolved make the slot
read empty. seed_sk, seed_pk and
s are stored in SECDED-protected RAM, behind ``cel_keys_mem``, and
``cel_keys_gather`` packs the s elements of a store into words of four.
``zeroize_all_i`` (a lifecycle change, or a key store fault outside a job) clears every
slot's flags at once, drops the running command, its queued read words and
the word still in flight from the RAM, and sweeps both RAMs to zero, whether a
job runs or not. A KEY_ZEROIZE that it cuts short still reports done, because
the sweep erases its slot as well, so a revoke or a clean-up that waits for it
goes on without an abort. seed_sk leaves only on ``secret_o`` towards cel_shake.
KEY_IMPORT stores seed_pk bytes and s elements from the parser without making
the slot valid; KEY_COMMIT makes it valid with policy verify.

For KEYGEN, KEY_STORE_SK takes seed_sk from the random bytes, KEY_STORE_SEEDPK
takes seed_pk from the squeeze stream and KEY_STORE_S takes s from cel_arith.
KEY_EMIT_PK sends seed_pk on ``pk_o`` and then s on ``pk_s_o`` to the packer,
and KEY_COMMIT_SIGN makes the slot valid with policy sign and verify. Every
output port of the slot read queue shows zero data unless its own read is
running.

cel_dma
-------

The data read client delivers ``len`` bytes from ``addr`` as a contiguous
byte stream to the destination in the command. The write client writes the
bytes of ``wr_i`` to ``[addr, addr + len)``, with strobes for unaligned ends.
A write command with ``zero`` set writes ``len`` zero bytes and takes nothing
from ``wr_i``.
``rd_done_o`` and ``wr_done_o`` pulse when a command has finished, a write
only once every B response has arrived. The data read buffer holds 128 beats
in a two-port RAM with SECDED, so eight 16-beat bursts can be outstanding
while the consumer keeps up, and credits keep a stalled consumer from
blocking descriptor reads. A word is checked as it leaves the RAM. A corrected
word pulses ``sec_o``, which CORR_COUNT counts like the other memories. A word
with a double-bit error is delivered as a failed beat and pulses ``fault_o``
at least one cycle before the ``rd_done_o`` of its command, so cel_seq stops
the job with FAULT (cause SRAM_DED) before it can see a bus error. With no job
running the same pulse is a fault outside a job, which raises the alarm and
keeps the slots. The descriptor buffer (16 beats) is in flops and has no check. A stray response that no data command takes, or
one during an abort, is reported on ``bus_error_o``; cel_jobq then stops the
ring, or ends the held job with BUS_ERROR. On a bus error the read client still
delivers the rest of the command's bytes as zeros and pulses ``rd_error_o``
with ``rd_done_o``. ``abort_i`` drops the data client's commands and drains
its outstanding bursts; descriptor and completion traffic continue.

Every AXI channel meets the bus at a register. R enters through a two-entry
register slice (cel_skid) and B through one register, because the write
tracker takes a response every cycle. Each field is in flops before the
trackers decode it, and ``m_axi_rready_o`` and ``m_axi_bready_o`` are
registers. AR and AW each leave from one request register, which is loaded
only while it offers nothing, so nothing ever waits behind an offered
request. Each offers a new burst every other cycle at most, which keeps up
with R and W for bursts of two beats or more. W leaves through a slice of the same
form as R whose skid entry also carries the beat's ID. The ready inputs only
clear the request registers or move the W slice, so each reaches flops
alone. An abort zeroes the data and strobes of a data beat in the W skid
entry, since only the beat already presented must keep its payload. The W
slice passes a beat a cycle, so a burst, whose beats are all buffered before
it is granted, leaves with no gap while WREADY is high. A read burst counts
as outstanding from the cycle it is loaded into the AR register until its
last beat leaves the R slice. The limit of eight therefore holds for a burst
waiting on AR and for beats waiting in the R slice, and an abort drops those
too. The R slice passes one beat per cycle and only fills while the tracker
pads a burst cut short by an early RLAST. Each response slice adds one cycle
between the bus and the tracker. A write burst is offered on AW from the
cycle after its load, before its first beat can reach W, so W never leads
AW. The ready registers are reset low and rise at the first edge after
reset, and no burst is loaded before that edge, which keeps every AXI valid
and ready low in the first cycle after reset, as the Reset section of the
interface specification requires.

A burst enters its tracker when it is loaded, and a response matches it
only once AR or AW has taken it. Each tracker counts, per ID, the bursts that
the bus has taken and that have not ended. The handshake is registered before
it counts, which still comes before any response to that burst leaves its
slice. A response whose ID has no such burst at its own handshake is stray,
also when a burst of that ID waits in the request register, and that burst
completes when the bus takes and answers it. Each R beat enters the R slice
with the number of bursts of each ID that AR had taken by then, counted
modulo 16, and leaves it known only while that number is ahead of the bursts
of its ID ended since. A beat held in the slice while a cut burst is padded
is so judged as at its handshake, even when AR takes a burst of its ID during
the wait.

The bus watchdog (cel_dma_watch) keeps seven wait counts: one each for AR,
AW and W while a request or beat is offered, and one per ID on R and on B
while the tracker holds a burst of that ID that the bus has taken and not
ended (R only while R ready is high). A count restarts at the handshake it
waits for, and one that reaches BUS_BOUND sets the stall, held in three
voting copies until reset. Each count has a parity bit, and a count that
fails it restarts from zero, so an upset delays a stall by one bound at most
and never declares one. The trackers load no new burst while any count
stands at the bound's floor of 4,096 or above, nor once the stall is set.
Every stall follows a cycle with a count at or above the floor, also after a
write that lowers BUS_BOUND, and the flag comes from the count registers
alone, not from the bound. So no request is first offered on AR or AW once
the bus is stalled, and a request already offered stays offered until it is
taken. A wait of 4,096 cycles or more therefore holds back new bursts until
it ends. With the stall set the trackers hand no beat to a client, report no stray and sign no write
done, while R and B ready stay high, so late responses drain into the
trackers. W still sends the beats of every burst loaded before the stall,
since its AW is taken or offered, and an abort turns the data beats among
them into zero strobes.
``idle_o`` and ``wr_idle_o`` read high, and ``abandoned_o`` stays high until
both trackers are empty. cel_seq stops the held job with BUS_ERROR and skips
the zero overwrite of its output, and cel_jobq stops the ring, drops the
record in progress and reads idle with no job held. The stall comes from a
count alone, never from firmware, and only a reset clears it.

The bounds themselves (cel_csr_bound) are three copies of 24 bits with a
bitwise vote. Every cycle writes the vote back, a copy that differed pulses
the corrected-upset count, and the value in use is held at the floor of
4,096 as well, so even a double upset cannot bring it below the floor. The
entropy wait count in cel_csr_entropy runs while a request has bytes to
place and the TRNG buffer is empty, restarts at every word taken and, like
the bus counts, restarts on a parity error.

cel_jobq and cel_csr
--------------------

cel_jobq keeps the ring indices, fetches up to DESC_PREFETCH descriptors
ahead through the descriptor client, hands jobs to cel_seq in order and
writes each completion once cel_seq has returned the result and ``wr_idle_i``
is high.

A stray response on ``bus_error_i`` ends the held job with BUS_ERROR until the
first beat of its completion record is handed to the DMA. That beat takes a
stray of its own cycle directly into its status, and the second beat follows
the flag, so a record never reads OK with zero bytes because of a stray. The
response slice and the DMA's stray register put ``bus_error_i`` two cycles
behind the bus. The first beat therefore waits three cycles after the
record's command is taken (JOB_CPL_SEND), which covers a stray that was on the
bus up to the cycle after the command was taken and costs two cycles per job.
cel_seq sees ``job_bus_error_o`` while it still holds the job, so a PRESIGN
whose stray arrives after its program has ended loses its binding and gets
its scrub, and a KEYGEN or IMPORT_PK that has committed its slot gets its
revoke (see Late bus error of a slot write), before the job queue can offer
the next job. cel_csr holds the register file, the descriptor table with derived
values and generations, the entropy buffer that serves ``rng_req_t``
requests, the alarm and the counters. Each table entry is held twice in
``cel_csr_sets`` with a parity bit on each copy, and a copy that fails is
rewritten from the other and counted in CORR_COUNT.

Every APB, TRNG and lifecycle input of the top reaches a flop in cel_csr
before any decode, because the inputs arrive a third of the clock period late.
The APB address, write flag, data and strobes are captured in the setup phase
(with ``psel_i`` high and no transfer held) and the register decode, the write
enables, the error checks and the read mux run from those flops in the access
phase. The response is registered, so every access takes exactly one wait
state and a write takes effect at the edge that raises ``pready_o``.
``penable_i`` and ``pprot_i`` feed only assertions. An access phase whose setup
fell in reset is captured in the first cycle after reset and answered a cycle
later.

TRNG words pass through a one-word input register before the 16-word buffer.
``entropy_ready_o`` is a flop, so it is decided a cycle ahead. It is set only
while the buffer level, the staged word and a word that may be taken in the
current cycle leave a free entry, so a word taken is never refused by the
buffer. The port still takes one word per cycle while the buffer drains as
fast, and the buffer still fills to all 16 entries while no job reads it.

``lc_state_i`` is registered as it is, and the TEST/PROD decode runs from that
register. A change is found by comparing the decode with its own registered
copy, so ``lc_change_o`` and ``zeroize_all_o`` rise two cycles after the port
changes. STATUS.LC_TEST, the TEST_SEED and TEST_SALT write check and the test
seed source follow the decode one cycle after the port changes.

The table shows what lies between each input and its first flop in the
netlist of ``make synth-unit UNIT=cel_csr``.

.. list-table::
   :header-rows: 1

   * - Input
     - First flops
     - Logic before them
   * - ``psel_i``
     - request valid, and the captured request through its enable
     - one AND with two flop outputs, fanout buffers, the enable mux
   * - ``paddr_i[11:2]``, ``pwrite_i``, ``pwdata_i``, ``pstrb_i``
     - captured request
     - the enable mux
   * - ``penable_i``, ``pprot_i``, ``paddr_i[1:0]``
     - none
     - not used by the logic
   * - ``entropy_valid_i``
     - staged valid, and the staged word through its enable
     - one AND with the ready flop, fanout buffers, the enable mux
   * - ``entropy_data_i``
     - staged word
     - the enable mux
   * - ``lc_state_i``
     - lifecycle register
     - none

Everything that cel_jobq copies into a completion record is checked in every
cycle while a job is held, from the cycle that starts it to the one that
issues its completion. The record fields carry a parity bit each, and the
values that place the record and order the ring sit in ``cel_jobq_hold``, a
copy pair with parity on the first copy whose output is the copy with good
parity. A pair that disagrees repairs itself in the next cycle. The counters
and flags of the queue and of the prefetch are packed into such pairs that
load their next value in every cycle, so the next value is always computed
from the repaired one. Every one of these registers carries ``keep``, because
synthesis would otherwise join the equal copies and fold the compare to a
constant.

.. list-table::
   :header-rows: 1

   * - Registers in ``u_jobq``
     - Content
     - Check
   * - ``state_q``
     - JOB_IDLE, JOB_OFFER, JOB_RUN, JOB_CPL_WAIT, JOB_CPL_SEND as
       ``D3_CODE[1]`` to ``D3_CODE[5]``
     - ``cel_d3_check``, always; one bit off is read as the code
   * - ``tag_q``, ``tag_parity_q``
     - tag
     - parity, while held
   * - ``status_q``, ``status_parity_q``
     - status
     - parity, while held
   * - ``out_bytes_q``, ``out_bytes_parity_q``
     - output byte count
     - parity, while held
   * - ``job_bus_error_q``, ``job_bus_error_copy_q``
     - bus error of the job
     - the two agree, while held
   * - ``job_fault_q``, ``job_fault_copy_q``
     - a failed check of the held job
     - the two agree, always
   * - ``job_parity_q``
     - parity groups of ``job_o``
     - recomputed, in JOB_OFFER
   * - ``u_run_idx``
     - ring index of the job
     - copy pair (``value_q``, ``parity_q``, ``copy_q``), while held
   * - ``u_cons``, ``u_cpl_prod``
     - RING_CONS, CPL_PROD
     - copy pair, always
   * - ``u_ring_base``, ``u_cpl_base``, ``u_ring_mask``
     - RING_BASE bits 39:6, CPL_BASE bits 39:4 and the ring mask
     - copy pair, always
   * - ``u_send``
     - record command sent, beats sent, settle count, first beat was FAULT
     - copy pair, always
   * - ``u_flags``
     - stale, taken by cel_seq, written again, failed write, stopped
     - copy pair, always
   * - ``u_cpl_count``
     - completion writes in flight, stale ones among them
     - copy pair, always
   * - ``u_fetch.u_count``
     - read and fill index, fill and head slot, beat, reads in flight and
       stale, request and its stale flag, settle of a moved base
     - copy pair, always
   * - ``cpl_low_q`` to ``cpl_high_q`` and their ``_copy_q``
     - the completion address steps, twice
     - the two sums agree, in JOB_CPL_WAIT once summed
   * - ``cpl_sum_wait_q``, ``cpl_sum_wait_copy_q``
     - steps still to go
     - the two agree, always
   * - ``u_cpl_addr``
     - address bits 39:4 of the completion record
     - copy pair, in JOB_CPL_SEND
   * - ``u_fetch.req_addr_q``, ``req_addr_parity_q``, ``req_addr_copy_q``
       and the two sets of steps
     - descriptor read address, twice
     - the copies agree before the request is offered; copy pair while it
       is offered
   * - ``u_fetch.entry_q[]``
     - prefetched descriptor with a parity bit per field and its two flags
       held twice
     - parity and copies, when the job is taken

The completion address (CPL_BASE plus 16 times the ring index of the job
masked by the ring mask) is summed from the checked copies in three registered
steps of at most 15 bits each, starting in the cycle the job starts. The
steps are built twice, and the sum is loaded into ``u_cpl_addr`` in every
cycle of the wait for ``wr_idle_i`` but leaves JOB_CPL_WAIT only while both
sums agree, so the record address never comes from a plain sum register. A
job that ends at once (BAD_JOB, a failed descriptor read or a failed
descriptor check) therefore waits two cycles more before its completion is
offered. The step count is held twice and a step still to go in either copy
is taken by both, so its upset can only lengthen the wait. The descriptor
read address is split in the same way and built twice as well. A read
request is offered to the DMA only while its two addresses agree. One whose
copies disagree before it is offered is withdrawn, the fetch index steps
back, and the request is made again once the steps have settled. Once it is
offered, the first copy carries parity, so the copy with good parity drives
the port and the other is repaired, and the read always goes to the ring
entry. In ``make synth-unit UNIT=cel_jobq`` the unit has 11,122 cells, and
the worst path, from the offered read address through its check and the
record status to ``cpl_o``, has 2.14 ns of slack by ideal clocks and wires
and 1.07 ns by the layout estimate, with a third of the period given to the
logic outside each port.

A failed check while a job is held sets the job fault pair, which stays set
until the queue is idle again, and the record then goes out as FAULT with zero
output bytes and, when the tag failed, a zero tag. When the first beat went
out without FAULT and a check fails before the last beat is taken, the queue
returns from JOB_CPL_SEND to JOB_CPL_WAIT and writes the record again. The
flag ``skip`` in ``u_flags`` keeps the first write's response out of CPL_PROD;
it belongs to the newest completion write, so it is cleared by the response
that arrives while that write is the only one in flight, and the second
command waits for it. The check of a prefetched descriptor at the take is
kept off the record output, because the record is sent only from
JOB_CPL_SEND. ``fault_o`` is registered and pulses once for the first failed
check of a job, or for each failed check with no job held. It stays high
while a flagged job is offered, so cel_seq ends that job with FAULT once it
takes it. cel_top passes ``fault_o`` as the PARITY cause of the unit faults,
so cel_seq decides as for any unit fault whether it ends a running job or is
a fault outside a job. With no job held (JOB_IDLE) a copy pair that repairs
itself, or a state one bit from its code, pulses ``corrected_o`` instead of
``fault_o``; a state further from every code is still a fault.
The interrupt coalescing count, timer and timing flag
carry one parity bit (``cel_par_check``). A mismatch raises the completion
interrupt in the next cycle, clears the three registers and raises
``fault_o`` for one cycle, and it never sets the record's FAULT.
