Celandine-PQC interface specification
=====================================

The engine runs CROSS-style key generation, signing and verification for
firmware-loaded parameter sets. Firmware loads parameter sets over APB, posts
jobs in a descriptor ring in system memory and rings a doorbell. The engine
fetches jobs over its AXI4 manager, runs them one at a time in ring order,
writes one completion record per job in ring order, and raises a coalesced
level interrupt. Secret seeds never leave the engine.

This document is the reference for the testbench and the reference model. The
algorithms follow the CROSS KeyGen, Sign and Verify procedures as given in
*High-Performance FPGA Accelerator for the Post-quantum Signature Scheme
CROSS* (the reference paper), Section 2.2, Algorithms 1 to 3. The paper gives no byte
encodings, so the encodings below are the project's own. Conformance to
published parameter sets is a firmware matter and is not claimed.

Ports
-----

One clock domain (``clk_i``) with one active-low asynchronous reset
(``rst_ni``).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 64 MHz target
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb_i``
     - in
     - 4
     - must be ``4'hF`` on writes, otherwise the write is ignored with ``pslverr_o``
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 response
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write channels: 40-bit address, 64-bit data, 4-bit ID, INCR bursts
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 read channels, same widths
   * - ``entropy_valid_i``, ``entropy_ready_o``, ``entropy_data_i``
     - in, out, in
     - 1, 1, 32
     - TRNG words, valid/ready
   * - ``lc_state_i``
     - in
     - 8
     - lifecycle: ``8'hA5`` is TEST and ``8'h3C`` is PROD; any other value is invalid, acts as PROD and raises LC_INVALID
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``alarm_o``
     - out
     - 1
     - level, high while ``ALARM_CAUSE`` is not zero

AXI4 manager rules
~~~~~~~~~~~~~~~~~~

* Every burst is INCR with ``AxSIZE = 3`` (8 bytes), 1 to 16 beats, and never
  crosses a 4 KiB boundary. Addresses of bursts are 8-byte aligned. Unaligned
  buffer starts and ends are handled with write strobes and by dropping read
  bytes.
* ID 0 carries descriptor reads and completion writes. ID 1 carries job data.
* At most 8 read bursts are outstanding.
* A response other than OKAY on a data or descriptor read, or on a data write,
  is a bus error of the job (status ``BUS_ERROR``).
* A response other than OKAY on a completion write stops the ring and sets
  ``IRQ_STATUS.RING_ERROR``.
* An R beat or B response with an ID that has nothing outstanding, or an RLAST
  on the wrong beat, is a bus error. A burst is outstanding from its AR or AW
  handshake, so a response whose ID has bursts only waiting to be taken on AR
  or AW is such a response. A stray response counts for the job that the
  engine holds from the cycle the engine takes the job from the ring until
  the job's last data response, and that job then ends with ``BUS_ERROR``
  unless it ends with ``FAULT`` or ``ABORTED``. From the AW handshake of the
  job's completion record on, or with no job held, a stray response stops
  the ring with ``RING_ERROR`` and leaves the record as it was written. In
  between it may do either.
* A stray response that arrives while a data transfer of the held job is in
  progress is a bus error of that transfer (see Faults and abort). One that
  arrives at any other time in the window lets the job run to its end and
  changes only its completion, which reads ``BUS_ERROR`` with zero output
  bytes. Output bytes the job wrote stay in host memory, and a SIGN, VERIFY or
  ZEROIZE_SLOT leaves its slot as the job left it. A job that ends with
  ``BUS_ERROR`` never leaves a new key in a slot, though: when a KEYGEN or
  IMPORT_PK has stored its key, the engine zeroizes that slot before it takes
  the next job, with no alarm. SLOT_INFO shows the slot empty before CPL_PROD
  counts the completion, unless the working memory of a discarded presign is
  being cleared at that time, in which case the slot is zeroized right after
  that clear. A PRESIGN parks nothing (see Presign).
* The engine never drives a secret seed, an unrevealed seed-tree node or an
  error-vector element on the write data channel.

Bus stall
~~~~~~~~~

The engine bounds every wait on the subordinate. It counts, for each of AR,
AW and W, the cycles in which a request or beat is offered and not taken, and
for each ID on R and on B, the cycles in which a burst of that ID is owed and
nothing of that ID arrives. A burst is owed from the cycle after its address
handshake until its last beat or its response. A count restarts from zero
in every cycle in which it does not count: a cycle with the handshake or the
arrival that it waits for, a cycle in which it has nothing to wait for and,
for R, a cycle with ``m_axi_rready_o`` low. A handshake on another channel
or of another ID restarts nothing.

The count of an ID on R or B therefore starts at the address handshake that
makes a burst of that ID owed while none was, and not at the ID's last beat
or response before it. With the subordinate stopped, the last restart of a B
count is the later of the ID's last B response and that address handshake,
and likewise for R. When a count restarts last in cycle t, it reaches
BUS_BOUND in cycle t + BUS_BOUND + 1 and the bus is stalled from cycle
t + BUS_BOUND + 2. ALARM_CAUSE.BUS_STALL is set at the end of that cycle.
The counts run side by side and never one after another, so the first to
reach BUS_BOUND declares the stall. Once the bus is stalled:

* ALARM_CAUSE.BUS_STALL is set, IRQ_STATUS.RING_ERROR is set and the ring
  stops (STATUS.RING_STOPPED). RING_RESET does not restart it.
* Every burst still owed is abandoned. The engine sends no further request
  on AR or AW, and a request that it already offers stays offered. Its burst
  is abandoned too once it is taken. Because no new request is offered
  while any count stands at 4,096 or more, none is first offered once the
  bus is stalled. W still
  carries the beats of every burst that AW has taken or offers, so a
  subordinate that recovers sees whole bursts. ``m_axi_rready_o`` and ``m_axi_bready_o`` stay high,
  and every R beat and B response that arrives later is taken and dropped.
  An abandoned burst's ID is never used again, so a late beat never reaches a
  later transfer. STATUS.ABANDONED is set while any abandoned burst is owed or
  any request is still offered.
* The job that the engine holds, if any, gets no completion record and
  CPL_PROD does not count it. A program still running stops with BUS_ERROR
  and clears its working memory, and output bytes it wrote stay as they are.
  A completion record not yet fully handed to the DMA is dropped. No further
  job is taken.
* Once no job is held, STATUS.IDLE is set while STATUS.ABANDONED may still be
  set. Quiesce therefore reports idle with transfers abandoned.

The only recovery from a stall is a reset of the engine together with its
AXI subordinate (see Reset). BUS_BOUND applies from the cycle after its write
to every count, including those already running.

Build parameters
----------------

``cel_top`` takes the build parameters below. No parameter changes a port, and
HWCFG reports every one. The shipped build uses the defaults.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Effect
   * - LANES
     - 4, 8, 16
     - 8
     - multiply-accumulate lanes of the arithmetic, so the cycles of its products
   * - KECCAK_ROUNDS
     - 1, 2
     - 2
     - Keccak-f rounds per cycle of each SHAKE core
   * - KEY_SLOTS
     - 4 to 32
     - 16
     - number of key slots
   * - DESC_PREFETCH
     - 2 to 8
     - 4
     - descriptors held from RING_CONS on (see Ring operation)
   * - PATHS
     - 1, 2
     - 1
     - CROSS-ID paths (a SHAKE core with its samplers each) that run rounds of
       SIGN, PRESIGN and VERIFY at the same time. Ports, registers, statuses,
       output bytes and the handling of faults are those of one path, and only
       the cycles change (see Timing figures). With two paths every job whose
       program reaches its end takes four cycles more, in which both paths
       are stopped and cleared. SHAKE_BUSY counts the busy cycles of core 0. The storage
       that the second path adds is listed in Faults and abort

Reset
-----

``rst_ni`` resets the whole engine, and the AXI subordinate must be reset with
it. ``rst_ni`` may fall at any time and must rise in step with ``clk_i``, from
a reset synchronizer outside the block. While ``rst_ni`` is low and during the
first cycle after it rises, ``pready_o``, ``entropy_ready_o`` and every AXI
valid and ready output are low.

After reset every key slot is empty, no parameter set is loaded, the ring is
disabled and every register holds its reset value. The engine then sweeps
every working memory to zero (matrix bank, e' store, tree memories, key slot
storage and g^x tables) and sets ``STATUS.READY``. APB accesses are accepted
from the second cycle after reset. Until ``STATUS.READY`` is set:

* a parameter-set load ends with ``NOT_READY`` and changes no set;
* a doorbell is recorded but no descriptor is fetched.

