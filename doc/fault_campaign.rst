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

The four campaigns ran on revision eb9c30d, whose RTL is that of this
revision up to the formatting of ``cel_arith``, with the forked runner and two
parallel jobs each, on a machine shared with tests and a CI run. The tiny sets
ran together (63 and 65 minutes), then the small sets (46 and 50 minutes).
Every set ran its whole draw of 2,000, and no upset escaped, left the ring
broken or hung. Every figure below is the one of d6e45c4 (the RTL of
f1ae34f). No group holds a flop of ``cel_arith`` and the change keeps the
SIGN's cycles, so the draws and their outcomes did not change. The new checks
of ``cel_arith`` are tested by the ``fault_arith_x_source_*`` and
``fault_arith_v_source_*`` tests instead.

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

The outcomes by group, as ok / fault / escape:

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

Two-path campaign
~~~~~~~~~~~~~~~~~

The campaign of the two-path build on tiny-r-t128
(``make fault-campaign FAULT_PATHS=2``) ran on revision 60ef386 and handled
2,000 of 2,000 upsets. It was not run on this revision's RTL.

Release revision
~~~~~~~~~~~~~~~~

All four campaigns ran on the release revision with the forked runner, beside
the release's layouts, synthesis and proofs on the same machine. The tiny sets
ran first, together, with two parallel jobs each, after the first 50 upsets of
tiny-g-f128 had run with three jobs to time the campaigns (the campaign resumed
from them). Each lambda-256 set started when a tiny set ended, small-g-f256
with three parallel jobs, and small-r-t256 with two for its first 150 upsets
and three after it was resumed at that chunk boundary. Every set ran its whole
draw of 2,000.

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
     - 8,489
     - 2,000 (100.00%)
     - 99.5%
     - ``make fault-campaign``
   * - tiny-g-f128 (RSDP(G), fast)
     - 2,000 of 2,000
     - 8,778
     - 2,000 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=tiny-g-f128``
   * - small-r-t256 (RSDP, truncated)
     - 2,000 of 2,000
     - 13,634
     - 2,000 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=small-r-t256``
   * - small-g-f256 (RSDP(G), fast)
     - 2,000 of 2,000
     - 13,971
     - 2,000 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=small-g-f256``

The SIGN cycles are the length of the campaign's run without an upset, from
the doorbell until the testbench has read the completion, and the upset cycles
are drawn over them. They are longer than the doorbell-to-completion-write
cycles of ``make test-top_sign_<set>``. The outcomes by group were:

.. list-table::
   :header-rows: 1

   * - Group
     - tiny-r-t128 ok / fault / escape
     - tiny-g-f128 ok / fault / escape
     - small-r-t256 ok / fault / escape
     - small-g-f256 ok / fault / escape
   * - Keccak state
     - 335 / 165 / 0
     - 317 / 183 / 0
     - 300 / 200 / 0
     - 286 / 214 / 0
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
     - 229 / 271 / 0
     - 237 / 263 / 0
     - 231 / 269 / 0
     - 223 / 277 / 0

No upset escaped, and none left the ring broken or hung.

The escapes of the earlier campaigns were run again on the release revision
with ``make fault-one``, and both end OK with the model's signature: the
squeeze buffer upset of this release's earlier tiny-r-t128 campaign and the
arithmetic command register upset of the tiny-g-f128 campaign before hardening
(both below).

We ran no full KEYGEN or VERIFY campaign on this release.

Earlier revisions
~~~~~~~~~~~~~~~~~

