Fault-injection campaign
========================

The campaign measures how the engine handles single-bit upsets during SIGN
with verify after sign. The requirement is that at least 99.5% of 2,000 upsets
end in either a signature byte-identical to the model's or a fault completion.

Method
------

We inject through the simulator, with no port or switch in the RTL. The fault
build (``dv/top/tests_faults.mk``) is the top-level harness built by the team
simulator with VPI access to every variable, without the design's assertions,
since an upset breaks the invariants they check on purpose. A test names a
flop or a macro word by its hierarchical name, reads it and deposits the
value with one bit flipped. A flop keeps the flipped value until its next
clock edge, and a macro word until its next write. The names come from the
simulator's hierarchy (``make test-fault_list`` prints the memories and flops
below a scope). The macro contents live in the testbench's SRAM models.

Each upset runs alone from the same fixed seed (``fault_upset``):

#. boot, load the parameter set, and KEYGEN into slot 0 from the test seeds;
#. SIGN with verify after sign, the seed and salt from the test registers,
   into a buffer filled with ``0xEE``;
#. the upset, a number of cycles after the SIGN's doorbell;
#. IMPORT_PK and VERIFY of another key, which must end OK, so an upset that
   stops the ring is seen.

A run without an upset gives the job's length in cycles and the targets.

Targets and weights
-------------------

Upsets are split evenly between four groups, 500 each, taken in turn. Within
a group every bit is equally likely, and the cycle is uniform over the SIGN's
length.

.. list-table::
   :header-rows: 1

   * - Group
     - Bits
   * - Keccak state
     - main and shadow state, the three suspended contexts
   * - matrix memories
     - words of the matrix bank and the e' store that differ from their
       swept state at some point of the SIGN (sampled every 64 cycles)
   * - tree memories
     - words of the seed tree and the Merkle tree, chosen the same way
   * - sequencer flops
     - every flop of cel_seq and its submodules (names ending in ``_q``): PC,
       states, round counter, cursor, scoreboard, command registers, job
       register and their parity bits

Only the words a SIGN uses count in the memory groups. An upset in a word that
no job touches would always count as handled and inflate the figure.

Classes
-------

.. list-table::
   :header-rows: 1

   * - Outcome
     - Class
   * - ``ok``: OK with the model's signature, byte for byte
     - handled
   * - ``fault``: FAULT, zero output bytes, every byte of the buffer zero or
       untouched
     - handled
   * - ``ok-signature-rejected``: OK with a signature the model rejects
     - escape
   * - ``ok-other-signature-accepted``: OK with another signature the model
       accepts, which can leak e (design-review row R14)
     - escape
   * - ``fault-with-output``: FAULT with output bytes reported or signature
       bytes left in the buffer
     - escape
   * - ``<status>-stray-write``: data written outside the output buffer
     - escape
   * - ``status-<name>``: any other status
     - escape
   * - ``hang``: no completion within 600,000 cycles, the testbench's cycle
       watchdog
     - escape
   * - ``no-result``: the run printed no result line (a crash or the
       wall-clock limit)
     - escape

The job's own ending decides the class, as the requirement counts it. When
the VERIFY after the SIGN fails, the outcome carries ``+ring-broken`` or
``+ring-hang`` and the campaign lists the run apart, whatever its class.

Commands
--------

.. list-table::
   :header-rows: 1

   * - Command
     - Runs
   * - ``make fault-campaign``
     - 2,000 upsets on tiny-r-t128 (``FAULT_SET``, ``FAULT_JOB``,
       ``FAULT_COUNT`` and ``FAULT_SEED`` change it), prints the table, every
       escape and the figure, and fails below 99.5%; ``FAULT_FIRST=N`` runs
       the first N upsets of the draw, ``FAULT_RESUME=1`` keeps the results
       an interrupted run of the same draw wrote
   * - ``make fault-one TARGET=<name> WORD=<word> BIT=<bit> CYCLE=<cycle>``
     - one upset again, with its log
   * - ``make test-fault_slice_sign`` (and ``_keygen``, ``_verify``)
     - the first 40 upsets of the same draw, in CI; they pass only with no
       escape

The KEYGEN and VERIFY slices use the same groups where the job uses them.
VERIFY runs a mutated signature, so an upset that makes it accept is the
escape to look for. A Keccak upset in VERIFY may make a valid signature
invalid, since the shadow state does not run for public data.

Results
-------

Both campaigns ran on the design with SIGN, PRESIGN and verify after sign,
before ``cel_seq.sv`` was split into modules of its own. The split moved no
logic, and every test gives the same results and cycle counts after it.

.. list-table::
   :header-rows: 1

   * - Set (variant, tree)
     - Upsets
     - SIGN cycles
     - Handled
     - Target
     - Make target
   * - tiny-r-t128 (RSDP, truncated)
     - 2,000
     - 8,392
     - 2,000 (100.00%)
     - 99.5%
     - ``make fault-campaign``
   * - tiny-g-f128 (RSDP(G), fast)
     - 2,000
     - 8,624
     - 1,999 (99.95%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=tiny-g-f128``

The outcomes by group were:

.. list-table::
   :header-rows: 1

   * - Group
     - tiny-r-t128 ok / fault / escape
     - tiny-g-f128 ok / fault / escape
   * - Keccak state
     - 229 / 271 / 0
     - 222 / 278 / 0
   * - matrix memories
     - 500 / 0 / 0
     - 500 / 0 / 0
   * - tree memories
     - 500 / 0 / 0
     - 500 / 0 / 0
   * - sequencer flops
     - 36 / 464 / 0
     - 36 / 463 / 1

The one escape flips the parity bit of the arithmetic command register
(``u_seq.u_issue.u_arith_reg.parity_q``, bit 0) 13 cycles after the doorbell,
while the job is still in its start checks. The sequencer reports it as a
fault outside a job, which zeroizes every slot and raises the alarm, so the
start check then finds the slot empty and the job ends with KEY_POLICY. No
signature byte is written, but the status is neither OK nor FAULT, so the
campaign counts it as an escape. No run left the ring broken or hung.

Single-bit errors in the memories are corrected by SECDED, so none of them
ended in a fault or an escape. Their double-bit errors are covered by the
directed tests. The Keccak group covers the main and shadow state and the
contexts only. The absorb and squeeze buffers are not drawn.

We ran no full KEYGEN or VERIFY campaign. Their CI slices run the first 40
upsets of their own draws and pass with no escape.