For a reset of the engine alone (without the AXI subordinate), firmware first
sets ``CTRL.QUIESCE`` and waits for ``STATUS.IDLE`` with ``STATUS.ABANDONED``
clear. ``STATUS.IDLE`` is set when no job runs, no descriptor is prefetched
and no AXI transfer is outstanding, or, after a bus stall, when no job is
held. After a bus stall (ALARM_CAUSE.BUS_STALL) the engine and its
subordinate are reset together (see Bus stall).

Registers
---------

All registers are 32 bits. Reserved bits read as zero. A read or write of an
unmapped address completes with ``pslverr_o`` and has no effect. A write to a
read-only register completes without ``pslverr_o`` and has no effect. A
write-only register reads as zero. Accesses complete in one wait state or
none.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - ``0x43454C31``
   * - 0x004
     - HWCFG
     - RO
     - [4:0] LANES, [7:5] KECCAK_ROUNDS, [13:8] KEY_SLOTS, [17:14] DESC_PREFETCH, [20:18] PARAM_SETS, [22:21] PATHS
   * - 0x008
     - CTRL
     - RW
     - [0] RING_EN, [1] QUIESCE, [2] RING_RESET (write 1, reads 0), [3] TEST_SEEDS
   * - 0x00C
     - STATUS
     - RO
     - [0] IDLE, [1] READY, [2] RING_STOPPED, [3] JOB_ACTIVE, [4] LC_TEST, [5] LOAD_BUSY, [6] ABANDONED
   * - 0x010
     - RING_BASE_LO
     - RW
     - [31:6] base address bits 31:6
   * - 0x014
     - RING_BASE_HI
     - RW
     - [7:0] base address bits 39:32
   * - 0x018
     - RING_SIZE
     - RW
     - [6:0] entries: 2, 4, 8, 16, 32 or 64
   * - 0x01C
     - RING_PROD
     - RW
     - [6:0] producer index (doorbell)
   * - 0x020
     - RING_CONS
     - RO
     - [6:0] jobs started
   * - 0x024
     - CPL_BASE_LO
     - RW
     - [31:4] completion ring address bits 31:4
   * - 0x028
     - CPL_BASE_HI
     - RW
     - [7:0] completion ring address bits 39:32
   * - 0x02C
     - CPL_PROD
     - RO
     - [6:0] completions written
   * - 0x030
     - CPL_CONS
     - RW
     - [6:0] completions consumed by firmware
   * - 0x034
     - ABORT
     - WO
     - [6:0] ring index of the job to abort
   * - 0x038
     - RUNNING
     - RO
     - [31] a job runs, [6:0] its ring index
   * - 0x040
     - IRQ_STATUS
     - RW1C
     - [0] CPL, [1] RING_ERROR, [2] ALARM, [3] LOAD_DONE
   * - 0x044
     - IRQ_ENABLE
     - RW
     - same bits as IRQ_STATUS
   * - 0x048
     - COAL_COUNT
     - RW
     - [7:0] completions per CPL interrupt, 0 and 1 mean every completion
   * - 0x04C
     - COAL_TIMER
     - RW
     - [15:0] cycles after the first uncounted completion, 0 disables the timer
   * - 0x050
     - ALARM_CAUSE
     - RW1C
     - [0] KECCAK, [1] SRAM_DED, [2] ILLEGAL_STATE, [3] BUDGET, [4] WATCHDOG, [5] PARITY, [6] LC_CHANGE, [7] LC_INVALID, [8] VERIFY_REJECT, [9] BUS_STALL
   * - 0x054
     - LC_STATE
     - RO
     - [7:0] lifecycle value last seen
   * - 0x058
     - CORR_COUNT
     - RW
     - [31:0] corrected upsets (see Corrected upsets), saturating, a write clears it
   * - 0x060
     - CYCLES_LO
     - RO
     - cycle counter bits 31:0
   * - 0x064
     - CYCLES_HI
     - RO
     - cycle counter bits 63:32
   * - 0x068
     - SHAKE_BUSY_LO
     - RO
     - SHAKE-busy counter bits 31:0
   * - 0x06C
     - SHAKE_BUSY_HI
     - RO
     - SHAKE-busy counter bits 63:32
   * - 0x070
     - CNT_CTRL
     - RW
     - [0] count enable, [1] clear both (write 1, reads 0)
   * - 0x074
     - BUS_BOUND
     - RW
     - [23:0] cycles an outstanding AXI transfer may wait before the bus is stalled, reset ``0x100000``
   * - 0x078
     - ENT_BOUND
     - RW
     - [23:0] cycles a job may wait for a TRNG word, reset ``0x100000``
   * - 0x080
     - PS_MODE
     - RW
     - [0] variant (0 RSDP, 1 RSDP(G)), [1] tree (0 truncated, 1 fast), [3:2] lambda (0: 128, 1: 192, 2: 256)
   * - 0x084 .. 0x08C
     - PS_P, PS_Z, PS_G
     - RW
     - [9:0] each
   * - 0x090 .. 0x098
     - PS_N, PS_K, PS_M
     - RW
     - [8:0] each
   * - 0x09C, 0x0A0
     - PS_T, PS_W
     - RW
     - [10:0] each
   * - 0x0A4 .. 0x0BC
     - PS_BUDGET_V, _W, _E, _EROUND, _UROUND, _C1, _C2
     - RW
     - [15:0] squeeze budget in bytes of V^T, W, e (or e_G), e'[i] (or e'_G[i]), u'[i], chall1, chall2
   * - 0x0C0
     - PS_LOAD
     - WO
     - [1:0] set index, starts a load from the PS_* registers
   * - 0x0C4
     - PS_STATUS
     - RO
     - [0] BUSY, [11:8] result of the last load, [19:16] loaded sets
   * - 0x0C8
     - PS_SEL
     - RW
     - [1:0] set shown by the PS_INFO registers
   * - 0x0CC
     - PS_GEN
     - RO
     - [7:0] generation of the selected set
   * - 0x0D0
     - PS_SIG_BYTES
     - RO
     - signature length of the selected set
   * - 0x0D4
     - PS_PK_BYTES
     - RO
     - public key length of the selected set
   * - 0x100 .. 0x13C
     - TEST_SEED[0..15]
     - WO
     - 64 seed bytes, byte 4j+b in bits 8b+7:8b of word j
   * - 0x140 .. 0x17C
     - TEST_SALT[0..15]
     - WO
     - 64 salt bytes, same layout
   * - 0x180
     - SLOT_VALID
     - RO
     - bit s set when slot s holds a key
   * - 0x184
     - SLOT_SEL
     - RW
     - [4:0] slot shown by SLOT_INFO
   * - 0x188
     - SLOT_INFO
     - RO
     - [0] valid, [2:1] policy (1 verify, 3 sign and verify), [5:4] set, [15:8] set generation
   * - 0x190
     - PRESIGN
     - RO
     - [0] a presign is parked, [5:1] its slot, [7:6] its set

BUS_BOUND and ENT_BOUND reset to the values in the table. Every other
register resets to zero, apart from ID, HWCFG, STATUS and LC_STATE, which
show constants, the engine's state and the lifecycle value. RING_SIZE therefore reads 0, which is no
legal size, so firmware writes it before RING_RESET.

IRQ_STATUS.ALARM is set whenever an ALARM_CAUSE bit is set. A clear of an
ALARM_CAUSE bit that lands before the fault's job has been aborted may leave
the bit set.

The cycle and SHAKE-busy counters count a cycle one cycle after it happens,
and a clear acts one cycle after its write. Each counter is two 32-bit halves
with a registered carry, so for one cycle after the low half wraps the high
half still shows its old value. Software reads HI, LO and HI again and retries
when the two HI reads differ.

TEST_SEED and TEST_SALT writes are accepted only while the lifecycle is TEST;
otherwise they complete with ``pslverr_o``. Both read as zero.

BUS_BOUND and ENT_BOUND store a write below ``0x1000`` as ``0x1000``, so no
bound is shorter than 4,096 cycles. Each holds three copies that are compared
in every cycle, and a copy that differs from the other two is written back to
their value, so a single upset never changes the bound in use. Such a repair
counts as a corrected upset.

Load results (PS_STATUS[11:8]): 0 OK, 1 SET_BUSY (the running job uses the
set), 2 RANGE (a field outside its legal range), 3 ORDER (g does not have
order z modulo p), 4 NOT_READY (the post-reset sweep has not finished). A write
to PS_LOAD while PS_STATUS.BUSY is set completes with ``pslverr_o`` and is
ignored. PS_STATUS.BUSY stays set until the load has finished, including the
g^x table build. Every load sets IRQ_STATUS.LOAD_DONE when it finishes,
whatever its result, NOT_READY included.

Parameter sets
--------------