Earlier in this release, tiny-r-t128 ran all 2,000 upsets with four parallel
jobs on the revision before the job queue's window for stray responses, its
registered record address and the registered input sum of CORR_COUNT, whose
SIGN was 8,415 cycles long. Of these, 1,999 were handled (99.95%). By group,
as ok / fault / escape, they gave Keccak state 223 / 276 / 1, matrix memories
500 / 0 / 0, tree memories 500 / 0 / 0 and sequencer flops 247 / 253 / 0.
The one escape flipped bit 25 of word 18 of the SHAKE squeeze buffer
(``u_shake.u_squeeze.buffer_q``) 9 cycles after the doorbell, while the
descriptor was still fetched and before the sequencer took the job. The
buffer's parity was then checked in every cycle, so the upset of the empty
buffer was a fault outside a job: every slot was zeroized and the SIGN ended
with KEY_POLICY and wrote nothing. No signature was released and the key was
erased. The squeeze buffer is now checked only while it holds data (the
specification's list of checked storage), ``fault_empty_squeeze_sign`` runs
this upset and expects the model's signature with no alarm, and on the
release revision ``make fault-one
TARGET=cel_top_tb.u_dut.u_shake.u_squeeze.buffer_q WORD=18 BIT=25 CYCLE=9``
ends OK with the model's signature.

The campaigns below ran on the hardened design, with the sequencer's
admission, count, micro-address and command-valid checks, the SHAKE output
queue check and the e' store round parity, and with the Keccak group drawn
over its contexts and buffers. Revision 52e0f4d has these. Revision 7f75ecf
adds the registered micro-instruction, the parity of the arithmetic command's
round and the check of the e' store's read word index. Revision 708f75c adds
the fault rule for a result that waits for the job queue. All three used the
forked runner described above, and the 708f75c runs were started afresh with
two parallel jobs each. On the shared machine the simulator reached only
about 500 to 2,000 cycles a second, so the lambda-256 sets, which had no
campaign before, ran first (small-r-t256 with two parallel jobs, small-g-f256
with one, started later) and were stopped at the end of the time we had. A
stopped campaign counts only its complete chunks, which are the first upsets
of its draw, and its figure is not scaled to 2,000.

.. list-table::
   :header-rows: 1

   * - Set (variant, tree)
     - Revision
     - Upsets run
     - SIGN cycles
     - Handled
     - Target
     - Make target
   * - small-r-t256 (RSDP, truncated)
     - 52e0f4d
     - 1,150 of 2,000, stopped
     - 13,498
     - 1,150 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=small-r-t256``
   * - small-g-f256 (RSDP(G), fast)
     - 7f75ecf
     - 200 of 2,000, stopped
     - 13,764
     - 200 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=small-g-f256``
   * - small-r-t256 (RSDP, truncated)
     - 708f75c
     - 800 of 2,000, stopped
     - 13,500
     - 800 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=small-r-t256``
   * - small-g-f256 (RSDP(G), fast)
     - 708f75c
     - 750 of 2,000, stopped
     - 13,764
     - 750 (100.00%)
     - 99.5%
     - ``make fault-campaign FAULT_SET=small-g-f256``
   * - tiny-r-t128 (RSDP, truncated)
     - none
     - not run
     - 8,392
     - not run
     - 99.5%
     - ``make fault-campaign``
   * - tiny-g-f128 (RSDP(G), fast)
     - none
     - not run
     - not measured
     - not run
     - 99.5%
     - ``make fault-campaign FAULT_SET=tiny-g-f128``

No set has run 2,000 upsets on any of these revisions, so the 99.5% target is
not shown for any of them yet. None of the runs has the last changes to the
sequencer's command registers, the presign binding and the cel_mat command
register, which came after them. The two tiny sets were not run because the
processor time went to the lambda-256 sets. The outcomes by group of the
complete chunks were:

.. list-table::
   :header-rows: 1

   * - Group
     - small-r-t256 ok / fault / escape
     - small-g-f256 ok / fault / escape
   * - Keccak state
     - 126 / 162 / 0
     - 20 / 30 / 0
   * - matrix memories
     - 288 / 0 / 0
     - 50 / 0 / 0
   * - tree memories
     - 287 / 0 / 0
     - 50 / 0 / 0
   * - sequencer flops
     - 33 / 254 / 0
     - 6 / 44 / 0

On 708f75c the complete chunks gave, as ok / fault / escape: Keccak state
93 / 107 / 0 and 81 / 107 / 0, matrix memories 200 / 0 / 0 and 188 / 0 / 0,
tree memories 200 / 0 / 0 and 187 / 0 / 0, sequencer flops 22 / 178 / 0 and
16 / 171 / 0 (small-r-t256 and small-g-f256).

No upset of the complete chunks escaped, and none left the ring broken or
hung. The chunk that was running when each campaign stopped had finished 7
(small-r-t256) and 2 (small-g-f256) more upsets on the earlier revisions, and
19 more on small-r-t256 on 708f75c, all handled, which are not counted above.

The three CI slices (the first 40 upsets of each draw) pass with no escape
on 52e0f4d. On 7f75ecf the SIGN and KEYGEN slices pass, and the VERIFY slice
has one escape, listed in ``dv/known_issues.txt``. The VERIFY is one cycle
longer there, which changes the draw, and one of its upsets flips the read
command register's data 37 cycles after the doorbell, before the sequencer
takes the job. That is a fault outside a job, so every slot is zeroized and
the VERIFY ends with KEY_POLICY, the same case as the tiny-g-f128 escape
below. The payload parity of a command register is now checked only while the
register holds a command, so that upset ends OK and the VERIFY slice passes
(``make test-fault_slice_verify``).

Single-bit errors in the memories are corrected by SECDED, so none of them
ended in a fault or an escape. Their double-bit errors are covered by the
directed tests.

Before hardening
~~~~~~~~~~~~~~~~

Both tiny sets ran 2,000 upsets on revision dba598f, before the sequencer and
datapath checks above. Its Keccak group held the main and shadow state only,
because the search for the suspended contexts matched no name.

.. list-table::
   :header-rows: 1

   * - Set (variant, tree)
     - Upsets
     - SIGN cycles
     - Handled
     - Make target
   * - tiny-r-t128 (RSDP, truncated)
     - 2,000
     - 8,392
     - 2,000 (100.00%)
     - ``make fault-campaign``
   * - tiny-g-f128 (RSDP(G), fast)
     - 2,000
     - 8,624
     - 1,999 (99.95%)
     - ``make fault-campaign FAULT_SET=tiny-g-f128``

The one escape flips the parity bit of the arithmetic command register
(``u_seq.u_issue.u_arith_reg.parity_q``, bit 0) 13 cycles after the doorbell.
That is 25 cycles before the sequencer takes the job, while its descriptor is
still fetched, so it is a fault outside a job: every slot is zeroized and the
SIGN then ends with KEY_POLICY, writing nothing, which the campaign counts as
an escape. The payload parity of a command register is now checked only while
the register holds a command, so this upset raises nothing, and
``make fault-one FAULT_SET=tiny-g-f128
TARGET=cel_top_tb.u_dut.u_seq.u_issue.u_arith_reg.parity_q WORD=-1 BIT=0
CYCLE=13`` ends OK with the model's signature on the release revision, whose
tiny-g-f128 campaign ran under that rule. ``fault_admit_before_sign`` runs the
case, and ``fault_admit_take_sign`` and ``fault_admit_start_sign`` show that a
flipped valid pair from the take on ends the job with FAULT.

We ran no full KEYGEN or VERIFY campaign. Their CI slices run the first 40
upsets of their own draws and pass with no escape.
