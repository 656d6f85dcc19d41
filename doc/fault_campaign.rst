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

The campaign runs the upsets of a draw in chunks of 50, in draw order, and
each chunk is one simulator run (``fault_batch``). That run goes through
steps 1 and 2 once without an upset, and at each upset's cycle it forks a
child process, which flips the bit and runs the rest of the SIGN and step 4
to the end. The simulation is deterministic, so a child starts from exactly
the state a fresh run reaches at that cycle, and only the boot, the KEYGEN
and the SIGN up to the upset are shared. At most ``JOBS`` children run at a
time, each with its own log and wall-clock limit, and the run's own SIGN must
end OK like the run without an upset, or the chunk fails. The first 40
upsets of the tiny-r-t128 draw gave the same outcome and the same final
cycle forked and in fresh processes (``FAULT_FRESH=1``), at about a third of
the processor time. A campaign stopped early has therefore run a plain
prefix of its draw.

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
     - main and shadow state, the three suspended contexts, the absorb buffer,
       the squeeze buffer and its partial word, and the two-entry output
       queue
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

Two-path build
~~~~~~~~~~~~~~

The build with a second CROSS-ID path (PATHS = 2) adds a second SHAKE core
with its own shadow state, contexts and buffers (``g_path1.u_shake1``), so its
campaign draws the Keccak group over both cores. The group holds every flop
of core 0 in the table above and the same flop of core 1. Core 1's flops are
found by name below its scope, one of the same width for each flop of core 0,
and the campaign stops if one is missing. Every bit of the group is equally
likely, and both cores have the same flops, so about half of the group's
upsets land in each core. The campaign prints the group's outcomes per core.

The other groups are drawn as in the one-path build. The matrix and tree
memories serve both paths and are unchanged. The sequencer group takes every
flop of cel_seq, which with two paths includes the scoreboard entries of
core 1 and sampler 1 and the command registers of the path-1 units. Sampler
1, like sampler 0, is in no group.

The two-path campaign runs the same job on tiny-r-t128, 2,000 upsets in four
groups of 500, with the same classes and the 99.5% target. The upset cycles
are drawn over the two-path build's own SIGN, so its draw differs from the
one-path draw of the same seed.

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
       an interrupted run of the same draw wrote, ``FAULT_FRESH=1`` runs
       every upset in a process of its own
   * - ``make fault-campaign FAULT_PATHS=2``
     - the same campaign in the fault harness of the two-path build, which it
       builds in ``build/fault-paths2``; its results go to
       ``campaign-sign-tiny-r-t128-paths2.csv``, apart from the one-path
       campaign's, and ``FAULT_RESUME=1`` and ``FAULT_FIRST=N`` work as above
   * - ``make fault-one TARGET=<name> WORD=<word> BIT=<bit> CYCLE=<cycle>``
     - one upset again, with its log
       (``FAULT_PATHS=2`` in the two-path build)
   * - ``make test-fault_slice_sign`` (and ``_keygen``, ``_verify``)
     - the first 40 upsets of the same draw, in CI; they pass only with no
       escape

The KEYGEN and VERIFY slices use the same groups where the job uses them.
VERIFY runs a mutated signature, so an upset that makes it accept is the
escape to look for. A Keccak upset in VERIFY may make a valid signature
invalid, since the shadow state does not run for public data.

Results
-------

This revision
~~~~~~~~~~~~~

The four campaigns ran on revision 33c2f02, whose RTL is that of this
revision up to one comment, with the forked runner and three parallel jobs
each, two campaigns at a time, on a machine shared with other runs. Every set
ran its whole draw of 2,000, and no upset escaped, left the ring broken or
hung. Every outcome count below is also that of eb9c30d. No group holds a flop of
``cel_arith``, whose checks are tested by the ``fault_arith_x_source_*`` and
``fault_arith_v_source_*`` tests instead. The x vector of its issue stage
carries no check, and the ``fault_arith_x_vector_*`` tests flip it in the
cycle in which an element is picked. One such upset in a commitment product
releases another signature that the model accepts (a known issue).

.. list-table::
   :header-rows: 1

   * - Set (variant, tree)
     - Upsets run
     - SIGN cycles
     - Handled
     - Target
     - Make target
   * - tiny-r-t128 (RSDP, truncated)
     - 2,000 of 2,000
     - 8,444
     - 2,000 (100.00%)
     - 99.5%
     - ``make fault-campaign``
   * - tiny-g-f128 (RSDP(G), fast)
     - 2,000 of 2,000
     - 8,732
     - 2,000 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=tiny-g-f128``
   * - small-r-t256 (RSDP, truncated)
     - 2,000 of 2,000
     - 13,584
     - 2,000 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=small-r-t256``
   * - small-g-f256 (RSDP(G), fast)
     - 2,000 of 2,000
     - 13,920
     - 2,000 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=small-g-f256``

The SIGN cycles are the length of the campaign's run without an upset, from
the doorbell until the testbench has read the completion, and the upset cycles
are drawn over them. They are longer than the doorbell-to-completion-write
cycles of ``make test-top_sign_<set>``. The outcomes by group, as ok / fault /
escape:

.. list-table::
   :header-rows: 1

   * - Group
     - tiny-r-t128
     - tiny-g-f128
     - small-r-t256
     - small-g-f256
   * - Keccak state
     - 341 / 159 / 0
     - 303 / 197 / 0
     - 309 / 191 / 0
     - 288 / 212 / 0
   * - matrix memories
     - 500 / 0 / 0
     - 500 / 0 / 0
     - 500 / 0 / 0
     - 500 / 0 / 0
   * - tree memories
     - 500 / 0 / 0
     - 500 / 0 / 0
     - 500 / 0 / 0
     - 500 / 0 / 0
   * - sequencer flops
     - 224 / 276 / 0
     - 230 / 270 / 0
     - 229 / 271 / 0
     - 231 / 269 / 0

Single-bit errors in the memories are corrected by SECDED, so none of them
ends in a fault or an escape. Their double-bit errors are covered by the
directed tests.

We ran no full KEYGEN or VERIFY campaign. Their CI slices run the first 40
upsets of their own draws and pass with no escape.

Two-path campaign
~~~~~~~~~~~~~~~~~

The campaign of the two-path build on tiny-r-t128
(``make fault-campaign FAULT_PATHS=2``) ran on revision 33c2f02, over a SIGN
of 7,240 cycles, and handled 2,000 of 2,000 upsets with no escape. Of the 500
Keccak upsets, 250 in each core, 415 ended with the right signature and 85 in
FAULT (core 0 196 and 54, core 1 219 and 31). Of the sequencer's 500, 252
ended with the right signature and 248 in FAULT. Every matrix and tree upset
ended with the right signature.