There are four parameter-set slots. A load checks the staged fields, then
builds the set's g^x table, then marks the set loaded and increments its
generation count (modulo 256). While a set is being loaded it is not loaded,
and a job that names it ends with ``BAD_JOB``. A load that ends with RANGE or
SET_BUSY changes no set, though a presign bound to the set is still discarded
(see Presign). A load that ends with ORDER leaves the set not loaded, with its
generation incremented. A load touches no other set.

.. list-table:: Legal ranges
   :header-rows: 1

   * - Field
     - Range
   * - lambda
     - 128, 192 or 256
   * - p
     - prime, 3 <= p <= 1021
   * - z
     - prime, 3 <= z < p, z divides p - 1
   * - g
     - 2 <= g < p, of multiplicative order z modulo p
   * - n
     - 2 <= n <= 256
   * - k
     - 1 <= k < n
   * - m (RSDP(G) only)
     - 1 <= m < n
   * - t
     - 2 <= t <= 1024 (truncated tree), 4 <= t <= 1024 (fast tree)
   * - w
     - 1 <= w < t
   * - every budget used by the variant
     - 1 to 65535 bytes

The engine does not test p and z for primality; that is firmware's duty. It
checks the order of g while it builds the table: the load fails with ORDER
unless g^z = 1 and g^x != 1 for 0 < x < z.

Derived values, with LB = lambda / 8 bytes, ``wp`` the bit length of p - 1,
``wz`` the bit length of z - 1, ``nv`` = n (RSDP) or m (RSDP(G)) and
``D`` = ceil(log2 t):

* ``y_bytes`` = ceil(n wp / 8), ``v_bytes`` = ceil(nv wz / 8),
  ``s_bytes`` = ceil((n - k) wp / 8)
* ``resp_bytes`` = y_bytes + v_bytes + 2 LB
* ``nodes_max`` = w for the fast tree, min(w, (t - w) D) for the truncated tree
* ``sig_bytes`` = 6 LB + (t - w) resp_bytes + 3 LB nodes_max
* ``pk_bytes`` = 2 LB + s_bytes

Algorithms and encodings
------------------------

Notation
~~~~~~~~

SHAKE-128 is used for lambda = 128 and SHAKE-256 otherwise. Byte strings are
concatenated with ``||``. ``CSPRNG_i(x)`` is SHAKE on ``x || u16(i)`` and
``Hash_i(x)`` is SHAKE on ``x || u16(2^15 + i)``, where ``u16`` is two bytes,
low byte first. A Hash output is 2 LB bytes.

Sizes: seed_sk, seed_e, seed_pk, salt, digests, cmt_0 and cmt_1 and Merkle
nodes are 2 LB bytes. The root seed and seed-tree nodes are LB bytes.

Bit strings and packing
~~~~~~~~~~~~~~~~~~~~~~~

A byte string is read as a bit string, bit b being bit (b mod 8) of byte
floor(b / 8). ``pack_p(a)`` of a vector a of L elements of F_p places element j
in bits [j wp, j wp + wp) of the bit string, least significant bit first, and
pads with zero bits to ceil(L wp / 8) bytes. ``pack_z`` does the same with
``wz``. Every packed vector starts on a byte boundary.

Sampling
~~~~~~~~

Each sampled object has its own squeeze budget B (bytes) and reads the bit
string of its B bytes from the start. A candidate takes the next ``width``
bits, least significant first:

* F_p: width wp, accepted when the candidate is below p;
* F_z: width wz, accepted when below z;
* F_p* (chall1): width wp, accepted when 1 <= candidate <= p - 1;
* chall2: the Fisher-Yates procedure below.

The j-th accepted candidate is element j. A candidate that would need a bit
beyond 8 B is a budget fault, and the job ends with ``FAULT``. An object whose
last candidate ends exactly on bit 8 B is accepted. Bits of the budget after
the last element are dropped.

When one CSPRNG call feeds two objects, the first object owns the first B1
bytes of the output and the second the next B2 bytes.

Matrices are sampled row by row: V^T has k rows of n - k elements and W has m
rows of n - m elements, element (r, c) being number r (n - k) + c (or
r (n - m) + c).

chall2 is a vector of t bits with exactly w ones. It starts with bit i set for
i < w. Then for i from t - 1 down to 1: candidates of width bitlen(i) (the
number of bits of i) are drawn until one is at most i; this value r gives a
swap of bits i and r.

Code and error vectors
~~~~~~~~~~~~~~~~~~~~~~

``H^T`` has n rows: rows 0 to k - 1 are V^T, rows k to n - 1 are the identity
of size n - k. For a row vector x of length n, ``x H^T`` has element
``c = sum(r < k) x[r] V^T[r][c] + x[k + c]`` modulo p.

For RSDP(G), ``M = [W | I_m]`` has m rows, so ``x M`` for x in F_z^m is
``[x W, x]`` modulo z, of length n.

``g^x`` for a vector x of F_z elements is the vector of g^x[j] modulo p.

KeyGen
~~~~~~

#. seed_sk: 2 LB bytes from the TRNG, or TEST_SEED bytes 0 to 2 LB - 1 when
   test seeds are in use.
#. ``seed_e || seed_pk = CSPRNG_{3t+1}(seed_sk)``, 4 LB bytes squeezed.
#. ``CSPRNG_{3t+2}(seed_pk)``: RSDP(G) samples W (F_z, budget W) then V^T
   (F_p, budget V) from one output; RSDP samples V^T (budget V).
#. ``CSPRNG_{3t+3}(seed_e)``: RSDP samples e-bar in F_z^n; RSDP(G) samples
   e_G-bar in F_z^m (budget E) and sets ``e-bar = e_G-bar M``.
#. ``e = g^(e-bar)``, ``s = e H^T``.
#. The public key is ``seed_pk || pack_p(s)`` (pk_bytes). The slot keeps
   seed_sk, seed_pk and s.

Trees
~~~~~

The truncated tree is the binary tree of 2t - 1 nodes in heap order: node 0 is
the root and node j has children 2j + 1 and 2j + 2. Its leaves are nodes t - 1
to 2t - 2. Round i sits at the i-th leaf from the left. With
``q = 2^D`` and ``c = 2t - q``, round i < c is node ``q - 1 + i`` and round
i >= c is node ``q/2 - 1 + c/2 + (i - c)``.

* Seed tree: the root holds the round seed ``seed`` (LB bytes). An internal
  node j gives both children at once:
  ``seed[2j+1] || seed[2j+2] = CSPRNG_j(seed[j] || salt)``, 2 LB bytes.
* Merkle tree: leaf of round i holds cmt_0[i]. Internal node j is
  ``Hash_{j+1}(node[2j+1] || node[2j+2])``. The root is dig_cmt0.

The fast tree has three levels: root (node 0), four middle nodes (nodes 1 to
4) and the t leaves. Middle node g covers a run of consecutive rounds: group g
has floor(t/4) rounds, plus one for g < (t mod 4), the groups following each
other from round 0.

* Seeds: ``mid_0 || .. || mid_3 = CSPRNG_0(seed || salt)`` (4 LB bytes); the
  seeds of group g, in round order, are ``CSPRNG_{1+g}(mid_g || salt)``
  (LB bytes each, squeezed as one output).
* Merkle: middle node g is ``Hash_{2+g}`` of the cmt_0 of its rounds
  concatenated in round order. The root, dig_cmt0, is
  ``Hash_1(mid_0 || mid_1 || mid_2 || mid_3)``.

Reference tree and cover. A round with chall2[i] = 1 is revealed. For the
truncated tree, a node is full when every leaf below it is revealed, and the
cover is the set of full nodes whose parent is not full (the root, if full, is
in the cover). For the fast tree, the cover is the set of revealed leaves. The
cover, read from left to right, gives the node pairs of the signature body.

Sign
~~~~

#. Expand seed_sk as in KeyGen steps 2 to 5, keeping e-bar (and e_G-bar).
#. ``seed`` (LB bytes) then ``salt`` (2 LB bytes) from the TRNG, or from
   TEST_SEED bytes 0 to LB - 1 and TEST_SALT bytes 0 to 2 LB - 1.
#. Build the seed tree, giving seed[i] for every round.
#. For every round i:

   * ``CSPRNG_{2t-1+i}(seed[i] || salt)`` gives e'-bar[i] (F_z^n, RSDP) or
     e'_G-bar[i] (F_z^m, RSDP(G)) with budget EROUND, then u'[i] (F_p^n) with
     budget UROUND;
   * RSDP(G): ``e'-bar[i] = e'_G-bar[i] M`` and
     ``v_G-bar[i] = e_G-bar - e'_G-bar[i]`` modulo z;
   * ``v-bar[i] = e-bar - e'-bar[i]`` modulo z, ``u[i] = g^(v-bar[i]) * u'[i]``
     componentwise, ``s'[i] = u[i] H^T``;
   * ``cmt_0[i] = Hash_{2t-1+i}(pack_p(s'[i]) || pack_z(v[i]) || salt)`` where
     v[i] is v-bar[i] (RSDP) or v_G-bar[i] (RSDP(G));
   * ``cmt_1[i] = Hash_{2t-1+i}(seed[i] || salt)``.

#. dig_cmt0 is the Merkle root, ``dig_cmt1 = Hash_0(cmt_1[0] || .. ||
   cmt_1[t-1])``, ``dig_cmt = Hash_0(dig_cmt0 || dig_cmt1)``.
#. ``dig_msg = Hash_0(msg)``,
   ``dig_chall1 = Hash_0(dig_msg || dig_cmt || salt)``,
   ``chall1 = CSPRNG_{3t-1}(dig_chall1)``: t elements of F_p* (budget C1).
#. ``y[i] = u'[i] + chall1[i] g^(e'-bar[i])`` modulo p.
#. ``dig_chall2 = Hash_0(pack_p(y[0]) || .. || pack_p(y[t-1]) || dig_chall1)``
   and ``chall2 = CSPRNG_{3t}(dig_chall2)`` (budget C2).
#. The signature below.

Signature
~~~~~~~~~

The signature is exactly sig_bytes long:

#. header: ``salt || dig_cmt || dig_chall2``;
#. body: for each round i in order,

   * if chall2[i] = 0: ``pack_p(y[i]) || pack_z(v[i]) || cmt_1[i]``
     (resp_bytes);
   * if chall2[i] = 1 and round i is the leftmost leaf below a cover node:
     ``seed_node || merkle_node`` of that cover node (3 LB bytes);
   * otherwise nothing;

#. zero bytes up to sig_bytes (3 LB for each node pair below nodes_max).

A SIGN writes only the first sig_bytes bytes of its buffer. It writes the
header, the body without the seed halves of the node pairs, and the zero
tail first, and the seed halves last. With verify after sign, the seed
halves are written only after the check has accepted, so until then the
buffer holds its old bytes there.

Verify
~~~~~~

A signature is valid when all of these hold, and invalid otherwise:

* its length equals sig_bytes (``sig_len`` of the job);
* every y element is below p, every v element is below z, every padding bit of
  a packed vector is zero, and every tail padding byte is zero;
* with chall1 and chall2 recomputed from the header and the message, the seeds
  of revealed rounds rebuilt from the cover nodes, for each round y[i] and
  cmt_1[i] (revealed: recomputed from seed[i]; otherwise taken from the body),
  cmt_0[i] for unrevealed rounds from
  ``s'[i] = (g^(v-bar[i]) * y[i]) H^T - chall1[i] s`` (RSDP(G):
  ``v-bar[i] = v_G-bar[i] M``), and the cover nodes' Merkle values, the
  recomputed dig_cmt and dig_chall2 equal the header's.

Verify reads the signature and the message to their ends whatever it finds,
and malformed input ends with ``INVALID``, never with a hang or a fault.

Key slots
---------

A slot holds seed_pk, s, a set index and that set's generation at the time
the key was made, and a policy. KEYGEN creates a slot with policy sign and
verify (3), IMPORT_PK one with policy verify (1). KEYGEN and IMPORT_PK need an
empty slot, and one that ends with ``BUS_ERROR`` leaves no key of its own in
it, even when the bus error comes after the key was stored (see AXI4 manager
rules). A slot is used by SIGN, PRESIGN and VERIFY only when it is valid,
its policy allows the use, its set equals the job's set and its generation
equals the set's current generation; otherwise the job ends with
``KEY_POLICY``. A lifecycle change, a failed check of the key slots outside a
job and the abort of a job that used the slot for signing zeroize slots as
described under faults.

Jobs
----

Job descriptor
~~~~~~~~~~~~~~

A descriptor is 64 bytes at ``RING_BASE + 64 (index mod RING_SIZE)``, little
endian.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 1
     - opcode: 1 KEYGEN, 2 SIGN, 3 PRESIGN, 4 VERIFY, 5 IMPORT_PK, 6 ZEROIZE_SLOT
   * - 0x01
     - 1
     - flags: [0] verify after sign, [1] use presign
   * - 0x02
     - 1
     - parameter set
   * - 0x03
     - 1
     - key slot
   * - 0x04
     - 4
     - tag, copied into the completion
   * - 0x08
     - 8
     - message address
   * - 0x10
     - 4
     - message length in bytes
   * - 0x14
     - 4
     - signature buffer length in bytes
   * - 0x18
     - 8
     - signature buffer address
   * - 0x20
     - 8
     - public key buffer address
   * - 0x28
     - 4
     - public key buffer length in bytes
   * - 0x2C
     - 20
     - reserved, ignored

Bits 63:40 of every address field must be zero, also of fields the opcode
does not use. Buffers may start and end on any byte. A job's buffers may
overlap. A SIGN reads its whole message, once, before it writes its first
output byte, so a signature may be written over its own message. Firmware
must not write a job's buffers until its completion. A zero-length message is
legal.

Completion record
~~~~~~~~~~~~~~~~~

A completion is 16 bytes at ``CPL_BASE + 16 (index mod RING_SIZE)``, written
in ring order.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 4
     - tag (zero when the descriptor read failed or the held tag failed its check)
   * - 0x04
     - 1
     - status
   * - 0x05
     - 1
     - [6:0] ring index, [7] phase (bit 6 of the free-running index)
   * - 0x06
     - 1
     - status complement (bitwise NOT of the status byte)
   * - 0x07
     - 1
     - zero
   * - 0x08
     - 4
     - output bytes written: pk_bytes for KEYGEN, sig_bytes for SIGN, else 0
   * - 0x0C
     - 4
     - zero

Every record the engine writes carries the status complement, FAULT rewrites
included. Firmware should take a record whose byte 0x06 is not the
complement of byte 0x04 as corrupted on its way to memory.

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - success; for VERIFY the signature is valid
   * - 1
     - INVALID
     - VERIFY found the signature invalid or malformed; IMPORT_PK found the key malformed
   * - 2
     - FAULT
     - a detected fault aborted the job
   * - 3
     - ABORTED
     - firmware aborted the job
   * - 4
     - BUS_ERROR
     - a bus error on a descriptor read or a data transfer
   * - 5
     - BAD_JOB
     - unknown opcode, set not loaded or out of range, slot out of range, address above 40 bits, output buffer too small
   * - 6
     - KEY_POLICY
     - slot empty or not empty as required, policy, set or generation mismatch
   * - 7
     - NO_PRESIGN
     - use presign with no parked presign bound to the slot, set and generation
   * - 8
     - NO_ENTROPY
     - no TRNG word came for ENT_BOUND cycles while the job waited for one

Checks at job start happen in this order: opcode, set, slot, buffer sizes
(BAD_JOB), then the slot (KEY_POLICY), then the presign (NO_PRESIGN). KEYGEN
needs pk_len >= pk_bytes, SIGN needs sig_len >= sig_bytes, IMPORT_PK needs
pk_len = pk_bytes. VERIFY with sig_len other than sig_bytes passes the checks
above first, then reads nothing and ends with INVALID. ZEROIZE_SLOT ignores
the set and ends OK on an empty slot.

Ring operation
~~~~~~~~~~~~~~

Indices are free-running modulo 128 and RING_SIZE is a power of two from 2 to
64, so the ring holds up to RING_SIZE jobs. The ring holds jobs from RING_CONS
up to RING_PROD. The completion ring has the same size; the completion of the
job at index x goes to entry x mod RING_SIZE.

* RING_BASE, RING_SIZE and CPL_BASE are sampled when RING_RESET is written.
  RING_RESET clears RING_CONS, CPL_PROD, the prefetch buffer and the stopped
  state, but for a stop by a bus stall (see Bus stall). Firmware writes it with RING_EN clear and the engine idle.
* With RING_EN set, the engine reads descriptors ahead and holds at most
  DESC_PREFETCH descriptors from RING_CONS on. A doorbell during a fetch
  extends the window. Firmware must not rewrite a descriptor between
  RING_CONS and RING_PROD. Clearing RING_EN drops the prefetched descriptors,
  which are read again once it is set.
* A job starts only when its completion entry is free
  (``CPL_PROD - CPL_CONS < RING_SIZE``), so its completion can always be
  written.
* Jobs run strictly one at a time in ring order. A job is validated when it
  starts, against the parameter sets and slots as they are then. A set loaded
  while a job waits in the ring is seen by that job.
* The completion write waits until every data write of the job has its
  response, so firmware and the next job see the output. The next job may
  start once both beats of the completion record have been taken on the
  write data channel.
* CPL_PROD counts a completion once the OKAY response of its write has
  arrived. A record that the engine writes again (see Faults and abort) is
  counted once, after the OKAY response of its last write.
* A bus error on a completion write stops the ring with RING_ERROR, and the
  engine fetches nothing more until RING_RESET. CPL_PROD then stays at the
  failed entry, even when the OKAY response of a later completion write
  arrives before the error response.
* ABORT names a ring index. It takes effect only if that job is running and
  its status is not yet decided; otherwise it is ignored. An aborted job ends
  with ABORTED. An ABORT after a data bus error of the running job may end it
  with ABORTED or BUS_ERROR, each with its own effects.
* IRQ_STATUS.CPL is set when COAL_COUNT completions have been written since
  it was last set, or COAL_TIMER cycles after the first completion not yet
  signalled. It is also set when the job queue's coalescing count, timer or
  timing flag fails its parity (see Faults and abort), so completions counted
  before the upset are signalled at once and never lost. The count and timer
  then start again from zero.

Presign
~~~~~~~

PRESIGN runs Sign up to dig_cmt and parks it in the single presign slot, bound
to (slot, set, set generation). A PRESIGN ends with OK and zero output bytes.
A SIGN with use presign takes the parked commitments when the binding
matches, and ends with NO_PRESIGN otherwise. With the same seed and salt its
signature equals that of a plain SIGN. That SIGN consumes the presign
whatever its outcome. VERIFY, IMPORT_PK and ZEROIZE_SLOT of another slot
leave a parked presign in place. KEYGEN, PRESIGN and SIGN without use presign
discard it, and so does every job that ends with FAULT or ABORTED, before
working memory is cleared. KEYGEN, PRESIGN and SIGN discard it when they
start, even if they then end with BAD_JOB or KEY_POLICY. ZEROIZE_SLOT of the
bound slot, a load of the bound set (from the moment the load starts,
whatever its result) and a lifecycle change discard it too. A PRESIGN that
ends with BUS_ERROR parks nothing, even when the bus error comes after its
last command while its completion waits to be written (the window is given
in the AXI4 manager rules), and the engine clears its working memory before
the next job starts. The PRESIGN register shows the binding. When a presign
is discarded with no job to clear its working memory (a set load or a
lifecycle change while idle, a fault outside a job, or ZEROIZE_SLOT of its
slot), the engine clears that memory before it starts the next job, and
STATUS.IDLE stays low until the clear has finished.

Faults and abort
~~~~~~~~~~~~~~~~

These faults abort the running job with FAULT and set the matching
ALARM_CAUSE bit: a Keccak main-shadow mismatch, an SRAM double-bit error, an
illegal sequencer state, an exhausted squeeze budget, a watchdog expiry and a
parity error on a sequencer counter or register.

The SHAKE unit's buffers, contexts, control registers and output queue carry
parity as well, and a mismatch there is a parity error like the sequencer's
(PARITY). A flipped bit of the output queue's level is flagged at the next
clock edge, and no squeezed beat is offered to a unit from the cycle of the
flip on.

The words of the sampler's squeeze FIFOs and command FIFOs carry parity too,
and a mismatch is a parity error (PARITY). A FIFO word carries one parity bit
per byte (per 16 bits for a command), written with the word and checked when
the word reaches the head of its FIFO, before the sampler reads it. A word
that fails the check is never offered, so the sampler stalls on it until the
job is aborted. Each rejection and chall2 sampler holds a complement copy of
its bit buffer and checks the buffer against it while it runs a command. The
buffer is cleared at every start and end of a command, so it holds data only
then. The sampler's state and buffer level are checked against a complement
copy in every cycle, and so are the pointers and level of each sampler FIFO.
A mismatch with a copy is a parity error (PARITY) too.

Storage that holds data is checked only while it does. An upset of a buffer
word, queue entry, FIFO word or command register that holds nothing is no
fault, because the storage is written again before it is read, so it neither
raises an alarm nor zeroizes a slot. The flag or level that says whether the
storage holds data is itself checked in every cycle, so an upset of it is a
parity error. For example, a sequencer command register's payload parity is
checked only while the register holds a command, including the cycle in which
a unit takes it, and its valid bit is held as a complementary pair that is
checked in every cycle. The table below lists the checked storage of each unit
and whether it is checked while it holds nothing. It also lists all the
storage that a PATHS = 2 build adds, with "no check" where that storage has
none. A checked state register, count or level holds a value in every cycle,
so it is always checked. A check that fires outside a job is a fault outside
a job (see below), unless the upset is corrected (see Corrected upsets).

.. list-table::
   :header-rows: 1

   * - Storage
     - Unit
     - Checked while empty
     - Reason
   * - squeeze buffer words
     - cel_shake
     - no
     - a word is checked from its load until it is taken; the full flag and
       read index of the part control say which words are live
   * - squeeze full and active flags, read index, residue count
     - cel_shake
     - yes
     - they say which buffer words and residue bytes hold data
   * - squeeze part lengths, sinks and residue bytes
     - cel_shake
     - no
     - written at every squeeze start and checked while the part is active
   * - output queue entries
     - cel_shake
     - no
     - an entry is checked while it is below the queue level
   * - output queue level
     - cel_shake
     - yes
     - the level says which entries hold beats
   * - absorb buffer
     - cel_shake
     - no
     - checked while the phase holds a command, from its second cycle; the
       buffer reads as zero in the first cycle of every command
   * - absorb position
     - cel_shake
     - no
     - written at every accept and checked while the phase holds a command
   * - command register
     - cel_shake
     - no
     - written at every accept and checked while the phase holds a command
   * - phase, handshake flags, permutation round and squeeze counters
     - cel_shake
     - yes
     - state; the phase is the guard of the command register and absorb buffer
   * - context valid bits
     - cel_shake
     - yes
     - they say which contexts hold a suspended state
   * - suspended contexts (state, position, rate)
     - cel_shake
     - no
     - checked when the context is resumed
   * - main and shadow Keccak state
     - cel_shake
     - no
     - compared while a secret command runs in lockstep
   * - core 1 (PATHS = 2), every storage above
     - cel_shake
     - as core 0
     - core 1 is a second cel_shake with the same checks, and its shadow
       state runs in lockstep for the same kinds of command as core 0's
   * - squeeze FIFO words and last flags, command FIFO words
     - cel_sample
     - no
     - a word is checked at the head of its FIFO while the level says the
       FIFO holds data, so every word is checked before it is read
   * - squeeze and command FIFO pointers and levels
     - cel_sample
     - yes
     - they say which FIFO words hold data
   * - bit buffers of the F_p, F_z and chall2 samplers
     - cel_sample
     - no
     - checked while the sampler runs a command
   * - sampler state and bit buffer level
     - cel_sample
     - yes
     - state; they say whether the bit buffer holds data
   * - path 1's sampler, every storage above (PATHS = 2)
     - cel_sample
     - as path 0
     - path 1's sampler is a second cel_sample with the same checks
   * - command register payloads
     - cel_seq
     - no
     - checked while the valid pair reads valid
   * - command register valid pairs
     - cel_seq
     - yes
     - they say which registers hold a command
   * - path 1's shake and sampler command registers (PATHS = 2)
     - cel_seq
     - no (payload), yes (valid pair)
     - built and checked as path 0's
   * - cursor address steps
     - cel_seq
     - no
     - refilled in every cycle and checked from the job's first start cycle
       until its status is decided
   * - cursor, its steps and moved flags, round register, job constants
     - cel_seq
     - no
     - checked while the job runs
   * - job copies
     - cel_seq
     - no
     - checked in the start and run states, and while the zeroize of a slot
       that a late bus error empties waits to issue
   * - start-check status
     - cel_seq
     - no
     - checked in the start state
   * - watchdog count
     - cel_seq
     - no
     - checked while the sequencer executes microcode
   * - parked presign binding
     - cel_seq
     - no
     - checked while its three valid copies read valid
   * - scoreboard counts, with PATHS = 2 also those of UNIT_SHAKE1 and
       UNIT_SAMPLE1
     - cel_seq
     - yes
     - counts of outstanding commands, zero between jobs
   * - core of each outstanding tree command (PATHS = 2)
     - cel_seq
     - no check
     - like the flags beside it that mark a tree command with sponge
       commands of its own, which carry no check either. A flip moves the
       hold-back of the sequencer's sponge commands to the other core while
       that tree command is outstanding
   * - query results (complement copy)
     - cel_seq
     - yes
     - state, held at the safe answer between jobs
   * - job state, start and abort counts, with PATHS = 2 also JOB_QUIET,
       whose four cycles the abort count counts
     - cel_seq
     - yes
     - state registers, coded at distance three or checked in their states
   * - loop state, with PATHS = 2 also the pair codes
     - cel_seq
     - no
     - coded at distance three and checked while a program runs; every
       program load sets it to LOOP_OFF
   * - key slot RAMs (SECDED)
     - cel_keys
     - no
     - checked when a word is read
   * - round register
     - cel_arith
     - no
     - checked while the take stage holds a command
   * - take stage state (one parity bit)
     - cel_arith
     - yes
     - state; an upset out of its idle state would take the previous command
       again
   * - G tables and chall1 memory (SECDED)
     - cel_arith
     - no
     - checked when a word is read
   * - x source of the issue stage (eight one-hot copies, compared with the
       issue stage's command, slot and v buffer)
     - cel_arith
     - no
     - checked while the issue stage holds a command
   * - v source of pass A (eight one-hot copies, compared with the take
       stage's command, slot and v buffer)
     - cel_arith
     - no
     - checked while pass A runs a product of v
   * - path of the take stage and of the issue stage (complementary pairs,
       PATHS = 2)
     - cel_arith
     - yes
     - they name the sampler whose elements a stage takes
   * - v buffer of the issue stage (parity, PATHS = 2)
     - cel_arith
     - no
     - checked while the issue stage holds a command
   * - v buffer of each result slot (parity, PATHS = 2)
     - cel_arith
     - no
     - checked while the slot holds a result of AR_COMMIT or
       AR_RESPONSE_STORED
   * - result slots 2 and 3 (results, flags, the upper bit of each slot
       pointer) and path 1's F_p and F_z element inputs (PATHS = 2)
     - cel_arith
     - no check
     - the result slots and element inputs carry no check in either build,
       so an upset there changes a result or the elements of a product
       unflagged
   * - held record fields (tag, status, output byte count, bus error flag)
       and the ring index of the held job
     - cel_jobq
     - no
     - checked from the cycle the job starts until its completion is issued
   * - parity of the offered job
     - cel_jobq
     - no
     - checked while the job is offered
   * - completion address sums, built twice
     - cel_jobq
     - no
     - compared in the wait for the record write, once summed
   * - record address pair
     - cel_jobq
     - no
     - checked while the record is written
   * - descriptor read address, built twice
     - cel_jobq
     - no
     - compared before the read is offered, a copy pair while it is offered
   * - prefetch entries (parity per field, flags twice)
     - cel_jobq
     - no
     - checked when the job is taken; the fill index and head slot say which
       entries hold descriptors
   * - state, ring configuration, RING_CONS, CPL_PROD, record write progress,
       flags, completion write counts, prefetch positions, address step count,
       job fault pair
     - cel_jobq
     - yes
     - state and counts, and they say which storage holds data
   * - interrupt coalescing count, timer and timing flag (one parity bit)
     - cel_jobq
     - yes
     - counts; a mismatch also sets IRQ_STATUS.CPL at once and clears them
   * - BUS_BOUND and ENT_BOUND (three copies)
     - cel_csr
     - yes
     - a copy that differs from the other two is written back and counted
       as a corrected upset
   * - entropy request and beat destinations (complementary pairs)
     - cel_csr
     - no
     - checked while a request is active or a beat is offered; a failed
       check offers the beat to neither consumer and is a parity error
   * - TRNG staging valid (two copies)
     - cel_csr
     - yes
     - the staged word enters the buffer only when both copies are set
   * - entropy wait count and bus wait counts (parity)
     - cel_csr, cel_dma
     - yes
     - a count that fails its parity restarts from zero
   * - bus stall flag (three copies)
     - cel_dma
     - yes
     - the copies vote and are written back in every cycle
   * - outstanding counts, burst trackers and AR and AW request registers
     - cel_dma
     - no check
     - an upset there can send a burst elsewhere or leave a client waiting
       for beats that no burst owes
   * - matrix bank and e' store words (SECDED, written flags)
     - cel_mat
     - no
     - checked when a word is read
   * - e' store round register and read word index
     - cel_mat
     - no
     - checked while a vector uses them
   * - e' store use flag (complementary pair)
     - cel_mat
     - yes
     - it says whether the round register and read index hold a vector
   * - v buffers 2 and 3, and the upper bit of the buffer named by
       MAT_LOAD_V, of the buffer shown on ``v_o`` and of the buffer that an
       e' vector writes (PATHS = 2)
     - cel_mat
     - no check
     - the v buffers and their indexes carry no check in either build, so an
       upset there changes a v unflagged
   * - seed tree and Merkle tree words (SECDED, written flags)
     - cel_tree
     - no
     - checked when a word is read
   * - Sign and Verify reference trees
     - cel_tree
     - no
     - checked while a command of that side runs; a mismatch is held until
       the next abort or clear
   * - reference tree parity valid flags (complementary pairs)
     - cel_tree
     - yes
     - they say whether a reference tree holds nodes
   * - Sign-side dig_msg register (parity per word, taken as each word is
       received)
     - cel_tree
     - no
     - checked from its last word until the next load or capture of dig_msg,
       clear or abort, over the words of 2 LB bytes
   * - Sign-side dig_msg valid bit (complementary pair)
     - cel_tree
     - yes
     - it says whether the register holds a digest
   * - squeeze holding buffer words of each core (parity per word, PATHS = 2)
     - cel_tree
     - no
     - a word is checked while it lies below the level
   * - holding buffer pointers and level (one parity bit per core, PATHS = 2)
     - cel_tree
     - yes
     - they say which words hold data
   * - own-output flags (complementary pairs, PATHS = 2)
     - cel_tree
     - yes
     - they say whether a core's squeezed beats are the output of the tree's
       own sponge command or go to the holding buffer
   * - fast-forward register of each core (parity, PATHS = 2)
     - cel_tree
     - no
     - checked while it holds a beat
   * - fast-forward valid bits (complementary pairs, PATHS = 2)
     - cel_tree
     - yes
     - they say which registers hold a beat, and a beat is offered only
       while the pair agrees
   * - cmt_1 register of each core (parity per word, PATHS = 2)
     - cel_tree
     - no
     - checked from its last word until the next load or capture of that
       core, clear or abort, over the words of 2 LB bytes
   * - cmt_1 valid bits (complementary pairs, PATHS = 2)
     - cel_tree
     - yes
     - they say which registers hold a value
   * - cores of the running command, for the holding buffer read and the
       fast-forward register written (one parity bit, PATHS = 2)
     - cel_tree
     - yes
     - loaded as each tree command starts, TR_CLEAR included, and returned
       to core 0 with a matching parity by an abort, so an upset raises one
       fault
   * - SeedLeaves and TreeRoot capture state of each core: active flag, node
       address, last node, word count, chunk length, write slot valid flag
       and address, owed command count, slot turn flag (one parity bit per
       core, PATHS = 2)
     - cel_tree
     - yes
     - the bit is written from the next state, so an upset is a mismatch in
       the cycle after it, which the Sign side's fault flag holds until the
       abort. With PATHS = 1 core 0's capture state has no check
   * - node data of each core's capture and write slot, and the core of each
       SeedLeaves step (PATHS = 2)
     - cel_tree
     - no check
     - as core 0's capture data in either build. An upset of the data changes
       a seed that is then stored with its memory check, unflagged. An upset
       of a step's core runs that step on the other core; no upset of it was
       injected
   * - own-output port register of each core and core 1's registered sponge
       done (PATHS = 2)
     - cel_tree
     - no check
     - registers at the unit's ports, which carry no check in either build.
       An upset changes a beat of the tree's own hashing, or adds or drops a
       done pulse, unflagged
   * - state, source, core and word count of the cmt_1 registers' control
       (PATHS = 2)
     - cel_tree
     - no check
     - as the control state of the two sides, which carries no check. An
       upset can move a received or emitted word, or emit the other core's
       cmt_1, unflagged
   * - core 1's round seed (PATHS = 2)
     - cel_tree
     - no check
     - as core 0's round seed, which carries no check. An upset changes the
       seed || salt beat of a core-1 round unflagged
   * - fault flag of the two-path storage (PATHS = 2)
     - cel_tree
     - no check
     - an upset raises a fault, or drops one that a failed check then raises
       again
   * - core of a running PK_EMIT towards the shake (PATHS = 2)
     - cel_pack
     - no check
     - the packing unit carries no check. An upset sends the rest of the
       stream to the other core
   * - read buffer words (SECDED)
     - cel_dma
     - no
     - checked when a word is read
   * - write beat buffers and W slice entries (data and strobe parity, WLAST
       copy)
     - cel_dma
     - no
     - a beat is checked in the slice from its load until it is taken; an
       upset in a write client's buffer is found there

The packing unit, the register block, the AR and AW request registers, the R
register slice and the DMA read buffer's level and pointers carry no check, so
an upset of them is never flagged. A failed check of cel_arith's take stage
state sets SRAM_DED, as the unit's other checks do. A failed check of the Sign
side's dig_msg sets ALARM_CAUSE.PARITY. With PATHS = 2 a failed check of
cel_tree's two-path storage sets ALARM_CAUSE.PARITY, and one of cel_arith's
path pairs or v buffer indexes sets SRAM_DED.

A job is running from the cycle in which the engine takes it from the ring,
which is the cycle before RUNNING first shows it, until its status is
decided. Any fault in that time, including one raised during the start
checks, ends the job with FAULT, whatever the checks would have found.
A fault raised before that cycle, or after the status is decided while the
result waits to be written as a completion, is a fault outside a job (see
below). It discards the presign, and it zeroizes every slot only when it comes
from a check of the key slots, so a SIGN, PRESIGN or VERIFY taken after such a
fault ends with KEY_POLICY. An upset that is corrected is no fault (see
Corrected upsets). A decided status is kept. The
job's output bytes are then in host memory with every write response, so the
completion reports the decided status and output byte count, and the bytes
are not overwritten. An upset of the decided status itself is an illegal
sequencer state that loses the status, so that job ends with FAULT as a
running job does, and its signature bytes are overwritten.

The job queue holds a job from the cycle in which it starts the job (RING_CONS
moves past it) until its completion write has been issued, and it checks in
every cycle what it holds for the record. The tag and the output byte count
carry one parity bit each, the status is held together with its complement,
and the job's bus error flag is held twice. The ring index of the job,
RING_CONS, CPL_PROD, and RING_BASE,
CPL_BASE and RING_SIZE as sampled at RING_RESET are held twice with parity on
one copy. So are the queue's counters and flags: the progress of the record
write, the completion writes in flight, the stale, stopped and failed-write
flags, and the prefetch positions (read and fill index, head and fill slot,
reads in flight, the offered read request). The copy with good parity is
used and the other is repaired, so one upset never sends a completion to
another entry or out of ring order, and RING_CONS and CPL_PROD read correct
values. The queue's state
is coded at Hamming distance three, and a state one bit away from a code is
read as that code and written back. The record address is summed twice from
the checked copies and taken only while both sums agree.

Every prefetched descriptor carries a parity bit on each field (the first
word, the tag, each address and each length), and its bad-address and
bus-error flags are held twice. It is checked when the job queue takes the
job from the prefetch buffer. A descriptor that fails the check is never
handed to the sequencer, so a flipped address or length bit never moves a
read or write of the job: the job ends with FAULT and zero output bytes, and
its tag reads zero when the tag's own parity failed. The descriptor read
address is built twice and offered only while both copies agree, and held
twice with parity while it is offered, so one upset never moves a descriptor
read either. The offered job carries the same parity groups (and the ring
index) until the sequencer takes it.

A failed check sets ALARM_CAUSE.PARITY and has these further effects.

.. list-table::
   :header-rows: 1

   * - The check fails
     - Completion of the held job
     - Slots and presign
   * - with no job held
     - no job is affected
     - a fault outside a job, unless the copy pair or the state repaired
       itself (see Corrected upsets)
   * - when the job is taken from the prefetch buffer (descriptor parity)
     - FAULT, zero output bytes
     - a fault outside a job, and the job never reaches the sequencer
   * - before the sequencer takes the job
     - FAULT, zero output bytes
     - a fault outside a job, and the job ends with FAULT in its first start
       cycle as a running job does
   * - in the cycle the sequencer takes the job, or while it is running
     - FAULT, zero output bytes
     - as for any fault of a running job
   * - after the status is decided
     - FAULT, zero output bytes
     - a fault outside a job

The FAULT completion is written to the job's own entry with its correct ring
index, in ring order, and its tag reads zero when the tag or its parity bit
failed the check. The ring then goes on with the next job, so every accepted
job still gets exactly one completion. This is the one fault outside a job
that replaces a decided status, because the status or byte count may be the
bit that was upset. When the job was a KEYGEN or IMPORT_PK that had stored its
key, its slot is zeroized before the next job starts, as after a late bus
error, so the slot is empty as the FAULT record says. Other slots are kept. The bytes that the job wrote before its status was
decided are in host memory with every write response and are not
overwritten, so the output buffer of such a completion may still hold a
signature or public key. Firmware must not use it.

The record is written as two 8-byte beats, and the first (tag, status and
index) holds the status. When a check fails after the first beat has been
passed to the DMA without FAULT, or with a tag whose check then fails, up to
and including the cycle in which the last beat leaves the write data channel,
the record is written again with FAULT and zero output bytes (and a zero tag
when the tag failed). A beat not yet passed goes out with zero output bytes
already. The first write is
not counted in CPL_PROD, and the next completion command waits for its
response, so the record reads FAULT with zero output bytes once CPL_PROD
passes it.

Every beat on the write data channel carries one parity bit over its data
and one over its strobes, formed where the DMA packs the beat, and a copy of
its WLAST, formed where the beat enters the W register slice. Both entries
of the slice are checked in every cycle in which they hold a beat, including
while the beat waits for WREADY. A beat that fails is offered with zero
strobes, and so is every later beat of its burst. If the beat was already
offered, its WSTRB drops to zero while WVALID stays high, which is the one
case in which a waiting W payload changes. A failed W check sets
ALARM_CAUSE.PARITY and counts as a failed check of the job queue (see the
table above):

* A data beat of a running job ends the job with FAULT, as any fault of a
  running job does.
* A data beat that waits after the status is decided, or a beat of the
  completion record, ends the job with FAULT and zero output bytes, and is a
  fault outside a job. A record with a beat that failed is always written
  again with FAULT and zero output bytes, whatever its first beat held, and
  counts once in CPL_PROD, after the response of the second write.

A single upset of a record beat on its way from the job queue to the bus
therefore never leaves a record with a status other than the job's or FAULT,
and no single upset of a beat in a write client's beat buffer or in the W
slice writes a byte outside the job's buffers. The parity is formed from the
write client's packing register, which itself carries no check.

The job queue checks its storage only while it holds data, as listed in the
table of checked storage above. Its interrupt coalescing count, timer and
timing flag carry one parity bit checked in every cycle. A mismatch sets
ALARM_CAUSE.PARITY and ends a running job with FAULT as any fault does, and
outside a job it is a fault outside a job. It never changes a record. It sets
IRQ_STATUS.CPL for the completions counted so far and clears the count and
timer.

The DMA's read buffer is an SRAM like the others, so a double-bit error in a
buffered read beat ends the job with FAULT (not BUS_ERROR), and its corrected
single-bit errors count in CORR_COUNT. An abort stops every unit, lets the DMA
drain (it accepts every outstanding R beat and B response and completes a
started write burst with zero strobes), discards a parked presign, clears
working memory (e' store, seed tree, e, v) and, for a signing job, a KEYGEN
or an IMPORT_PK, zeroizes the job's key slot. An IMPORT_PK that ends with
FAULT or ABORTED therefore leaves its slot empty, also when it had stored its
key before the fault. If signature bytes were already written, the engine
overwrites them with zeros and reports zero output bytes. The ring keeps
running. When a bus error of a data transfer ends a SIGN or PRESIGN with
BUS_ERROR, or a TRNG outage ends one with NO_ENTROPY (see Entropy), the engine
clears working memory, discards a parked presign and overwrites the signature
bytes in the same way, but keeps the key slot. A stray response that arrives outside a
data transfer is handled as the AXI4 manager rules describe.

Every word of the seed tree, the Merkle tree and the e' store carries a
written flag, and its check bits also cover the word's address. A clear
resets the flags. Reading a word that was not written since the last clear,
or one whose address check fails, is a fault. A lost or misdirected write can
therefore never leave a valid-looking zero seed behind. The e' store's round
register and read word index carry parity, compared while an e' vector uses
them, and a mismatch ends the job with FAULT and SRAM_DED like a double-bit
error in the store. An upset of either while no vector uses them is no fault.
The reference trees' parity is compared while a tree command runs, so an
upset of a tree between jobs is no fault either.

A lifecycle change (``lc_state_i`` moving between TEST and PROD, or to an
invalid value) aborts the running job with FAULT, discards the presign,
zeroizes every slot, clears TEST_SEED and TEST_SALT, and sets LC_CHANGE (and
LC_INVALID for an invalid value) in ALARM_CAUSE. A value that is invalid at
reset sets LC_INVALID alone. A fault outside a job sets its ALARM_CAUSE bit
and discards the presign. Outside a job only the key slots' own checks (a double-bit error
in the key store) and the lifecycle zeroize slots, so a fault outside a job
from any other check keeps every key. The seed source is latched when a job
starts.

After a fault outside a job the engine also aborts every unit for four
cycles before it takes the next job or scrubs a discarded presign, which
clears the fault flags that a unit holds until an abort. A corrected parity
flag of the SHAKE unit or the trees takes the same abort (see Corrected
upsets). STATUS.IDLE reads
zero in those cycles and RUNNING does not change. The next job therefore
runs normally once the fault is gone. A fault that persists is raised again
and sets its ALARM_CAUSE bit again. The recorded cause stays until firmware
clears it.

The verdict of a VERIFY, and of the check of verify after sign, is never
held in one flop. The tree unit forms the digest and chall2 comparison twice
and holds the answer with its complement, the parser holds its malformed flag
with its complement, and the sequencer takes each pair into its own
complementary result pair as it comes. A pair that is not complementary when
the sequencer takes or holds it is an illegal sequencer state, which ends the
job with FAULT. From the sequencer the status travels as a distance-three code
and, in the job queue, with its complement (see above). One upset between a
compare and the completion record therefore ends a VERIFY that the model
rejects with INVALID or FAULT, never OK, and a SIGN whose check meets one ends
with FAULT.

Signing may run Verify on its own signature before completing (flag verify
after sign). The check reads the signature back from host memory once every
write has its response, expands V^T and W again whatever the matrix cache
holds, and takes the path seeds from the engine's own seed tree. It reads no
message byte. It takes dig_msg as the SIGN formed it, held under a check from
the SIGN's message hash on, so its verdict depends only on the engine's work
and on the signature as written. The path
seeds are written only when that check accepts; if it rejects, the job ends
with FAULT like any other fault of a signing job: the bytes written are
overwritten with zeros, zero output bytes are reported, the job's slot is
zeroized and ALARM_CAUSE.VERIFY_REJECT is set.

Corrected upsets
~~~~~~~~~~~~~~~~

An upset that a check corrects is counted in CORR_COUNT and is no fault. It
raises no alarm, aborts no job, zeroizes no slot and leaves a parked presign
in place. Each corrected upset adds one to the count, and corrections
reported by different units in the same cycle are added together. The count
saturates at 2^32 - 1 and a write of any value clears it. These are
corrected:

* a single-bit error in a SECDED word of an SRAM, counted at every read that
  corrects it, in a job or between jobs;
* between jobs, a checked copy pair of the job queue (the ring pointers and
  bases, the record progress, the flags, the completion counts and the
  prefetch positions) that repairs itself, and a job queue state one bit from
  its code, which is read as that code and written back;
* between jobs, the sequencer's job state one bit from the idle code, which
  returns to it;
* between jobs, a sequencer command register whose valid pair is not
  complementary, and a scoreboard count that fails its parity. Both are held
  at their idle values (no command, count zero) between jobs;
* between jobs, a parity flag raised by the SHAKE unit (its control
  registers, its context valid bits and its lockstep flag) or by the trees'
  command fault flag. The engine aborts every unit for four cycles, which
  returns their control storage to its idle value, and STATUS.IDLE reads zero
  in those cycles. This counts once per abort;
* in a job or between jobs, one copy of the parked presign's binding or of
  its valid bit, or of the sequencer's held, scrub, committed and revoke
  flags (three copies each), rewritten from the others;
* in a job or between jobs, one copy of a key slot's information (valid bit,
  policy, set and generation), which is held twice with a parity bit on each
  copy and rewritten from the copy that passes. Copies that cannot be
  resolved (both failing, or both passing while they differ) make the slot
  read empty, with no alarm.

Between jobs means while the sequencer is idle with no job held, also while
the job queue fetches or offers the next job, but not in the cycle in which
the sequencer takes a job, nor while it scrubs a discarded presign or revokes
a slot. Inside a job the checks keep the rules above: a sequencer state or
micro-address that is not a code is an illegal state, a failed command,
scoreboard or SHAKE check ends the job with FAULT, and a failed check of the
job queue while it holds a job makes that job's record FAULT.

A double upset is not corrected. A sequencer job state two bits from the
idle code between jobs, for example, is an illegal state outside a job
(ILLEGAL_STATE): the presign is discarded and the units are aborted, and the
slots are kept. The micro-address is not checked between jobs and is loaded
again when the next job starts.

* in a job or between jobs, one copy of a parameter-set table entry (the
  loaded descriptor with its derived values and generation), held twice with
  a parity bit on each copy. Copies that cannot be resolved clear the entry
  and take the set out of the loaded sets, so a job on it ends with BAD_JOB
  until the set is loaded again, with no alarm.

A failed check of the parked presign's binding that cannot be resolved
discards the presign only, with no alarm.

Entropy
-------

The TRNG port delivers 32-bit words, used low byte first in the order they
arrive. KEYGEN takes 2 LB bytes, SIGN and PRESIGN take LB bytes for the seed
and then 2 LB bytes for the salt. With CTRL.TEST_SEEDS set while the lifecycle
is TEST, the test registers are used instead and the TRNG is not read.
Firmware must not write TEST_SEED or TEST_SALT while a job that uses them
runs.

A job that waits for a TRNG word counts the cycles in which it waits, and the
count restarts at every word the job takes. The count starts when the job
asks for its first TRNG bytes, not when the job starts. When it reaches
ENT_BOUND, the job ends with NO_ENTROPY and zero output bytes. Its working
memory is cleared and a parked presign is discarded, so a PRESIGN parks
nothing. A KEYGEN leaves its slot empty, because its key was never made. A
SIGN or PRESIGN keeps its key slot, as after BUS_ERROR, because a TRNG outage
says nothing against the key. Signature bytes it already wrote are
overwritten with zeros. The completion record is written once the working
memory is cleared, as after an abort, so it follows the end of the count by
the time of that clear. No alarm is raised and the ring goes on with the next
job. An abort still ends a waiting job with ABORTED.

The seed source is taken from CTRL.TEST_SEEDS in the first cycle of a job,
which is the first cycle in which RUNNING shows the job. A CTRL write whose
PREADY falls in that cycle or earlier applies to the job, and a later one
applies from the next job. Every request of a job therefore uses one source,
even one that waits for TRNG words while CTRL is written.

The engine buffers TRNG words ahead of requests, also while no job runs. A
reset discards the buffer, so the first job after a reset uses only words
accepted after the reset. Every TRNG byte is passed on unchanged, at most once.

Timing figures
--------------

The testbench host memory answers a read request with the first R beat 20
cycles after the AR handshake, by default. With that latency, for back-to-back
VERIFY jobs under one key, at most 300 cycles pass from the AW handshake of a
completion write to the first absorb of the next job.

In Sign's round loop on the largest test set, SHAKE is busy in at least 85% of
cycles. A cycle is busy when the core permutes or moves a word into or out of
the state.

A PATHS = 2 build is measured on large-r and large-g against the PATHS = 1
build of the same revision, with these targets. Core 0 is the core that
carries the ordered absorbs of both paths.

.. list-table::
   :header-rows: 1

   * - PATHS = 2 figure
     - Target
   * - Sign, first round loop, cycles against PATHS = 1
     - at most 60%
   * - Sign, second round loop, cycles against PATHS = 1
     - at most 75%
   * - VERIFY job, cycles against PATHS = 1
     - at most 75%
   * - core 0 busy in each of Sign's round loops
     - at least 85%
   * - core 1 busy in each of Sign's round loops
     - reported

Test parameter sets
-------------------

The tests use these sets. Budgets are ``ceil(2 count width / 8) + 16`` bytes
for each object, with count the number of elements and width its candidate
width. For chall2 the count times width is the sum of bitlen(i) for i from 1
to t - 1.

.. list-table::
   :header-rows: 1

   * - Name
     - Variant
     - Tree
     - lambda
     - p, z, g
     - n, k, m
     - t, w
   * - tiny-r-t128
     - RSDP
     - truncated
     - 128
     - 127, 7, 2
     - 16, 8, -
     - 16, 10
   * - tiny-g-f128
     - RSDP(G)
     - fast
     - 128
     - 509, 127, 16
     - 16, 8, 6
     - 16, 10
   * - small-r-f192
     - RSDP
     - fast
     - 192
     - 127, 7, 2
     - 24, 12, -
     - 20, 12
   * - small-g-t192
     - RSDP(G)
     - truncated
     - 192
     - 509, 127, 16
     - 24, 12, 10
     - 21, 13
   * - small-r-t256
     - RSDP
     - truncated
     - 256
     - 127, 7, 2
     - 32, 16, -
     - 24, 15
   * - small-g-f256
     - RSDP(G)
     - fast
     - 256
     - 509, 127, 16
     - 32, 16, 12
     - 24, 15
   * - large-r
     - RSDP
     - truncated
     - 256
     - 1019, 509, 4
     - 256, 128, -
     - 1024, 900
   * - large-g
     - RSDP(G)
     - truncated
     - 256
     - 1019, 509, 4
     - 256, 128, 128
     - 1024, 900
